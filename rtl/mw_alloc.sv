// Write allocator

module mw_alloc
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic pwr_fail_i,

    // Host and metadata units
    input  wr_unit_t   wr_unit_i,
    input  logic       wr_unit_valid_i,
    output logic       wr_unit_ready_o,
    output unit_done_t done_o,
    output logic       done_valid_o,
    input  meta_wr_t   meta_wr_i,
    input  logic       meta_wr_valid_i,
    output logic       meta_wr_ready_o,
    output meta_done_t meta_done_o,
    output logic       meta_done_valid_o,

    // GC relocation units and pacing
    input  gc_unit_t            gc_unit_i,
    input  logic                gc_unit_valid_i,
    output logic                gc_unit_ready_o,
    output gc_unit_done_t       gc_done_o,
    output logic                gc_done_valid_o,
    output pace_evt_t           pace_evt_o,
    input  logic          [1:0] pace_hold_i,

    // GC space rules
    input  gc_part_status_t       gc_status_i,
    input  logic            [1:0] mount_collect_i,
    output gc_room_t              gc_room_o,

    // Superblock table, masks, journal
    output logic                                   free_req_valid_o,
    output logic                                   free_req_part_o,
    input  logic                                   free_req_ready_i,
    input  logic                                   free_rsp_valid_i,
    input  logic    [      SbWidth-1:0]            free_rsp_sb_i,
    input  logic                                   free_rsp_empty_i,
    input  logic    [              1:0][SbWidth:0] free_count_i,
    output sb_set_t                                set_o,
    output logic                                   set_valid_o,
    input  logic                                   set_ready_i,
    output logic                                   mask_req_valid_o,
    output logic    [      SbWidth-1:0]            mask_req_sb_o,
    input  logic                                   mask_req_ready_i,
    input  logic                                   mask_rsp_valid_i,
    input  logic    [   MaxMembers-1:0]            mask_rsp_i,
    output logic                                   retire_valid_o,
    output logic    [   BlockWidth-1:0]            retire_block_o,
    output logic    [   MaxMembers-1:0]            retire_members_o,
    input  logic                                   retire_ready_i,
    output jrec_t                                  jrec_o,
    output logic                                   jrec_valid_o,
    input  logic                                   jrec_ready_i,
    input  logic    [ JrnlSeqWidth-1:0]            jrnl_head_i,
    input  logic    [ JrnlSeqWidth-1:0]            jrnl_durable_i,
    output logic                                   event_owed_o,
    input  logic                                   meta_block_valid_i,
    input  logic    [      SbWidth-1:0]            meta_block_i,
    input  logic                                   meta_pad_hold_i,
    input  logic                                   meta_restart_valid_i,
    input  logic    [      SbWidth-1:0]            meta_restart_sb_i,
    input  logic                                   seq_load_valid_i,
    input  logic    [WriteSeqWidth-1:0]            seq_load_i,

    // Programs
    output prog_req_t  prog_o,
    output logic       prog_valid_o,
    input  logic       prog_ready_i,
    input  prog_done_t prog_done_i,
    input  logic       prog_done_valid_i,
    input  slot_rd_t   slot_rd_i,
    input  logic       slot_rd_valid_i,
    output die_unit_t  slot_rd_data_o,

    // Parity
    output par_src_t                            par_src_o,
    output logic                                par_src_valid_o,
    input  logic                                par_src_ready_i,
    input  logic                                par_src_done_valid_i,
    input  logic            [ProgSlotWidth-1:0] par_src_done_slot_i,
    output par_close_t                          par_close_o,
    output logic                                par_close_valid_o,
    input  logic                                par_close_ready_i,
    input  par_close_done_t                     par_close_done_i,
    input  logic                                par_close_done_valid_i,

    // Map updates
    output upd_req_t                      upd_req_o,
    output logic                          upd_req_valid_o,
    input  logic                          upd_req_ready_i,
    input  upd_done_t                     upd_done_i,
    input  logic                          upd_done_valid_i,
    output logic      [WriteSeqWidth-1:0] write_seq_o,

    // Spare metadata superblock for the power-fail flush
    output logic                  spare_valid_o,
    output logic [   SbWidth-1:0] spare_sb_o,
    output logic [MaxMembers-1:0] spare_mask_o,

    // Metadata superblock opened ahead of the current one
    output logic               meta_ahead_valid_o,
    output logic [SbWidth-1:0] meta_ahead_sb_o
);

  `include "mw_assert.svh"

  localparam int unsigned KWidth = DieIdWidth;
  localparam int unsigned SlotShift = $clog2(UnitsPerPlanePage * UnitBytes);
  localparam int unsigned UnitShift = $clog2(UnitBytes);
  localparam logic [StreamWidth-1:0] MetaStream = StreamWidth'(NumStreams - 1);

  localparam int unsigned UpdCountWidth = 8;

  function automatic logic stream_part(input logic [StreamWidth-1:0] stream);
    return (stream >= StreamWidth'(3)) && (stream != MetaStream);
  endfunction

  function automatic logic stream_gc(input logic [StreamWidth-1:0] stream);
    return (stream == StreamWidth'(TempGc)) || (stream == StreamWidth'(3 + TempGc));
  endfunction

  // ---------------------------------------------------------------------------
  // Stream contexts
  // ---------------------------------------------------------------------------

  logic    [     NumStreams-1:0]                         used_q;
  logic    [     NumStreams-1:0]                         cur_valid_q;
  logic    [     NumStreams-1:0][           SbWidth-1:0] cur_sb_q;
  logic    [     NumStreams-1:0][        MaxMembers-1:0] cur_mask_q;
  logic    [     NumStreams-1:0][         PageWidth-1:0] cur_page_q;
  logic    [     NumStreams-1:0][            KWidth-1:0] cur_k_q;
  logic    [     NumStreams-1:0][            KWidth-1:0] cur_last_q;
  logic    [     NumStreams-1:0][   ValidCountWidth-1:0] cur_capacity_q;
  logic    [     NumStreams-1:0]                         next_valid_q;
  logic    [     NumStreams-1:0][           SbWidth-1:0] next_sb_q;
  logic    [     NumStreams-1:0][        MaxMembers-1:0] next_mask_q;
  logic    [     NumStreams-1:0][            KWidth-1:0] cur_first_q;
  logic    [     NumStreams-1:0]                         prog_open_q;
  logic    [     NumStreams-1:0][     ProgSlotWidth-1:0] prog_slot_q;
  logic    [     NumStreams-1:0][ProgUnitCountWidth-1:0] prog_count_q;
  logic    [     NumStreams-1:0]                         acc_valid_q;
  logic    [     NumStreams-1:0][          AccWidth-1:0] acc_q;
  logic    [     NumStreams-1:0]                         empty_push_q;
  logic    [     NumStreams-1:0]                         abandon_q;
  logic    [     NumStreams-1:0][           SbWidth-1:0] abandon_sb_q;
  logic    [     NumStreams-1:0]                         gate_ok;
  logic    [     NumStreams-1:0]                         pad_want;
  logic    [  WriteSeqWidth-1:0]                         seq_q;
  logic    [  WriteSeqWidth-1:0]                         seq_d;
  // ---------------------------------------------------------------------------
  // Superblock sequencer
  // ---------------------------------------------------------------------------

  logic    [     NumStreams-1:0]                         open_want;
  logic    [     NumStreams-1:0]                         last_free_ok;
  logic    [     NumStreams-1:0]                         rescue_q;
  logic    [     NumStreams-1:0]                         pad_hold;
  logic                                                  drain_retire_go;
  logic    [    StreamWidth-1:0]                         drain_stream;
  logic    [        SbWidth-1:0]                         drain_retire_sb;
  logic                                                  open_busy;
  logic    [    StreamWidth-1:0]                         open_busy_stream;
  logic                                                  open_done;
  logic    [    StreamWidth-1:0]                         open_stream;
  logic    [        SbWidth-1:0]                         open_sb;
  logic    [     MaxMembers-1:0]                         open_mask;
  logic    [   JrnlSeqWidth-1:0]                         open_seq;
  logic    [ValidCountWidth-1:0]                         open_capacity;
  logic    [         KWidth-1:0]                         open_first;
  logic    [         KWidth-1:0]                         open_last;
  sb_set_t                                               event_set;
  logic                                                  event_current;
  logic                                                  event_valid;
  logic                                                  event_ready;
  logic    [     BlockWidth-1:0]                         close_sb;
  logic                                                  close_slot_busy;
  logic    [  UpdCountWidth-1:0]                         upd_owed;
  logic    [  UpdCountWidth-1:0]                         upd_owed_q;
  logic                                                  upd_ack;

  // Open the next superblock once the current one reaches its last row. The
  // metadata stream opens its next one at once, because a host open waiting for
  // the journal can hold the sequencer until metadata units are written.
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      open_want[s] = (used_q[s] || ((StreamWidth'(s) == MetaStream) && pwr_fail_i)) &&
                     !next_valid_q[s] &&
                     (!cur_valid_q[s] || (StreamWidth'(s) == MetaStream) ||
                      (cur_page_q[s] == PageWidth'(cfg_i.pages - 1'b1))) &&
                     !(open_busy && (open_busy_stream == StreamWidth'(s)));
    end
  end

  // GC stream claims on the last free superblock
  // A program failure gives its stream one open down to the last free superblock,
  // which its requeued units may need. The flag stays until that open.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescue_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (drain_retire_go && (drain_stream == StreamWidth'(s))) begin
          rescue_q[s] <= 1'b1;
        end else if (open_done && (open_stream == StreamWidth'(s))) begin
          rescue_q[s] <= 1'b0;
        end
      end
    end
  end

  // Claims: a failed program of the stream, the mount's collection and a last fit of GC
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      last_free_ok[s] = stream_gc(StreamWidth'(s)) &&
          (rescue_q[s] || mount_collect_i[stream_part(StreamWidth'(s))] ||
           gc_status_i.last_fit[stream_part(StreamWidth'(s))]);
      pad_hold[s] = stream_gc(StreamWidth'(s)) &&
          gc_status_i.units_pending[stream_part(StreamWidth'(s))];
    end

    // Keep the metadata program open while the log waits for more copies
    pad_hold[MetaStream] = meta_pad_hold_i;
  end

  alloc_bad_t                  host_bad;
  logic                        host_bad_valid;
  logic                        host_bad_ready;
  alloc_bad_t                  meta_bad;
  logic                        meta_bad_valid;
  logic                        meta_bad_ready;
  alloc_bad_t                  meta_record_q;
  logic                        meta_record_valid_q;
  alloc_bad_t                  open_bad;
  logic                        open_bad_valid;
  logic                        open_bad_ready;
  logic                        open_retire_valid;
  logic                        open_retire_ready;
  logic       [BlockWidth-1:0] open_retire_block;
  logic       [MaxMembers-1:0] open_retire_members;
  logic       [MaxMembers-1:0] meta_bad_members;

  // A failed metadata program marks its block at once and leaves its SB_BAD
  // record in a register for the sequencer. The metadata drain must never wait
  // for the record, because the journal frees space only once the failed
  // units are on flash again. Host and GC failures go through the sequencer,
  // which marks and journals them.
  always_comb begin
    meta_bad_members = '0;
    for (int p = 0; p < MaxPlanes; p++) begin
      meta_bad_members[{
        meta_bad.k[ChWidth-1:0], meta_bad.k[KWidth-1:ChWidth], 1'(p)
      }] = meta_bad.planes[p];
    end
  end

  assign retire_valid_o = meta_bad_valid || open_retire_valid;
  assign retire_block_o = meta_bad_valid ? meta_bad.block : open_retire_block;
  assign retire_members_o = meta_bad_valid ? meta_bad_members : open_retire_members;
  assign meta_bad_ready = retire_ready_i && !meta_record_valid_q;
  assign open_retire_ready = retire_ready_i && !meta_bad_valid;

  logic [MemberWidth:0] meta_min;

  assign meta_min = (cfg_i.min_members > (MemberWidth + 1)'(2)) ? (MemberWidth + 1)'(cfg_i.min_members) :
                    (MemberWidth + 1)'(2);

  // Hold the record of a marked metadata block until the sequencer takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_record_q       <= '0;
      meta_record_valid_q <= 1'b0;
    end else if (meta_bad_valid && meta_bad_ready) begin
      meta_record_q       <= meta_bad;
      meta_record_valid_q <= 1'b1;
    end else if (open_bad_ready && !host_bad_valid) begin
      meta_record_valid_q <= 1'b0;
    end
  end

  // Host and GC failures go ahead of a metadata record
  assign open_bad = host_bad_valid ? host_bad : meta_record_q;
  assign open_bad_valid = host_bad_valid || meta_record_valid_q;
  assign host_bad_ready = open_bad_ready;

  mw_alloc_open u_open (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pwr_fail_i          (pwr_fail_i),
      .cfg_i               (cfg_i),
      .want_i              (open_want),
      .last_free_i         (last_free_ok),
      .cur_valid_i         (cur_valid_q),
      .next_valid_i        (next_valid_q),
      .busy_o              (open_busy),
      .busy_stream_o       (open_busy_stream),
      .done_o              (open_done),
      .done_stream_o       (open_stream),
      .done_sb_o           (open_sb),
      .done_mask_o         (open_mask),
      .done_seq_o          (open_seq),
      .done_capacity_o     (open_capacity),
      .done_first_o        (open_first),
      .done_last_o         (open_last),
      .close_i             (event_set),
      .close_current_i     (event_current),
      .close_valid_i       (event_valid),
      .close_ready_o       (event_ready),
      .bad_i               (open_bad),
      .bad_valid_i         (open_bad_valid),
      .bad_ready_o         (open_bad_ready),
      .retire_valid_o      (open_retire_valid),
      .retire_block_o      (open_retire_block),
      .retire_members_o    (open_retire_members),
      .retire_ready_i      (open_retire_ready),
      .close_sb_o          (close_sb),
      .close_slot_busy_i   (close_slot_busy),
      .upd_owed_i          (upd_owed),
      .upd_ack_i           (upd_ack),
      .free_req_valid_o    (free_req_valid_o),
      .free_req_part_o     (free_req_part_o),
      .free_req_ready_i    (free_req_ready_i),
      .free_rsp_valid_i    (free_rsp_valid_i),
      .free_rsp_sb_i       (free_rsp_sb_i),
      .free_rsp_empty_i    (free_rsp_empty_i),
      .free_count_i        (free_count_i),
      .mask_req_valid_o    (mask_req_valid_o),
      .mask_req_sb_o       (mask_req_sb_o),
      .mask_req_ready_i    (mask_req_ready_i),
      .mask_rsp_valid_i    (mask_rsp_valid_i),
      .mask_rsp_i          (mask_rsp_i),
      .set_o               (set_o),
      .set_valid_o         (set_valid_o),
      .set_ready_i         (set_ready_i),
      .jrec_o              (jrec_o),
      .jrec_valid_o        (jrec_valid_o),
      .jrec_ready_i        (jrec_ready_i),
      .jrnl_head_i         (jrnl_head_i),
      .event_owed_o        (event_owed_o),
      .meta_block_valid_i  (meta_block_valid_i),
      .meta_block_i        (meta_block_i),
      .meta_restart_valid_i(meta_restart_valid_i),
      .meta_restart_sb_i   (meta_restart_sb_i)
  );

  // ---------------------------------------------------------------------------
  // Unit intake
  // ---------------------------------------------------------------------------

  logic                                               in_valid;
  alloc_unit_t                                        in_unit;
  logic                                               in_host;
  alloc_unit_t                                        rq_head;
  logic                                               rq_valid;
  logic                                               rq_meta;
  logic                                               rq_pop;
  // Units waiting in the requeue, host then metadata, for the testbench
  // verilator lint_off UNUSEDSIGNAL
  logic        [           1:0][ProgUnitCountWidth:0] rq_units;
  // verilator lint_on UNUSEDSIGNAL
  logic        [NumStreams-1:0]                       stream_consume;
  logic                                               in_consume;
  logic                                               place;
  logic                                               act_part;
  logic                                               reloc_done;

  mw_alloc_intake u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_i.enable),
      .pwr_fail_i      (pwr_fail_i),
      .wr_unit_i       (wr_unit_i),
      .wr_unit_valid_i (wr_unit_valid_i),
      .wr_unit_ready_o (wr_unit_ready_o),
      .done_o          (done_o),
      .done_valid_o    (done_valid_o),
      .meta_wr_i       (meta_wr_i),
      .meta_wr_valid_i (meta_wr_valid_i),
      .meta_wr_ready_o (meta_wr_ready_o),
      .gc_unit_i       (gc_unit_i),
      .gc_unit_valid_i (gc_unit_valid_i),
      .gc_unit_ready_o (gc_unit_ready_o),
      .gc_done_o       (gc_done_o),
      .gc_done_valid_o (gc_done_valid_o),
      .pace_evt_o      (pace_evt_o),
      .pace_hold_i     (pace_hold_i),
      .rq_head_i       (rq_head),
      .rq_valid_i      (rq_valid),
      .rq_meta_i       (rq_meta),
      .rq_pop_o        (rq_pop),
      .in_valid_o      (in_valid),
      .in_unit_o       (in_unit),
      .in_host_o       (in_host),
      .stream_consume_i(stream_consume),
      .cur_valid_i     (cur_valid_q),
      .in_consume_i    (in_consume),
      .place_i         (place),
      .act_part_i      (act_part),
      .reloc_done_i    (reloc_done),
      .reloc_tag_i     (upd_done_i.tag),
      .reloc_ok_i      (upd_done_i.ok)
  );

  // Special actions of a stream take the intake ahead of units
  logic                     special_valid;
  logic [  StreamWidth-1:0] special_stream;
  logic                     special_pad;
  logic                     special_empty;
  logic                     special_abandon;
  logic                     fill_write;
  logic                     slot_avail;
  logic                     slot_avail_host;
  logic [ProgSlotWidth-1:0] alloc_slot;

  logic [   NumStreams-1:0] stream_slot_ok;
  logic [   NumStreams-1:0] abandon_go;
  logic [   NumStreams-1:0] empty_go;

  // Skip a special action that waits for a slot, so a host stream held at the
  // metadata reserve never stops metadata units
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      stream_slot_ok[s] = (StreamWidth'(s) == MetaStream) ? slot_avail : slot_avail_host;
      abandon_go[s] = abandon_q[s] &&
                      (stream_slot_ok[s] || !acc_valid_q[s] || !cur_valid_q[s] ||
                       (cur_sb_q[s] != abandon_sb_q[s]));
      empty_go[s] = empty_push_q[s] && stream_slot_ok[s];
    end
  end

  always_comb begin
    special_valid = 1'b0;
    special_stream = '0;
    special_pad = 1'b0;
    special_empty = 1'b0;
    special_abandon = 1'b0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (abandon_go[s]) begin
        special_valid  = 1'b1;
        special_stream = StreamWidth'(s);
      end
    end
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (empty_go[s]) begin
        special_valid  = 1'b1;
        special_stream = StreamWidth'(s);
      end
    end
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (pad_want[s]) begin
        special_valid  = 1'b1;
        special_stream = StreamWidth'(s);
      end
    end
    if (special_valid) begin
      special_pad = pad_want[special_stream];
      special_empty = !special_pad && empty_go[special_stream];
      special_abandon = !special_pad && !special_empty;
    end
  end

  // Selected stream and its stripe position
  logic [       StreamWidth-1:0]                         act_stream;
  logic [            KWidth-1:0]                         act_k;
  logic [         MaxPlanes-1:0]                         act_planes;
  logic                                                  act_is_last;
  logic [ProgUnitCountWidth-1:0]                         act_cap;
  logic [ProgUnitCountWidth-1:0]                         act_j;
  logic [     ProgSlotWidth-1:0]                         act_slot;
  logic [            KWidth-1:0]                         act_next_k;
  logic [         MaxPlanes-1:0]                         act_next_planes;
  logic                                                  act_slot_ok;

  // Stripe position of every stream, worked out from its own registers ahead of the
  // stream select. The select then picks finished values, which keeps the intake
  // decision within one cycle.
  logic [        NumStreams-1:0][         MaxPlanes-1:0] stream_planes;
  logic [        NumStreams-1:0]                         stream_is_last;
  logic [        NumStreams-1:0][ProgUnitCountWidth-1:0] stream_cap;

  mw_alloc_stripe u_stripe (
      .mask_i       (cur_mask_q),
      .k_i          (cur_k_q),
      .last_i       (cur_last_q),
      .select_i     (act_stream),
      .planes_o     (stream_planes),
      .is_last_o    (stream_is_last),
      .cap_o        (stream_cap),
      .next_k_o     (act_next_k),
      .next_planes_o(act_next_planes)
  );

  assign act_stream = special_valid ? special_stream : in_unit.stream;
  assign act_k = cur_k_q[act_stream];
  assign act_planes = stream_planes[act_stream];
  assign act_is_last = stream_is_last[act_stream];
  assign act_cap = stream_cap[act_stream];
  assign act_j = prog_count_q[act_stream];
  assign act_slot = prog_open_q[act_stream] ? prog_slot_q[act_stream] : alloc_slot;
  assign act_part = stream_part(act_stream);
  assign act_slot_ok = (act_stream == MetaStream) ? slot_avail : slot_avail_host;

  // Unit placement conditions
  logic pad;
  logic empty_push;
  logic abandon;
  logic unit_write;
  logic prog_push;
  logic abandon_current;

  // A GC unit without space ends on gc_done, which a RELOC result can take in this cycle
  assign reloc_done = upd_done_valid_i && (upd_done_i.src == UpdSrcWidth'(UpdSrcAlloc)) &&
                      (upd_done_i.op == UpdReloc);

  // Placement terms of every stream
  // Each stream's terms come from its own registers, so a unit only has to index
  // finished bits by its stream. This keeps the intake decision and the ready
  // outputs short.
  logic [NumStreams-1:0] stream_end_of_sb;
  logic [NumStreams-1:0] stream_take;
  logic [NumStreams-1:0] stream_refuse;
  logic [NumStreams-1:0] stream_prog_full;

  // NO_SPACE: a unit completes with StNoSpace when its stream has no open or
  // opening superblock and may not open one. A host stream is refused at the GC
  // reserve only once GC of its partition has no victim or is stalled. A free
  // count of zero alone does not refuse it, because a GC last fit takes the last
  // free superblock while victims still wait for their erases. A GC stream is
  // refused below the free count it may open at. Only the step that ends a data
  // superblock needs room for its close event, so closes that wait for their
  // updates never stop the other streams.
  logic [1:0] host_short;
  logic [1:0] gc_short;
  logic [1:0] gc_short_last;
  logic [1:0] gc_blocked;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      gc_short[p] = (free_count_i[p] <= (SbWidth + 1)'(1));
      gc_short_last[p] = (free_count_i[p] == '0);
    end
  end

  // A stalled GC frees nothing while its own stream has no superblock and may not open one
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [StreamWidth-1:0] gc;
      gc = StreamWidth'(3 * p + TempGc);
      gc_blocked[p] = !cur_valid_q[gc] && !next_valid_q[gc] &&
                      !(open_busy && (open_busy_stream == gc)) &&
                      (last_free_ok[gc] ? gc_short_last[p] : gc_short[p]);
      host_short[p] = (gc_status_i.no_victim[p] || (gc_status_i.stalled[p] && gc_blocked[p])) &&
                      (free_count_i[p] <= host_open_floor(cfg_i));
    end
  end

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      logic host;
      logic no_room;
      host = (StreamWidth'(s) != MetaStream);
      if (!stream_gc(StreamWidth'(s))) begin
        no_room = host_short[stream_part(StreamWidth'(s))];
      end else if (last_free_ok[s]) begin
        no_room = gc_short_last[stream_part(StreamWidth'(s))];
      end else begin
        no_room = gc_short[stream_part(StreamWidth'(s))];
      end
      stream_end_of_sb[s] = stream_is_last[s] && host &&
                            (cur_page_q[s] == PageWidth'(cfg_i.pages - 1'b1));
      stream_take[s] = cur_valid_q[s] && gate_ok[s] && acc_valid_q[s] && !empty_push_q[s] &&
                       !abandon_q[s] && (prog_open_q[s] || (host ? slot_avail_host : slot_avail)) &&
                       (event_ready || !stream_end_of_sb[s]) && !fill_write;
      stream_refuse[s] = host && !cur_valid_q[s] && !next_valid_q[s] && no_room &&
          !(open_busy && (open_busy_stream == StreamWidth'(s))) &&
          !(stream_gc(StreamWidth'(s)) && reloc_done);
      stream_consume[s] = !special_valid && !pwr_fail_i && (stream_take[s] || stream_refuse[s]);
      stream_prog_full[s] = (prog_count_q[s] + 1'b1 == stream_cap[s]);
    end
  end

  // Place nothing after a power fail, so the write sequence stays where the flush starts
  assign place = in_valid && !special_valid && !pwr_fail_i && stream_take[in_unit.stream];
  assign in_consume = in_valid && stream_consume[in_unit.stream];
  assign pad = special_pad && !fill_write && (event_ready || !stream_end_of_sb[act_stream]) &&
               !pwr_fail_i;
  assign empty_push = special_empty && act_slot_ok &&
                      (event_ready || !stream_end_of_sb[act_stream]) && !pwr_fail_i;
  assign abandon_current = cur_valid_q[special_stream] &&
                           (cur_sb_q[special_stream] == abandon_sb_q[special_stream]);
  assign abandon = special_abandon && event_ready && !pwr_fail_i &&
                   (act_slot_ok || !abandon_current || !acc_valid_q[special_stream]);
  assign unit_write = place || pad;
  assign prog_push = (unit_write && stream_prog_full[act_stream]) || empty_push;

  // Unit written at the cursor
  alloc_slot_entry_t intake_entry;
  logic [UnitWidth-1:0] intake_unit;
  logic [PlaneWidth-1:0] intake_plane;

  assign intake_unit  = act_j[UnitWidth-1:0];
  assign intake_plane = (act_planes == 2'b11) ? act_j[UnitWidth] : act_planes[1];

  always_comb begin
    intake_entry = '0;
    intake_entry.unit.plane = intake_plane;
    intake_entry.unit.unit = intake_unit;
    if (pad) begin
      // Pad units read the slot's parity buffer; their contents do not matter
      intake_entry.unit.addr = cfg_i.scratch_base + ScratchParityOffset +
                               (AddrWidth'(act_slot) << SlotShift) +
                               (AddrWidth'(intake_unit) << UnitShift);
      intake_entry.unit.oob.kind = OobPad;
      intake_entry.unit.oob.seq = seq_q;
      intake_entry.unit.oob.aux = 16'({act_part, act_stream});
    end else begin
      intake_entry.unit.addr = in_unit.addr;
      intake_entry.unit.oob = in_unit.oob;
      intake_entry.unit.oob.seq = seq_q;
      intake_entry.tag = in_unit.tag;
      intake_entry.expected = in_unit.expected;
      if (in_host) begin
        intake_entry.unit.oob.epoch = '0;
        intake_entry.unit.oob.index = '0;
        intake_entry.unit.oob.aux   = 16'({act_part, act_stream});
      end
    end
  end

  // Close event from the intake: end of superblock or abandon
  sb_set_t intake_event;
  logic    intake_event_valid;
  logic    intake_event_current;
  logic    row_end;
  logic    sb_end;

  assign row_end = prog_push && act_is_last;
  assign sb_end  = row_end && (cur_page_q[act_stream] == PageWidth'(cfg_i.pages - 1'b1));

  always_comb begin
    intake_event = '0;
    intake_event_valid = 1'b0;
    intake_event_current = 1'b1;
    intake_event.part = act_part;
    intake_event.owner = act_stream;
    intake_event.capacity = cur_capacity_q[act_stream];
    intake_event.close_seq = seq_d;
    if (abandon) begin
      intake_event_valid = (act_stream != MetaStream);
      intake_event_current = abandon_current;
      intake_event.sb = abandon_sb_q[act_stream];
      intake_event.state = SbRetiring;
    end else if (sb_end) begin
      intake_event_valid = (act_stream != MetaStream);
      intake_event.sb = cur_sb_q[act_stream];
      intake_event.state = SbClosed;
    end
  end

  assign event_set = intake_event;
  assign event_current = intake_event_current;
  assign event_valid = intake_event_valid;

  // ---------------------------------------------------------------------------
  // Stream state update
  // ---------------------------------------------------------------------------

  logic dummy_close;
  assign dummy_close = abandon && abandon_current && acc_valid_q[act_stream];

  mw_alloc_stream u_stream (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pad_timeout_i     (cfg_i.pad_timeout),
      .pad_hold_i        (pad_hold),
      .jrnl_durable_i    (jrnl_durable_i),
      .in_valid_i        (in_valid),
      .in_stream_i       (in_unit.stream),
      .act_stream_i      (act_stream),
      .act_slot_i        (act_slot),
      .act_j_i           (act_j),
      .act_is_last_i     (act_is_last),
      .act_next_k_i      (act_next_k),
      .act_next_planes_i (act_next_planes),
      .unit_write_i      (unit_write),
      .prog_push_i       (prog_push),
      .sb_end_i          (sb_end),
      .abandon_i         (abandon),
      .abandon_current_i (abandon_current),
      .open_done_i       (open_done),
      .open_stream_i     (open_stream),
      .open_sb_i         (open_sb),
      .open_mask_i       (open_mask),
      .open_seq_i        (open_seq),
      .open_capacity_i   (open_capacity),
      .open_first_i      (open_first),
      .open_last_i       (open_last),
      .retire_i          (drain_retire_go),
      .retire_stream_i   (drain_stream),
      .retire_sb_i       (drain_retire_sb),
      .retire_members_i  (meta_bad_members),
      .meta_min_i        (meta_min),
      .close_done_valid_i(par_close_done_valid_i),
      .close_done_acc_i  (par_close_done_i.acc),
      .used_o            (used_q),
      .cur_valid_o       (cur_valid_q),
      .cur_sb_o          (cur_sb_q),
      .cur_mask_o        (cur_mask_q),
      .cur_page_o        (cur_page_q),
      .cur_k_o           (cur_k_q),
      .cur_last_o        (cur_last_q),
      .cur_capacity_o    (cur_capacity_q),
      .next_valid_o      (next_valid_q),
      .next_sb_o         (next_sb_q),
      .next_mask_o       (next_mask_q),
      .cur_first_o       (cur_first_q),
      .prog_open_o       (prog_open_q),
      .prog_slot_o       (prog_slot_q),
      .prog_count_o      (prog_count_q),
      .acc_valid_o       (acc_valid_q),
      .acc_o             (acc_q),
      .empty_push_o      (empty_push_q),
      .abandon_o         (abandon_q),
      .abandon_sb_o      (abandon_sb_q),
      .gate_ok_o         (gate_ok),
      .pad_want_o        (pad_want),
      .gc_room_o         (gc_room_o)
  );

  // Write sequence, one per data, metadata or pad unit placed
  assign seq_d = seq_q + WriteSeqWidth'(unit_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (seq_load_valid_i) begin
      seq_q <= seq_load_i;
    end else begin
      seq_q <= seq_d;
    end
  end

  assign write_seq_o = seq_q;

  // Spare metadata superblock: the current one while its cursor has not moved, else the next
  logic meta_fresh;

  assign meta_fresh = cur_valid_q[MetaStream] && (cur_page_q[MetaStream] == '0) &&
                      (cur_k_q[MetaStream] == cur_first_q[MetaStream]) &&
                      !prog_open_q[MetaStream] && !empty_push_q[MetaStream];
  assign spare_valid_o = meta_fresh || next_valid_q[MetaStream];
  assign spare_sb_o = meta_fresh ? cur_sb_q[MetaStream] : next_sb_q[MetaStream];
  assign spare_mask_o = meta_fresh ? cur_mask_q[MetaStream] : next_mask_q[MetaStream];
  assign meta_ahead_valid_o = next_valid_q[MetaStream];
  assign meta_ahead_sb_o = next_sb_q[MetaStream];

  // Map updates not yet answered, counting the one waiting at the port, for the
  // deferred close
  assign upd_ack = upd_done_valid_i && (upd_done_i.src == UpdSrcWidth'(UpdSrcAlloc));
  assign upd_owed = upd_owed_q + UpdCountWidth'(upd_req_valid_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_owed_q <= '0;
    end else begin
      upd_owed_q <= upd_owed_q + UpdCountWidth'(upd_req_valid_o && upd_req_ready_i) -
                    UpdCountWidth'(upd_ack);
    end
  end

  // ---------------------------------------------------------------------------
  // Program slots, issue and completion
  // ---------------------------------------------------------------------------

  logic                     slot_claim;
  logic                     slot_push;
  logic [ProgSlotWidth-1:0] slot_index;

  // A dummy close for an abandoned row takes a fresh slot
  assign slot_claim = (unit_write && !prog_open_q[act_stream]) || empty_push || dummy_close;
  assign slot_push  = prog_push || dummy_close;
  assign slot_index = dummy_close ? alloc_slot : act_slot;

  mw_alloc_slots u_slots (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .scratch_base_i        (cfg_i.scratch_base),
      .cell_mode_i           (cfg_i.cell_mode),
      .avail_o               (slot_avail),
      .avail_host_o          (slot_avail_host),
      .free_slot_o           (alloc_slot),
      .claim_i               (slot_claim),
      .push_i                (slot_push),
      .slot_i                (slot_index),
      .claim_stream_i        (act_stream),
      .claim_acc_i           (acc_q[act_stream]),
      .claim_parity_i        (act_is_last || dummy_close),
      .claim_discard_i       (dummy_close),
      .claim_k_i             (act_k),
      .claim_planes_i        (act_planes),
      .claim_block_i         (cur_sb_q[act_stream]),
      .claim_page_i          (cur_page_q[act_stream]),
      .place_i               (place),
      .place_slot_i          (act_slot),
      .place_count_i         (act_j + 1'b1),
      .unit_write_i          (unit_write),
      .unit_addr_i           ({act_slot, act_j[ProgUnitIdxWidth-1:0]}),
      .unit_entry_i          (intake_entry),
      .fill_write_o          (fill_write),
      .probe_block_i         (close_sb),
      .probe_busy_o          (close_slot_busy),
      .fail_i                (abandon && abandon_current && prog_open_q[act_stream]),
      .fail_slot_i           (prog_slot_q[act_stream]),
      .prog_o                (prog_o),
      .prog_valid_o          (prog_valid_o),
      .prog_ready_i          (prog_ready_i),
      .prog_done_i           (prog_done_i),
      .prog_done_valid_i     (prog_done_valid_i),
      .slot_rd_i             (slot_rd_i),
      .slot_rd_valid_i       (slot_rd_valid_i),
      .slot_rd_data_o        (slot_rd_data_o),
      .par_src_o             (par_src_o),
      .par_src_valid_o       (par_src_valid_o),
      .par_src_ready_i       (par_src_ready_i),
      .par_src_done_valid_i  (par_src_done_valid_i),
      .par_src_done_slot_i   (par_src_done_slot_i),
      .par_close_o           (par_close_o),
      .par_close_valid_o     (par_close_valid_o),
      .par_close_ready_i     (par_close_ready_i),
      .par_close_done_i      (par_close_done_i),
      .par_close_done_valid_i(par_close_done_valid_i),
      .meta_bad_o            (meta_bad),
      .meta_bad_valid_o      (meta_bad_valid),
      .meta_bad_ready_i      (meta_bad_ready),
      .host_bad_o            (host_bad),
      .host_bad_valid_o      (host_bad_valid),
      .host_bad_ready_i      (host_bad_ready),
      .abandon_i             (abandon_q),
      .retire_o              (drain_retire_go),
      .retire_stream_o       (drain_stream),
      .retire_sb_o           (drain_retire_sb),
      .rq_head_o             (rq_head),
      .rq_valid_o            (rq_valid),
      .rq_meta_o             (rq_meta),
      .rq_pop_i              (rq_pop),
      .rq_units_o            (rq_units),
      .upd_req_o             (upd_req_o),
      .upd_req_valid_o       (upd_req_valid_o),
      .upd_req_ready_i       (upd_req_ready_i),
      .meta_done_o           (meta_done_o),
      .meta_done_valid_o     (meta_done_valid_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_meta_bad_in_range, meta_bad_valid |-> (meta_bad.stream == MetaStream))
  `MW_ASSERT(a_host_bad_not_meta, host_bad_valid |-> (host_bad.stream != MetaStream))
  `MW_ASSERT(a_meta_record_meta, meta_record_valid_q |-> (meta_record_q.stream == MetaStream))
  `MW_ASSERT(a_place_in_geometry, unit_write |-> (act_planes != '0) && (act_j < act_cap))
  `MW_ASSERT(a_one_open, !(dummy_close && (prog_push || unit_write)))
  `MW_COVER(c_pad, pad)
  `MW_COVER(c_empty_push, empty_push)
  `MW_COVER(c_abandon, abandon && abandon_current)
  `MW_COVER(c_no_space, in_consume && !place)
  `MW_ASSERT(a_event_room, event_valid |-> event_ready)
  `MW_ASSERT(a_upd_ack_owed, upd_ack |-> (upd_owed_q != '0))
  `MW_COVER(c_close_queue_full, !event_ready && (place || pad))

  // Stripe order: a stream's programs in one superblock advance in (page, die program) order
  // Tracking ends with the last program of the superblock or its abandon, because GC can
  // erase the superblock and hand it back to the same stream, which starts again at page 0.
  logic [NumStreams-1:0][         SbWidth-1:0] last_push_sb_q;
  logic [NumStreams-1:0][PageWidth+KWidth-1:0] last_push_pos_q;
  logic [NumStreams-1:0]                       last_push_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_push_sb_q    <= '0;
      last_push_pos_q   <= '0;
      last_push_valid_q <= '0;
    end else if (prog_push) begin
      last_push_valid_q[act_stream] <= !sb_end;
      last_push_sb_q[act_stream]    <= cur_sb_q[act_stream];
      last_push_pos_q[act_stream]   <= {cur_page_q[act_stream], act_k};
    end else if (abandon && abandon_current) begin
      last_push_valid_q[act_stream] <= 1'b0;
    end
  end

  `MW_ASSERT(
      a_stripe_order,
      (prog_push && last_push_valid_q[act_stream] && (last_push_sb_q[act_stream] == cur_sb_q[act_stream])) |-> ({cur_page_q[act_stream], act_k} > last_push_pos_q[act_stream]))

  // A stream that reaches a superblock again has started it from its first program
  `MW_ASSERT(
      a_stripe_start,
      (prog_push && !last_push_valid_q[act_stream]) |-> ((cur_page_q[act_stream] == '0) && (act_k == cur_first_q[act_stream])))

  `MW_COVER(c_gc_pad_held, pad_hold[StreamWidth'(TempGc)] && prog_open_q[StreamWidth'(TempGc)])
  `MW_COVER(c_gc_last_free, open_done && stream_gc(open_stream) && (free_count_i[stream_part(
            open_stream)] == (SbWidth + 1)'(1)))
  `MW_COVER(c_host_gc_stalled, in_consume && !place && in_host && gc_status_i.stalled[act_part])
  `MW_COVER(c_host_no_victim, in_consume && !place && in_host && gc_status_i.no_victim[act_part])

  // Check host refusals against the GC status
  logic host_data;

  assign host_data = in_host && !stream_gc(act_stream);

  `MW_ASSERT(
      a_host_refuse_no_gc,
      (in_consume && !place && host_data) |-> (gc_status_i.no_victim[act_part] || gc_status_i.stalled[act_part]))
  `MW_COVER(
      c_host_waits_at_zero,
      in_valid && !special_valid && !in_consume && host_data && !cur_valid_q[act_stream] && (free_count_i[act_part] == '0))

endmodule
