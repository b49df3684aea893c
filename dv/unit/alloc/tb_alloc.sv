// Allocator testbench

module tb_alloc;
  import mw_pkg::*;

  localparam int unsigned Channels = 2;
  localparam int unsigned DiesPerCh = 2;
  localparam int unsigned Planes = 2;
  localparam int unsigned Pages = 4;
  localparam int unsigned PadTimeout = 300;
  localparam int unsigned HostUnits = 2500;
  localparam int unsigned MetaUnits = 40;
  localparam int unsigned GcUnits = 400;
  localparam int unsigned Part0First = 0;
  localparam int unsigned Part0Last = 47;
  localparam int unsigned Part1First = 48;
  localparam int unsigned Part1Last = 51;
  localparam int unsigned MetaFirst = 52;
  localparam int unsigned MetaLast = 63;
  localparam int MetaMinMembers = 4;
  localparam int MetaThinSb = 57;
  localparam int MetaShortSb = 59;
  localparam logic [AddrWidth-1:0] ScratchBase = 40'h10_0000_0000;
  localparam logic [AddrWidth-1:0] HostBase = 40'h01_0000_0000;
  localparam logic [AddrWidth-1:0] MetaBase = 40'h02_0000_0000;
  localparam logic [AddrWidth-1:0] GcBase = 40'h03_0000_0000;
  localparam int unsigned GcTags = 256;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic pwr_fail;

  wr_unit_t        wr_unit;
  logic            wr_unit_valid;
  logic            wr_unit_ready;
  unit_done_t      done;
  logic            done_valid;
  meta_wr_t        meta_wr;
  logic            meta_wr_valid;
  logic            meta_wr_ready;
  meta_done_t      meta_done;
  logic            meta_done_valid;
  logic            free_req_valid;
  logic            free_req_part;
  logic            free_req_ready;
  logic            free_rsp_valid;
  logic [SbWidth-1:0] free_rsp_sb;
  logic            free_rsp_empty;
  logic [1:0][SbWidth:0] free_count;
  sb_set_t         set;
  logic            set_valid;
  logic            set_ready;
  logic            mask_req_valid;
  logic [SbWidth-1:0] mask_req_sb;
  logic            mask_req_ready;
  logic            mask_rsp_valid;
  logic [MaxMembers-1:0] mask_rsp;
  logic                  retire_valid;
  logic [BlockWidth-1:0] retire_block;
  logic [MaxMembers-1:0] retire_members;
  logic                  retire_ready;
  jrec_t           jrec;
  logic            jrec_valid;
  logic            jrec_ready;
  logic            event_owed;
  logic [JrnlSeqWidth-1:0] jrnl_head;
  logic [JrnlSeqWidth-1:0] jrnl_durable;
  // Metadata log model: the first superblock written is never reclaimed
  logic meta_block_valid = 1'b0;
  logic [SbWidth-1:0] meta_block = '0;
  prog_req_t       prog;
  logic            prog_valid;
  logic            prog_ready;
  prog_done_t      prog_done;
  logic            prog_done_valid;
  slot_rd_t        slot_rd;
  logic            slot_rd_valid;
  die_unit_t       slot_rd_data;
  par_src_t        par_src;
  logic            par_src_valid;
  logic            par_src_ready;
  logic            par_src_done_valid;
  logic [ProgSlotWidth-1:0] par_src_done_slot;
  par_close_t      par_close;
  logic            par_close_valid;
  logic            par_close_ready;
  par_close_done_t par_close_done;
  logic            par_close_done_valid;
  upd_req_t        upd_req;
  logic            upd_req_valid;
  logic            upd_req_ready;
  upd_done_t       upd_done;
  logic            upd_done_valid;
  logic [WriteSeqWidth-1:0] write_seq;
  gc_unit_t        gc_unit;
  logic            gc_unit_valid;
  logic            gc_unit_ready;
  gc_unit_done_t   gc_done;
  logic            gc_done_valid;
  pace_evt_t       pace_evt;
  logic [1:0]      pace_hold;
  gc_part_status_t gc_status;
  logic [1:0]      mount_collect;
  gc_room_t        gc_room;

  mw_alloc u_dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .cfg_i                  (cfg),
    .pwr_fail_i             (pwr_fail),
    .wr_unit_i              (wr_unit),
    .wr_unit_valid_i        (wr_unit_valid),
    .wr_unit_ready_o        (wr_unit_ready),
    .done_o                 (done),
    .done_valid_o           (done_valid),
    .meta_wr_i              (meta_wr),
    .meta_wr_valid_i        (meta_wr_valid),
    .meta_wr_ready_o        (meta_wr_ready),
    .meta_done_o            (meta_done),
    .meta_done_valid_o      (meta_done_valid),
    .gc_unit_i              (gc_unit),
    .gc_unit_valid_i        (gc_unit_valid),
    .gc_unit_ready_o        (gc_unit_ready),
    .gc_done_o              (gc_done),
    .gc_done_valid_o        (gc_done_valid),
    .pace_evt_o             (pace_evt),
    .pace_hold_i            (pace_hold),
    .gc_status_i            (gc_status),
    .mount_collect_i        (mount_collect),
    .gc_room_o              (gc_room),
    .free_req_valid_o       (free_req_valid),
    .free_req_part_o        (free_req_part),
    .free_req_ready_i       (free_req_ready),
    .free_rsp_valid_i       (free_rsp_valid),
    .free_rsp_sb_i          (free_rsp_sb),
    .free_rsp_empty_i       (free_rsp_empty),
    .free_count_i           (free_count),
    .set_o                  (set),
    .set_valid_o            (set_valid),
    .set_ready_i            (set_ready),
    .mask_req_valid_o       (mask_req_valid),
    .mask_req_sb_o          (mask_req_sb),
    .mask_req_ready_i       (mask_req_ready),
    .mask_rsp_valid_i       (mask_rsp_valid),
    .mask_rsp_i             (mask_rsp),
    .retire_valid_o         (retire_valid),
    .retire_block_o         (retire_block),
    .retire_members_o       (retire_members),
    .retire_ready_i         (retire_ready),
    .jrec_o                 (jrec),
    .jrec_valid_o           (jrec_valid),
    .jrec_ready_i           (jrec_ready),
    .jrnl_head_i            (jrnl_head),
    .jrnl_durable_i         (jrnl_durable),
    .event_owed_o           (event_owed),
    .meta_block_valid_i     (meta_block_valid),
    .meta_block_i           (meta_block),
    .meta_pad_hold_i        (1'b0),
    .meta_restart_valid_i   (1'b0),
    .meta_restart_sb_i      ('0),
    .seq_load_valid_i       (1'b0),
    .seq_load_i             ('0),
    .prog_o                 (prog),
    .prog_valid_o           (prog_valid),
    .prog_ready_i           (prog_ready),
    .prog_done_i            (prog_done),
    .prog_done_valid_i      (prog_done_valid),
    .slot_rd_i              (slot_rd),
    .slot_rd_valid_i        (slot_rd_valid),
    .slot_rd_data_o         (slot_rd_data),
    .par_src_o              (par_src),
    .par_src_valid_o        (par_src_valid),
    .par_src_ready_i        (par_src_ready),
    .par_src_done_valid_i   (par_src_done_valid),
    .par_src_done_slot_i    (par_src_done_slot),
    .par_close_o            (par_close),
    .par_close_valid_o      (par_close_valid),
    .par_close_ready_i      (par_close_ready),
    .par_close_done_i       (par_close_done),
    .par_close_done_valid_i (par_close_done_valid),
    .upd_req_o              (upd_req),
    .upd_req_valid_o        (upd_req_valid),
    .upd_req_ready_i        (upd_req_ready),
    .upd_done_i             (upd_done),
    .upd_done_valid_i       (upd_done_valid),
    .write_seq_o            (write_seq),
    .spare_valid_o          (),
    .spare_sb_o             (),
    .spare_mask_o           (),
    .meta_ahead_valid_o     (),
    .meta_ahead_sb_o        ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned     map_idx;
    logic [AddrWidth-1:0] addr;
    int unsigned     tag;
    int unsigned     part;
    int unsigned     stream;
    bit              meta;
    bit              gc;
    map_entry_t      expected;
    oob_t            oob;
  } unit_t;

  logic [MaxMembers-1:0] sb_mask [64];
  int unsigned free_list [2][$];
  int          sb_owner [64];
  sb_state_e   sb_state [64];
  longint      sb_open_seq [64];
  bit          sb_failed [64];
  sb_set_t     sb_close_set [64];
  bit          sb_retired [64];

  // Superblock events: the record first, then the table write, owed in between
  int          open_record [int];
  jrec_t       close_record [int];
  bit          owed_model;
  int unsigned events_recorded;
  int unsigned second_closes;
  int unsigned second_head;
  int unsigned second_left;
  int unsigned second_dropped;

  // Hold the table write of one superblock, and fail the last program of a
  // superblock of one stream
  int          hold_sb = -1;
  bit          hold_failed_sb;
  int          fail_last_stream = -1;
  int          fail_last_sb = -1;

  unit_t       units_by_addr [logic [AddrWidth-1:0]];
  bit          host_pending [int unsigned];
  bit          meta_pending [int unsigned];
  bit          gc_pending [int unsigned];
  bit          gc_updated [int unsigned];
  int unsigned gc_unit_idx [int unsigned];
  map_entry_t  map_model [int unsigned];
  int          data_programmed [int];
  int          data_updated [int];
  int unsigned programmed [int unsigned];
  int          last_page [int unsigned];
  int          meta_progs [int];
  oob_t        parity_oob [NumProgSlots][UnitsPerPlanePage];
  longint      seq_seen [longint unsigned];
  longint      prog_seq_prev;
  bit          prog_pad_seen;

  typedef struct {
    longint unsigned pos;
    longint unsigned seq;
  } order_t;
  order_t      block_order [int unsigned][$];

  int host_sent;
  int host_updated;
  int host_no_space;
  int meta_sent;
  int meta_completed;
  int progs_done;
  int progs_failed;
  int pad_units;
  int parity_only_progs;
  int meta_parity_moved;
  int retired_sets;
  int gc_sent;
  int gc_committed;
  int gc_cas_failed;
  int gc_no_space;
  int closes_checked;
  int host_taken [2];
  int host_full [2];
  int gc_taken [2];
  int gc_full [2];
  int host_placed_evts [2];
  int gc_placed_evts [2];
  int held_waits;
  int foreign_dones;
  int gc_failed_units;

  function automatic int unsigned member(input int ch, input int die, input int plane);
    return unsigned'(ch * 8 + die * 2 + plane);
  endfunction

  function automatic logic [1:0] good_planes(input int sb, input int ch, input int die);
    return {sb_mask[sb][member(ch, die, 1)], sb_mask[sb][member(ch, die, 0)]};
  endfunction

  // Last good die program of a row in stripe order, as {die, ch}
  function automatic int last_die_program(input int sb, input logic [MaxMembers-1:0] lost = '0);
    int last;
    logic [MaxMembers-1:0] left;
    left = sb_mask[sb] & ~lost;
    last = -1;
    for (int die = 0; die < DiesPerCh; die++) begin
      for (int ch = 0; ch < Channels; ch++) begin
        if ({left[member(ch, die, 1)], left[member(ch, die, 0)]} != 2'b00) begin
          last = die * 8 + ch;
        end
      end
    end
    return last;
  endfunction

  function automatic int count_ones(input logic [MaxMembers-1:0] mask);
    return $countones(mask);
  endfunction

  // Refusals the GC space rules allow: a host stream at the GC reserve once GC has
  // no victim or is stalled, and a GC stream below two free superblocks unless the
  // mount's collection or a last fit may take the last one
  function automatic bit host_may_refuse(input int part);
    return (gc_status.no_victim[part] || gc_status.stalled[part]) &&
           (free_list[part].size() <= int'(cfg.gc_reserve));
  endfunction

  function automatic bit gc_may_refuse(input int part);
    return free_list[part].size() <= ((mount_collect[part] || gc_status.last_fit[part]) ? 0 : 1);
  endfunction

  function automatic int unsigned ppa_key(input ppa_t ppa);
    return unsigned'(32'(ppa));
  endfunction

  // ---------------------------------------------------------------------------
  // Superblock table and mask stubs
  // ---------------------------------------------------------------------------

  // A superblock leaves OPEN only after every unit programmed into it has had its
  // update answered and no program of it is still at the die
  function automatic void check_close(input int sb, input string state);
    int programmed_units;
    int updated_units;
    programmed_units = data_programmed.exists(sb) ? data_programmed[sb] : 0;
    updated_units = data_updated.exists(sb) ? data_updated[sb] : 0;
    if (programmed_units != updated_units) begin
      $fatal(1, "superblock %0d set %s with %0d of %0d programmed units updated", sb, state,
             updated_units, programmed_units);
    end
    foreach (prog_read_q[i]) begin
      if (int'(prog_read_q[i].req.block) == sb) $fatal(1, "superblock %0d set %s with a program at the die", sb, state);
    end
    foreach (prog_wait_q[i]) begin
      if (int'(prog_wait_q[i].req.block) == sb) $fatal(1, "superblock %0d set %s with a program at the die", sb, state);
    end
    closes_checked++;
  endfunction

  // Match a close with the SB_CLOSE record that went ahead of it
  function automatic void take_close_record(input int sb, input sb_set_t set);
    jrec_t rec;
    if (!close_record.exists(sb) || !owed_model) begin
      $fatal(1, "superblock %0d set %0d before its SB_CLOSE record", sb, set.state);
    end
    rec = close_record[sb];
    if (rec.map_idx[15] != (set.state == SbRetiring) ||
        48'({rec.old_loc.ppa, rec.new_loc.ppa}) != set.close_seq ||
        rec.map_idx[SbWidth+:StreamWidth] != set.owner || rec.old_loc.valid || rec.new_loc.valid) begin
      $fatal(1, "close record %p does not carry the state and close sequence of %p", rec, set);
    end
    close_record.delete(sb);
    owed_model <= 1'b0;
  endfunction

  int free_rsp_due;
  int free_rsp_part_q;
  int mask_due [$];
  int mask_sb_q [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (free_req_valid && free_req_ready) begin
        free_rsp_due = int'(cycle) + $urandom_range(1, 4);
        free_rsp_part_q = int'(free_req_part);
      end
      if (mask_req_valid && mask_req_ready) begin
        mask_due.push_back(int'(cycle) + $urandom_range(1, 3));
        mask_sb_q.push_back(int'(mask_req_sb));
      end
      if (set_valid && set_ready) begin
        int sb;
        sb = int'(set.sb);
        case (set.state)
          SbOpen: begin
            if (sb_state[sb] != SbFree || sb_owner[sb] != -2) begin
              $fatal(1, "OPEN of superblock %0d that was not popped", sb);
            end
            if (int'(set.capacity) != (count_ones(sb_mask[sb]) - 1) * Pages * 4) begin
              $fatal(1, "superblock %0d capacity %0d wrong", sb, set.capacity);
            end
            if (set.part != (sb >= int'(Part1First))) begin
              $fatal(1, "superblock %0d opened in the wrong partition", sb);
            end
            if (!open_record.exists(sb) || open_record[sb] != int'(set.owner) || !owed_model) begin
              $fatal(1, "superblock %0d set OPEN before its SB_OPEN record", sb);
            end
            open_record.delete(sb);
            owed_model <= 1'b0;
            sb_state[sb] = SbOpen;
            sb_owner[sb] = int'(set.owner);
          end
          SbClosed: begin
            sb_close_set[sb] = set;
            take_close_record(sb, set);
            if (sb_state[sb] != SbOpen || sb_owner[sb] != int'(set.owner)) begin
              $fatal(1, "CLOSE of superblock %0d in state %0d", sb, sb_state[sb]);
            end
            if (set.close_seq > write_seq + 1) begin
              $fatal(1, "close sequence ahead of the write sequence");
            end
            sb_state[sb] = SbClosed;
          end
          SbRetiring: begin
            if (sb_state[sb] == SbClosed && (set.capacity != sb_close_set[sb].capacity ||
                                             set.part != sb_close_set[sb].part)) begin
              $fatal(1, "second close of superblock %0d changes more than its state: %p after %p", sb,
                     set, sb_close_set[sb]);
            end
            sb_close_set[sb] = set;
            if (!close_record.exists(sb)) begin
              $fatal(1, "superblock %0d set RETIRING from state %0d without an SB_CLOSE record", sb,
                     sb_state[sb]);
            end
            take_close_record(sb, set);
            if (!sb_failed[sb]) begin
              $fatal(1, "superblock %0d retired without a failed program", sb);
            end
            if (!sb_block_marked[sb]) begin
              $fatal(1, "superblock %0d turned RETIRING before its failed block was marked", sb);
            end
            sb_state[sb] = SbRetiring;
            sb_retired[sb] = 1'b1;
            retired_sets++;
          end
          default: $fatal(1, "unexpected superblock state %0d", set.state);
        endcase
      end
    end
  end

  always @(negedge clk) begin
    free_req_ready = ($urandom_range(0, 2) != 0);
    mask_req_ready = ($urandom_range(0, 2) != 0);
    set_ready = !(set_valid && int'(set.sb) == hold_sb) && ($urandom_range(0, 3) != 0);
    free_rsp_valid = 1'b0;
    mask_rsp_valid = 1'b0;
    if (free_rsp_due >= 0 && int'(cycle) >= free_rsp_due) begin
      free_rsp_valid = 1'b1;
      free_rsp_empty = (free_list[free_rsp_part_q].size() == 0);
      free_rsp_sb = '0;
      if (!free_rsp_empty) begin
        free_rsp_sb = SbWidth'(free_list[free_rsp_part_q].pop_front());
        sb_owner[free_rsp_sb] = -2;
      end
      free_rsp_due = -1;
    end
    if (mask_due.size() != 0 && int'(cycle) >= mask_due[0]) begin
      void'(mask_due.pop_front());
      mask_rsp_valid = 1'b1;
      mask_rsp = sb_mask[mask_sb_q.pop_front()];
    end
    free_count[0] = (SbWidth + 1)'(free_list[0].size());
    free_count[1] = (SbWidth + 1)'(free_list[1].size());
  end

  // ---------------------------------------------------------------------------
  // Failed blocks: one retire write, then one SB_BAD record per plane
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned block;
    int unsigned page;
    int unsigned ch;
    int unsigned die;
    logic [MaxPlanes-1:0] planes_left;
    bit          marked;
  } failed_prog_t;

  failed_prog_t failed_progs [$];
  bit           sb_block_marked [64];
  logic [MaxMembers-1:0] retired_members [int];
  int unsigned  retire_writes;
  int unsigned  meta_retire_writes;
  int           meta_top_page   [int];
  int           meta_mark_page  [int];
  int unsigned  meta_stay_progs;
  int unsigned  bad_records;
  logic [MaxMembers-1:0] meta_lost [int];
  int           meta_open_sb = -1;
  int unsigned  meta_sb_changes;

  // Failed members of a metadata superblock before each failure, and the top page then
  typedef struct {
    int                    sb;
    int                    page;
    logic [MaxMembers-1:0] lost;
  } meta_turn_t;
  meta_turn_t meta_turns [$];

  function automatic logic [MaxMembers-1:0] failed_members(failed_prog_t f);
    logic [MaxMembers-1:0] m;
    m = '0;
    for (int p = 0; p < MaxPlanes; p++) begin
      if (f.planes_left[p]) m[member(int'(f.ch), int'(f.die), p)] = 1'b1;
    end
    return m;
  endfunction

  function automatic int meta_left(input int sb);
    return count_ones(sb_mask[sb] & ~(meta_lost.exists(sb) ? meta_lost[sb] : '0));
  endfunction

  // Stall the retire write one cycle in three, apart from the shared random stream
  always @(negedge clk) begin
    retire_ready = (cycle % 3 != 1);
  end

  always @(posedge clk) begin
    if (rst_n && retire_valid && retire_ready) begin
      int hit;
      hit = -1;
      foreach (failed_progs[i]) begin
        if (hit < 0 && !failed_progs[i].marked && failed_progs[i].block == int'(retire_block) &&
            failed_members(failed_progs[i]) == retire_members) begin
          hit = i;
        end
      end
      if (hit < 0) begin
        $fatal(1, "retire write of block %0d members %h matches no failed program", retire_block,
               retire_members);
      end
      failed_progs[hit].marked = 1'b1;
      sb_block_marked[retire_block] = 1'b1;
      if (!retired_members.exists(int'(retire_block))) retired_members[int'(retire_block)] = '0;
      retired_members[int'(retire_block)] |= retire_members;
      retire_writes++;
      // A failed metadata program is marked here and journaled later
      if (retire_block >= MetaFirst) begin
        meta_retire_writes++;
        if (!meta_lost.exists(int'(retire_block))) meta_lost[int'(retire_block)] = '0;
        meta_turns.push_back('{int'(retire_block), meta_top_page[int'(retire_block)],
                               meta_lost[int'(retire_block)]});
        meta_lost[int'(retire_block)] |= retire_members;
        if (!meta_mark_page.exists(int'(retire_block))) begin
          meta_mark_page[int'(retire_block)] = meta_top_page[int'(retire_block)];
        end
      end
    end
  end

  task automatic check_bad_record(input jrec_t r);
    int hit;
    int sb;
    int want_stream;
    ppa_t ppa;
    ppa = r.new_loc.ppa;
    sb = int'(r.map_idx[SbWidth-1:0]);
    if (!r.new_loc.valid || r.old_loc.valid || ppa.unit != '0 || int'(ppa.block) != sb ||
        !r.map_idx[15]) begin
      $fatal(1, "SB_BAD record %h malformed", r);
    end
    want_stream = (sb >= int'(MetaFirst)) ? NumStreams - 1 : sb_owner[sb];
    if (int'(r.map_idx[SbWidth+:StreamWidth]) != want_stream ||
        r.map_idx[SbWidth+StreamWidth] != ((sb >= int'(Part1First)) && (sb < int'(MetaFirst)))) begin
      $fatal(1, "SB_BAD record of superblock %0d names stream %0d", sb,
             r.map_idx[SbWidth+:StreamWidth]);
    end
    hit = -1;
    foreach (failed_progs[i]) begin
      if (hit < 0 && failed_progs[i].marked && failed_progs[i].block == int'(ppa.block) &&
          failed_progs[i].page == int'(ppa.page) && failed_progs[i].ch == int'(ppa.ch) &&
          failed_progs[i].die == int'(ppa.die) && failed_progs[i].planes_left[ppa.plane]) begin
        hit = i;
      end
    end
    // A retire write names no page, so two failed programs of one die in one block
    // are told apart by their records. Move the mark to the failure that this record names.
    if (hit < 0) begin
      int other;
      other = -1;
      foreach (failed_progs[i]) begin
        if (hit < 0 && !failed_progs[i].marked && failed_progs[i].block == int'(ppa.block) &&
            failed_progs[i].page == int'(ppa.page) && failed_progs[i].ch == int'(ppa.ch) &&
            failed_progs[i].die == int'(ppa.die) && failed_progs[i].planes_left[ppa.plane]) begin
          hit = i;
        end
      end
      foreach (failed_progs[i]) begin
        if (other < 0 && hit >= 0 && failed_progs[i].marked && failed_progs[i].block == int'(ppa.block) &&
            failed_progs[i].page != int'(ppa.page) &&
            failed_members(failed_progs[i]) == failed_members(failed_progs[hit])) begin
          other = i;
        end
      end
      if (hit < 0 || other < 0) $fatal(1, "SB_BAD record for PPA %h without a marked failure", ppa);
      failed_progs[other].marked = 1'b0;
      failed_progs[hit].marked = 1'b1;
    end
    failed_progs[hit].planes_left[ppa.plane] = 1'b0;
    if (failed_progs[hit].planes_left == '0) failed_progs.delete(hit);
    bad_records++;
  endtask

  // ---------------------------------------------------------------------------
  // Journal stub: records become durable after a delay
  // ---------------------------------------------------------------------------

  bit jrec_hold;
  bit durable_hold;
  longint durable_due [$];
  logic [JrnlSeqWidth-1:0] durable_value [$];

  always @(posedge clk) begin
    if (rst_n && jrec_valid && jrec_ready) begin
      if (jrec.typ == JrSbOpen) begin
        int sb;
        sb = int'(jrec.map_idx[SbWidth-1:0]);
        if (sb_state[sb] != SbFree || sb_owner[sb] != -2 || open_record.exists(sb)) begin
          $fatal(1, "open record of superblock %0d that was not popped", sb);
        end
        open_record[sb] = int'(jrec.map_idx[SbWidth+:StreamWidth]);
        owed_model <= 1'b1;
        events_recorded++;
        sb_open_seq[sb] = longint'(jrnl_head);
      end else if (jrec.typ == JrSbBad) begin
        check_bad_record(jrec);
      end else if (jrec.typ == JrSbClose) begin
        int sb;
        sb = int'(jrec.map_idx[SbWidth-1:0]);
        // A RETIRING close may follow a CLOSED one, after a program of the superblock failed
        if (close_record.exists(sb) ||
            !(sb_state[sb] == SbOpen || (sb_state[sb] == SbClosed && jrec.map_idx[15]))) begin
          $fatal(1, "close record %p of superblock %0d in state %0d", jrec, sb, sb_state[sb]);
        end
        if (sb_state[sb] == SbClosed) begin
          if (!sb_failed[sb] || jrec.map_idx[SbWidth+:StreamWidth] != StreamWidth'(sb_owner[sb]) ||
              48'({jrec.old_loc.ppa, jrec.new_loc.ppa}) != sb_close_set[sb].close_seq) begin
            $fatal(1, "second close record %p of superblock %0d does not repeat its close", jrec, sb);
          end
          second_closes++;
        end
        check_close(sb, "journaled");
        close_record[sb] = jrec;
        owed_model <= 1'b1;
        events_recorded++;
      end else begin
        $fatal(1, "unexpected journal record type %0d", jrec.typ);
      end
      durable_due.push_back(longint'(cycle) + longint'($urandom_range(30, 400)));
      durable_value.push_back(jrnl_head + 1'b1);
      jrnl_head <= jrnl_head + 1'b1;
    end
  end

  // Count how closes of superblocks already left by their stream enter the queue
  always @(posedge clk) begin
    if (rst_n && u_dut.u_open.close_take && u_dut.u_open.close_left) begin
      if (u_dut.u_open.close_drop) second_dropped++;
      else if (u_dut.u_open.head_hit) second_head++;
      else if (u_dut.u_open.left_found) second_left++;
    end
  end

  // The table write of a journaled event is owed from the cycle after its record
  always @(posedge clk) begin
    if (!rst_n) begin
      owed_model <= 1'b0;
    end else if (event_owed !== owed_model) begin
      $fatal(1, "event owed %0b, expected %0b", event_owed, owed_model);
    end
  end

  always @(negedge clk) begin
    jrec_ready = !jrec_hold && ($urandom_range(0, 3) != 0);
    if (!durable_hold && durable_due.size() != 0 && longint'(cycle) >= durable_due[0]) begin
      void'(durable_due.pop_front());
      jrnl_durable = durable_value.pop_front();
    end
  end

  // ---------------------------------------------------------------------------
  // Die scheduler stub: reads every unit through the slot port
  // ---------------------------------------------------------------------------

  typedef struct {
    prog_req_t req;
    longint    due;
    bit        fail;
  } prog_entry_t;

  int          fail_stream;
  int unsigned fail_pct = 3;
  bit          fail_meta;
  prog_entry_t prog_read_q [$];
  prog_entry_t prog_wait_q [$];
  die_unit_t   prog_units [NumProgSlots][UnitsPerProgram];
  int          read_index;
  bit          read_pending;
  prog_req_t   read_req;
  int          read_j;

  always @(posedge clk) begin
    if (rst_n) begin
      if (prog_valid && prog_ready) begin
        prog_entry_t e;
        int key;
        int sb;
        logic [1:0] planes;
        bit fresh_use;
        sb = int'(prog.block);
        planes = good_planes(sb, int'(prog.ch), int'(prog.die));
        if (prog.plane_mask != planes || planes == 2'b00) begin
          $fatal(1, "program plane mask %b, good planes %b", prog.plane_mask, planes);
        end
        if (int'(prog.count) != 4 * count_ones(64'(planes))) begin
          $fatal(1, "program unit count %0d wrong", prog.count);
        end
        if (sb >= int'(MetaFirst) && count_ones(sb_mask[sb]) < MetaMinMembers) begin
          $fatal(1, "program into metadata superblock %0d with %0d members", sb,
                 count_ones(sb_mask[sb]));
        end
        if (sb >= int'(MetaFirst)) begin
          meta_progs[sb]++;

          fresh_use = (prog.page == '0) && (sb != meta_open_sb);

          // Leave a metadata superblock only after its last row, or when a failure
          // left fewer than max(MIN_MEMBERS, 2) good members
          if (prog.page == '0 && sb != meta_open_sb) begin
            if (meta_open_sb >= 0 && meta_top_page[meta_open_sb] != int'(Pages) - 1 &&
                meta_left(meta_open_sb) >= ((MetaMinMembers > 2) ? MetaMinMembers : 2)) begin
              $fatal(1, "metadata stream left superblock %0d after page %0d with %0d good members",
                     meta_open_sb, meta_top_page[meta_open_sb], meta_left(meta_open_sb));
            end
            meta_open_sb = sb;
            meta_sb_changes++;
          end

          // Drop the failed members of an earlier use, because the reopen takes the full mask
          if (fresh_use) begin
            meta_lost.delete(sb);
            meta_mark_page.delete(sb);
            for (int i = meta_turns.size() - 1; i >= 0; i--) begin
              if (meta_turns[i].sb == sb) meta_turns.delete(i);
            end
          end

          // Count rows started in a metadata superblock after its failed block was marked
          if (prog.page == '0) meta_top_page[sb] = 0;
          if (meta_mark_page.exists(sb) && int'(prog.page) > meta_mark_page[sb] + 1) meta_stay_progs++;
          if (int'(prog.page) > meta_top_page[sb]) meta_top_page[sb] = int'(prog.page);
          if (!meta_block_valid) begin
            meta_block_valid = 1'b1;
            meta_block = SbWidth'(sb);
          end
        end
        key = sb * 4096 + int'(prog.ch) * 16 + int'(prog.die);
        if (!last_page.exists(key)) begin
          last_page[key] = -1;
        end
        if (int'(prog.page) != last_page[key] + 1) begin
          $fatal(1, "block %0d ch %0d die %0d page %0d after page %0d", sb, prog.ch, prog.die,
                 prog.page, last_page[key]);
        end
        last_page[key] = int'(prog.page);
        if ((int'(prog.die) * 8 + int'(prog.ch)) == last_die_program(sb) && planes != 2'b11) begin
          parity_only_progs++;
        end
        if (sb < int'(MetaFirst) &&
            !seq_reached(jrnl_durable, JrnlSeqWidth'(sb_open_seq[sb] + 1))) begin
          $fatal(1, "program to superblock %0d before its open record is durable", sb);
        end
        e.req = prog;
        e.due = 0;
        e.fail = ($urandom_range(0, 99) < fail_pct);
        if (fail_stream >= 0 && sb < int'(MetaFirst) && sb_owner[sb] == fail_stream) begin
          e.fail = 1'b1;
          fail_stream = -1;
        end
        if (fail_meta && sb >= int'(MetaFirst)) begin
          e.fail = 1'b1;
          fail_meta = 1'b0;
        end
        if (fail_last_stream >= 0 && sb < int'(MetaFirst) && sb_owner[sb] == fail_last_stream &&
            int'(prog.page) == int'(Pages) - 1 &&
            int'(prog.die) * 8 + int'(prog.ch) == last_die_program(sb)) begin
          e.fail = 1'b1;
          fail_last_sb = sb;
          fail_last_stream = -1;
          if (hold_failed_sb) hold_sb = sb;
        end
        prog_read_q.push_back(e);
      end
      if (slot_rd_valid) begin
        read_pending <= 1'b1;
      end else begin
        read_pending <= 1'b0;
      end
    end
  end

  // Check one unit read back from the slot RAM
  // A NO_SPACE completion carries only the tag, so a guess can name the wrong unit of
  // that tag. A unit that is still programmed or updated moves the guess to another
  // outstanding unit of the tag.
  task automatic move_no_space_guess(input int unsigned idx);
    int unsigned other;
    bit found;
    if (host_pending.exists(idx) || !no_space_guess.exists(idx)) return;
    found = 1'b0;
    foreach (host_pending[i]) begin
      if (!found && (i % NumTags) == (idx % NumTags) &&
          host_may_refuse(units_by_addr[HostBase + AddrWidth'(i) * 4096].part)) begin
        other = i;
        found = 1'b1;
      end
    end
    if (!found) begin
      $fatal(1, "map index %0d still in flight after NO_SPACE of every unit of its tag", idx);
    end
    no_space_guess.delete(idx);
    no_space_guess[other] = 1'b1;
    host_pending.delete(other);
    host_pending[idx] = 1'b1;
  endtask

  task automatic check_unit(input prog_req_t req, input int j, input die_unit_t u);
    int sb;
    int die_index;
    logic [1:0] planes;
    bit parity_die;
    int parity_plane;
    logic exp_plane;
    sb = int'(req.block);
    planes = req.plane_mask;
    exp_plane = (planes == 2'b11) ? j[2] : planes[1];
    if (u.plane != exp_plane || u.unit != UnitWidth'(j)) begin
      $fatal(1, "slot %0d unit %0d sits at plane %0d unit %0d", req.slot, j, u.plane, u.unit);
    end
    die_index = int'(req.die) * 8 + int'(req.ch);
    parity_die = (die_index == last_die_program(sb));

    // Move the parity die of a metadata row off the dies of failed programs. A row
    // issued up to one page past a failure may still have the layout from before
    // it, so there the unit kind picks among those last dies.
    if (meta_lost.exists(sb)) begin
      bit layout_open;
      bit candidate;
      layout_open = 1'b0;
      candidate = (die_index == last_die_program(sb, meta_lost[sb]));
      foreach (meta_turns[i]) begin
        if (meta_turns[i].sb == sb && int'(req.page) <= meta_turns[i].page + 1) begin
          layout_open = 1'b1;
          if (die_index == last_die_program(sb, meta_turns[i].lost)) candidate = 1'b1;
        end
      end
      parity_die = candidate && (!layout_open || u.oob.kind == OobParity);
    end
    parity_plane = planes[1] ? 1 : 0;
    if (parity_die && int'(u.plane) == parity_plane) begin
      if (die_index != last_die_program(sb) && u.unit == '0) meta_parity_moved++;
      if (u.oob.kind != OobParity ||
          u.addr != ScratchBase + ScratchParityOffset + AddrWidth'(req.slot) * 16384 +
                    AddrWidth'(u.unit) * 4096 ||
          u.oob != parity_oob[req.slot][u.unit]) begin
        $fatal(1, "parity unit %0d of slot %0d wrong: kind %0d addr %h", j, req.slot,
               u.oob.kind, u.addr);
      end
      return;
    end
    if (j == 0) begin
      prog_seq_prev = -1;
      prog_pad_seen = 1'b0;
    end
    if (u.oob.kind == OobPad) begin
      prog_pad_seen = 1'b1;
    end else if (prog_pad_seen) begin
      $fatal(1, "slot %0d unit %0d: unit of kind %0d after a pad unit", req.slot, j, u.oob.kind);
    end
    if (longint'(u.oob.seq) <= prog_seq_prev) begin
      $fatal(1, "slot %0d unit %0d: sequence %0h not above %0h of the unit before", req.slot, j,
             u.oob.seq, prog_seq_prev);
    end
    prog_seq_prev = longint'(u.oob.seq);
    if (seq_seen.exists(u.oob.seq)) begin
      $fatal(1, "write sequence %0h used twice (kind %0d)", u.oob.seq, u.oob.kind);
    end
    seq_seen[u.oob.seq] = longint'(u.addr);
    case (u.oob.kind)
      OobPad: begin
        if (u.addr < ScratchBase + AddrWidth'(req.slot) * 16384 ||
            u.addr >= ScratchBase + AddrWidth'(req.slot + 1) * 16384) begin
          $fatal(1, "pad unit outside the slot's parity buffer");
        end
      end
      OobHost, OobJournal, OobGc: begin
        unit_t src;
        longint unsigned pos;
        if (!units_by_addr.exists(u.addr)) begin
          $fatal(1, "unit with unknown source %h", u.addr);
        end
        src = units_by_addr[u.addr];
        if (!src.meta && !src.gc) move_no_space_guess(src.map_idx);
        if (src.meta ? !meta_pending.exists(src.tag) :
            src.gc ? !gc_pending.exists(src.tag) : !host_pending.exists(src.map_idx)) begin
          $fatal(1, "unit %h programmed but not outstanding", u.addr);
        end
        if (src.gc) begin
          if (u.oob.kind != OobGc || u.oob.word != 32'(src.map_idx) ||
              u.oob.aux != 16'({src.part[0], 3'(src.stream)}) || u.oob.index != '0 ||
              u.oob.epoch != '0) begin
            $fatal(1, "GC unit OOB wrong for map index %0d", src.map_idx);
          end
          if (sb_owner[sb] != int'(src.stream)) begin
            $fatal(1, "GC unit of map index %0d placed in superblock %0d of stream %0d",
                   src.map_idx, sb, sb_owner[sb]);
          end
        end else if (src.meta) begin
          if (u.oob.kind != src.oob.kind || u.oob.word != src.oob.word ||
              u.oob.index != src.oob.index || sb < int'(MetaFirst)) begin
            $fatal(1, "metadata unit OOB or placement wrong");
          end
        end else begin
          if (u.oob.kind != OobHost || u.oob.word != 32'(src.map_idx) ||
              u.oob.aux != 16'({src.part[0], 3'(src.stream)}) || u.oob.index != '0 ||
              u.oob.epoch != '0) begin
            $fatal(1, "host unit OOB wrong for map index %0d", src.map_idx);
          end
          if (sb_owner[sb] != int'(src.stream)) begin
            $fatal(1, "map index %0d placed in superblock %0d of stream %0d", src.map_idx, sb,
                   sb_owner[sb]);
          end
        end
        pos = longint'(req.page) * 1024 + longint'(req.die) * 256 + longint'(req.ch) * 16 +
              longint'(j);
        block_order[sb].push_back('{pos, u.oob.seq});
      end
      default: $fatal(1, "unit of kind %0d in a data position", u.oob.kind);
    endcase
  endtask

  always @(negedge clk) begin
    prog_ready = ($urandom_range(0, 3) != 0);
    // Capture the unit read in the previous cycle
    if (read_pending) begin
      prog_units[read_req.slot][read_j] = slot_rd_data;
      check_unit(read_req, read_j, slot_rd_data);
      if (slot_rd_data.oob.kind == OobPad) begin
        pad_units++;
      end
      read_j++;
      if (read_j == int'(read_req.count)) begin
        prog_entry_t e;
        e = prog_read_q.pop_front();
        e.due = longint'(cycle) + longint'($urandom_range(10, 300));
        prog_wait_q.push_back(e);
        read_j = 0;
      end
    end
    slot_rd_valid = 1'b0;
    if (rst_n && prog_read_q.size() != 0 && $urandom_range(0, 3) != 0) begin
      read_req = prog_read_q[0].req;
      slot_rd_valid = 1'b1;
      slot_rd.slot = read_req.slot;
      slot_rd.index = ProgUnitIdxWidth'(read_j);
    end
    // Complete one due program
    prog_done_valid = 1'b0;
    for (int i = 0; i < prog_wait_q.size(); i++) begin
      if (prog_wait_q[i].due <= longint'(cycle)) begin
        prog_entry_t e;
        e = prog_wait_q[i];
        prog_wait_q.delete(i);
        prog_done_valid = 1'b1;
        prog_done.slot = e.req.slot;
        prog_done.status = e.fail ? DieProgFail : DieOk;
        progs_done++;
        if (e.fail) begin
          failed_prog_t f;
          progs_failed++;
          sb_failed[e.req.block] = 1'b1;
          f.block = int'(e.req.block);
          f.page = int'(e.req.page);
          f.ch = int'(e.req.ch);
          f.die = int'(e.req.die);
          f.planes_left = e.req.plane_mask;
          f.marked = 1'b0;
          failed_progs.push_back(f);
          for (int j = 0; j < int'(e.req.count); j++) begin
            if (prog_units[e.req.slot][j].oob.kind == OobGc) gc_failed_units++;
          end
        end else begin
          for (int j = 0; j < int'(e.req.count); j++) begin
            die_unit_t u;
            ppa_t ppa;
            u = prog_units[e.req.slot][j];
            ppa.block = e.req.block;
            ppa.page = e.req.page;
            ppa.ch = e.req.ch;
            ppa.die = e.req.die;
            ppa.plane = u.plane;
            ppa.unit = u.unit;
            if (programmed.exists(ppa_key(ppa))) begin
              $fatal(1, "PPA %h programmed twice", ppa);
            end
            if (u.oob.kind == OobHost || u.oob.kind == OobGc) begin
              data_programmed[int'(e.req.block)] = (data_programmed.exists(int'(e.req.block)) ?
                                                    data_programmed[int'(e.req.block)] : 0) + 1;
            end
            if (u.oob.kind == OobHost || u.oob.kind == OobJournal || u.oob.kind == OobGc) begin
              programmed[ppa_key(ppa)] = unsigned'(32'(u.addr >> 12));
            end else begin
              programmed[ppa_key(ppa)] = 0;
            end
          end
        end
        break;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Parity stub
  // ---------------------------------------------------------------------------

  oob_t    acc_oob [NumAccumulators][UnitsPerPlanePage];
  bit      acc_used [NumAccumulators][UnitsPerPlanePage];
  bit      acc_closing [NumAccumulators];
  longint  src_done_due [$];
  int      src_done_slots [$];
  longint  close_due [$];
  par_close_t close_req [$];
  longint  last_close_done;

  always @(posedge clk) begin
    if (rst_n) begin
      if (par_src_valid && par_src_ready) begin
        if (acc_closing[par_src.acc]) begin
          $fatal(1, "source for accumulator %0d while it closes", par_src.acc);
        end
        if (par_src.oob.kind == OobPad) begin
          $fatal(1, "pad unit of slot %0d sent as a parity source", par_src.slot);
        end
        if (!units_by_addr.exists(par_src.addr)) begin
          $fatal(1, "parity source of unknown unit %h", par_src.addr);
        end
        acc_oob[par_src.acc][par_src.position] =
            acc_used[par_src.acc][par_src.position] ?
            acc_oob[par_src.acc][par_src.position] ^ par_src.oob : par_src.oob;
        acc_used[par_src.acc][par_src.position] = 1'b1;
        if (par_src.last) begin
          src_done_due.push_back(longint'(cycle) + longint'($urandom_range(5, 80)));
          src_done_slots.push_back(int'(par_src.slot));
        end
      end
      if (par_close_valid && par_close_ready) begin
        if (acc_closing[par_close.acc]) begin
          $fatal(1, "second close of accumulator %0d", par_close.acc);
        end
        acc_closing[par_close.acc] = 1'b1;
        close_due.push_back(longint'(cycle) + longint'($urandom_range(20, 200)));
        close_req.push_back(par_close);
      end
    end
  end

  always @(negedge clk) begin
    par_src_ready = ($urandom_range(0, 3) != 0);
    par_close_ready = ($urandom_range(0, 2) != 0);
    par_src_done_valid = 1'b0;
    if (src_done_due.size() != 0 && src_done_due[0] <= longint'(cycle)) begin
      void'(src_done_due.pop_front());
      par_src_done_valid = 1'b1;
      par_src_done_slot = ProgSlotWidth'(src_done_slots.pop_front());
    end
    par_close_done_valid = 1'b0;
    if (close_due.size() != 0 && close_due[0] <= longint'(cycle) &&
        longint'(cycle) > last_close_done + 12) begin
      par_close_t c;
      void'(close_due.pop_front());
      c = close_req.pop_front();
      par_close_done_valid = 1'b1;
      par_close_done.acc = c.acc;
      par_close_done.slot = c.slot;
      for (int u = 0; u < UnitsPerPlanePage; u++) begin
        par_close_done.oob[u] = acc_used[c.acc][u] ? acc_oob[c.acc][u] : '0;
        par_close_done.oob[u].kind = OobParity;
        parity_oob[c.slot][u] = par_close_done.oob[u];
        acc_used[c.acc][u] = 1'b0;
      end
      acc_closing[c.acc] = 1'b0;
      last_close_done = longint'(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Update, completion and metadata checks
  // ---------------------------------------------------------------------------

  bit no_space_guess [int unsigned];

  typedef struct {
    upd_req_t req;
    longint   due;
  } upd_entry_t;

  upd_entry_t upd_model_q [$];
  bit         gc_expect_valid [int unsigned];
  bit         gc_expect_ok [int unsigned];

  always @(posedge clk) begin
    if (rst_n && upd_req_valid && upd_req_ready) begin
      upd_model_q.push_back('{req: upd_req, due: longint'(cycle) + longint'($urandom_range(2, 60))});
    end
    if (rst_n && upd_req_valid && upd_req_ready && upd_req.op == UpdReloc) begin
      int unsigned tag;
      unit_t src;
      tag = unsigned'(int'(upd_req.tag));
      if (!gc_pending.exists(tag) || gc_updated.exists(tag)) begin
        $fatal(1, "RELOC for GC tag %0d that is not outstanding", tag);
      end
      src = units_by_addr[GcBase + AddrWidth'(gc_unit_idx[tag]) * 4096];
      if (unsigned'(int'(upd_req.map_idx)) != src.map_idx || upd_req.expected != src.expected ||
          upd_req.lost) begin
        $fatal(1, "RELOC of GC tag %0d carries the wrong index or expected entry", tag);
      end
      if (!programmed.exists(ppa_key(upd_req.new_ppa)) ||
          programmed[ppa_key(upd_req.new_ppa)] != unsigned'(32'(src.addr >> 12))) begin
        $fatal(1, "RELOC of GC tag %0d points at PPA %h holding other data", tag, upd_req.new_ppa);
      end
      gc_updated[tag] = 1'b1;
    end else if (rst_n && upd_req_valid && upd_req_ready) begin
      int unsigned idx;
      logic [AddrWidth-1:0] addr;
      idx = unsigned'(int'(upd_req.map_idx));
      if (upd_req.op != UpdHost || upd_req.expected != '0) begin
        $fatal(1, "update op %0d", upd_req.op);
      end
      move_no_space_guess(idx);
      if (!host_pending.exists(idx)) begin
        $fatal(1, "update for map index %0d that is not outstanding", idx);
      end
      addr = HostBase + AddrWidth'(idx) * 4096;
      if (!programmed.exists(ppa_key(upd_req.new_ppa)) ||
          programmed[ppa_key(upd_req.new_ppa)] != unsigned'(32'(addr >> 12))) begin
        $fatal(1, "update of map index %0d points at PPA %h holding other data", idx,
               upd_req.new_ppa);
      end
      if (int'(upd_req.tag) != int'(idx % NumTags)) begin
        $fatal(1, "update tag %0d wrong", upd_req.tag);
      end
      host_pending.delete(idx);
      host_updated++;
    end
    if (rst_n && done_valid) begin
      if (done.status != StNoSpace) begin
        $fatal(1, "unit done with status %0d", done.status);
      end
      host_no_space++;
    end
    if (rst_n && meta_done_valid) begin
      int unsigned tag;
      tag = unsigned'(int'(meta_done.tag));
      if (!meta_pending.exists(tag) || !meta_done.ok ||
          programmed[ppa_key(meta_done.ppa)] != unsigned'(32'((MetaBase + AddrWidth'(tag) * 4096)
                                                             >> 12))) begin
        $fatal(1, "metadata completion for tag %0d wrong", tag);
      end
      meta_pending.delete(tag);
      meta_completed++;
    end
  end

  bit upd_hold;
  always @(negedge clk) begin
    upd_req_ready = !upd_hold && ($urandom_range(0, 2) != 0);
  end

  // Update pipeline stub: answers each request in order, RELOC by compare-and-swap
  // against the model map, with completions of other sources in between
  always @(negedge clk) begin
    upd_done_valid = 1'b0;
    upd_done = '0;
    if (rst_n && upd_model_q.size() != 0 && upd_model_q[0].due <= longint'(cycle)) begin
      upd_entry_t e;
      int unsigned idx;
      map_entry_t fresh;
      e = upd_model_q.pop_front();
      idx = unsigned'(int'(e.req.map_idx));
      fresh = '{valid: 1'b1, lost: 1'b0, ppa: e.req.new_ppa};
      upd_done_valid = 1'b1;
      upd_done.op = e.req.op;
      upd_done.src = UpdSrcWidth'(UpdSrcAlloc);
      upd_done.tag = e.req.tag;
      upd_done.ok = 1'b1;
      if (e.req.op == UpdReloc) begin
        int unsigned tag;
        tag = unsigned'(int'(e.req.tag));
        upd_done.ok = map_model.exists(idx) && (map_model[idx] == e.req.expected);
        gc_expect_valid[tag] = 1'b1;
        gc_expect_ok[tag] = upd_done.ok;
      end
      if (upd_done.ok) map_model[idx] = fresh;
      data_updated[int'(e.req.new_ppa.block)] = (data_updated.exists(int'(e.req.new_ppa.block)) ?
                                                 data_updated[int'(e.req.new_ppa.block)] : 0) + 1;
    end else if (rst_n && $urandom_range(0, 29) == 0) begin
      upd_done_valid = 1'b1;
      upd_done.op = upd_op_e'($urandom_range(0, 3));
      upd_done.src = UpdSrcWidth'($urandom_range(UpdSrcCmd, UpdSrcGc));
      upd_done.tag = OpTagWidth'($urandom);
      upd_done.ok = 1'($urandom);
      foreign_dones++;
    end
  end

  // GC completions: one per accepted unit, the CAS outcome or NO_SPACE
  always @(posedge clk) begin
    if (rst_n && gc_done_valid) begin
      int unsigned tag;
      unit_t src;
      tag = unsigned'(int'(gc_done.tag));
      if (!gc_pending.exists(tag)) $fatal(1, "gc_done for GC tag %0d that is not outstanding", tag);
      src = units_by_addr[GcBase + AddrWidth'(gc_unit_idx[tag]) * 4096];
      if (gc_expect_valid.exists(tag)) begin
        if (gc_done.committed != gc_expect_ok[tag]) begin
          $fatal(1, "gc_done for GC tag %0d committed %0d, CAS gave %0d", tag, gc_done.committed,
                 gc_expect_ok[tag]);
        end
        if (gc_done.committed) gc_committed++;
        else gc_cas_failed++;
        gc_expect_valid.delete(tag);
      end else begin
        if (gc_updated.exists(tag) || gc_done.committed || !gc_may_refuse(src.part)) begin
          $fatal(1, "gc_done for GC tag %0d before its RELOC result", tag);
        end
        gc_no_space++;
        gc_full[src.part]++;
      end
      gc_pending.delete(tag);
      gc_updated.delete(tag);
    end
  end

  // Pacing events. A unit taken in one cycle is placed, or refused with NO_SPACE on
  // its done port, in the next.
  logic [1:0] hold_wait_prev;
  logic [1:0] host_offered_prev;
  bit         host_take_prev;
  bit         host_take_part;
  bit         gc_take_prev;
  bit         gc_take_part;
  logic [OpTagWidth-1:0] gc_take_tag;
  int         pace_checks;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        bit host_expect;
        bit gc_expect;
        host_expect = host_take_prev && (host_take_part == 1'(p)) && !done_valid;
        gc_expect = gc_take_prev && (gc_take_part == 1'(p)) &&
                    !(gc_done_valid && gc_done.tag == gc_take_tag);
        if (pace_evt.host_placed[p] != host_expect || pace_evt.gc_placed[p] != gc_expect) begin
          $fatal(1, "partition %0d: placed events host %0d GC %0d, expected %0d and %0d", p,
                 pace_evt.host_placed[p], pace_evt.gc_placed[p], host_expect, gc_expect);
        end
        pace_checks++;
        if (pace_evt.host_placed[p]) host_placed_evts[p]++;
        if (pace_evt.gc_placed[p]) gc_placed_evts[p]++;
        if (hold_wait_prev[p] && !pace_evt.host_waiting[p]) begin
          $fatal(1, "partition %0d: host unit held by pace_hold but host_waiting low", p);
        end
        if (pace_evt.host_waiting[p] && !host_offered_prev[p]) begin
          $fatal(1, "partition %0d: host_waiting without a waiting host unit", p);
        end
        if (hold_wait_prev[p]) held_waits++;
        hold_wait_prev[p] = wr_unit_valid && !wr_unit_ready && (wr_unit.part == 1'(p)) &&
                            pace_hold[p];
        host_offered_prev[p] = wr_unit_valid && !wr_unit_ready && (wr_unit.part == 1'(p));
      end
      if (wr_unit_valid && wr_unit_ready) begin
        if (pace_hold[wr_unit.part]) $fatal(1, "host unit of partition %0d taken under pace hold", wr_unit.part);
        host_taken[wr_unit.part]++;
      end
      if (gc_unit_valid && gc_unit_ready) gc_taken[gc_unit.part]++;
      host_take_prev = wr_unit_valid && wr_unit_ready;
      host_take_part = wr_unit.part;
      gc_take_prev = gc_unit_valid && gc_unit_ready;
      gc_take_part = gc_unit.part;
      gc_take_tag = gc_unit.tag;
    end else begin
      hold_wait_prev = '0;
      host_offered_prev = '0;
      host_take_prev = 1'b0;
      gc_take_prev = 1'b0;
    end
  end


  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int unsigned next_idx;
  unit_t wr_sent [$];
  logic wr_taken;
  int accept_run;
  int accept_run_max;
  int unsigned last_taken_idx;
  logic meta_taken;
  longint lone_sent;

  always @(posedge clk) begin
    wr_taken <= wr_unit_valid && wr_unit_ready;
    if (wr_unit_valid && wr_unit_ready) begin
      accept_run++;
      if (accept_run > accept_run_max) begin
        accept_run_max = accept_run;
      end
    end else begin
      accept_run = 0;
    end
    if (wr_unit_valid && wr_unit_ready) begin
      last_taken_idx <= unsigned'(int'(wr_unit.map_idx));
    end
    meta_taken <= meta_wr_valid && meta_wr_ready;
    if (rst_n && done_valid) begin
      // Match the NO_SPACE completion to the unit just taken, else to the oldest
      // outstanding unit of its tag in a partition that has run out
      int unsigned hit;
      bit found;
      found = 1'b0;
      if (host_pending.exists(last_taken_idx) && (last_taken_idx % NumTags) == done.tag &&
          host_may_refuse(units_by_addr[HostBase + AddrWidth'(last_taken_idx) * 4096].part)) begin
        hit = last_taken_idx;
        found = 1'b1;
      end
      foreach (host_pending[idx]) begin
        if (!found && (idx % NumTags) == done.tag &&
            host_may_refuse(units_by_addr[HostBase + AddrWidth'(idx) * 4096].part)) begin
          hit = idx;
          found = 1'b1;
        end
      end
      if (!found) begin
        $fatal(1, "NO_SPACE for tag %0d while its partition still has space", done.tag);
      end
      host_pending.delete(hit);
      no_space_guess[hit] = 1'b1;
      host_full[units_by_addr[HostBase + AddrWidth'(hit) * 4096].part]++;
    end
  end

  task automatic send_host(input int part, input int temp);
    unit_t u;
    u.map_idx = next_idx;
    u.addr = HostBase + AddrWidth'(next_idx) * 4096;
    u.tag = next_idx % NumTags;
    u.part = unsigned'(part);
    u.stream = unsigned'(part * 3 + temp);
    u.meta = 1'b0;
    u.gc = 1'b0;
    u.expected = '0;
    u.oob = '0;
    next_idx++;
    units_by_addr[u.addr] = u;
    host_pending[u.map_idx] = 1'b1;
    wr_unit.tag = TagWidth'(u.tag);
    wr_unit.part = 1'(part);
    wr_unit.temp = temp_e'(temp);
    wr_unit.map_idx = MapIdxWidth'(u.map_idx);
    wr_unit.addr = u.addr;
    wr_unit_valid = 1'b1;
    host_sent++;
    do begin
      @(negedge clk);
    end while (!wr_taken);
    wr_unit_valid = 1'b0;
  endtask

  task automatic send_meta();
    unit_t u;
    longint start;
    u.map_idx = 0;
    u.addr = MetaBase + AddrWidth'(meta_sent) * 4096;
    u.tag = unsigned'(meta_sent);
    u.part = 0;
    u.stream = 6;
    u.meta = 1'b1;
    u.gc = 1'b0;
    u.expected = '0;
    u.oob = '0;
    u.oob.kind = OobJournal;
    u.oob.index = 20'($urandom());
    u.oob.word = $urandom();
    units_by_addr[u.addr] = u;
    meta_pending[u.tag] = 1'b1;
    meta_wr.tag = OpTagWidth'(u.tag);
    meta_wr.addr = u.addr;
    meta_wr.oob = u.oob;
    meta_wr_valid = 1'b1;
    meta_sent++;
    start = longint'(cycle);
    do begin
      @(negedge clk);
      if (longint'(cycle) > start + 200000) $fatal(1, "metadata unit %0d never accepted", u.tag);
    end while (!meta_taken);
    meta_wr_valid = 1'b0;
  endtask

  logic gc_taken_q;
  always @(posedge clk) gc_taken_q <= gc_unit_valid && gc_unit_ready;

  // Relocate one updated host unit into the partition's GC stream. A stale expected
  // entry makes its RELOC fail.
  task automatic send_gc(input int part, input bit stale);
    unit_t u;
    int unsigned keys [$];
    int unsigned tag;
    int start;
    foreach (map_model[i]) keys.push_back(i);
    if (keys.size() == 0) return;
    start = $urandom_range(0, GcTags - 1);
    tag = GcTags;
    for (int i = 0; i < int'(GcTags) && tag == GcTags; i++) begin
      if (!gc_pending.exists(unsigned'((start + i) % GcTags))) tag = unsigned'((start + i) % GcTags);
    end
    if (tag == GcTags) return;
    u.map_idx = keys[$urandom_range(0, keys.size() - 1)];
    u.addr = GcBase + AddrWidth'(gc_sent) * 4096;
    u.tag = tag;
    u.part = unsigned'(part);
    u.stream = unsigned'(part * 3 + 2);
    u.meta = 1'b0;
    u.gc = 1'b1;
    u.expected = stale ? '{valid: 1'b1, lost: 1'b0, ppa: ppa_t'($urandom)} : map_model[u.map_idx];
    u.oob = '0;
    units_by_addr[u.addr] = u;
    gc_unit_idx[tag] = unsigned'(gc_sent);
    gc_pending[tag] = 1'b1;
    gc_unit.tag = OpTagWidth'(tag);
    gc_unit.part = 1'(part);
    gc_unit.map_idx = MapIdxWidth'(u.map_idx);
    gc_unit.addr = u.addr;
    gc_unit.expected = u.expected;
    gc_unit_valid = 1'b1;
    gc_sent++;
    do begin
      @(negedge clk);
    end while (!gc_taken_q);
    gc_unit_valid = 1'b0;
  endtask

  task automatic random_gc(input int count);
    for (int n = 0; n < count; n++) begin
      send_gc(($urandom_range(0, 3) == 0) ? 1 : 0, ($urandom_range(0, 3) == 0));
      repeat ($urandom_range(1, 20)) @(negedge clk);
    end
  endtask

  // Programs issued to each superblock, and the superblock each GC stream opened last
  int progs_to_sb [int];
  int gc_open_sb [2];
  int gc_open_capacity [2];
  always @(posedge clk) begin
    if (rst_n && prog_valid && prog_ready) begin
      progs_to_sb[int'(prog.block)] = progs_to_sb.exists(int'(prog.block)) ?
                                      progs_to_sb[int'(prog.block)] + 1 : 1;
    end
    if (rst_n && set_valid && set_ready && set.state == SbOpen && (set.owner % 3) == 2) begin
      gc_open_sb[set.owner / 3] = int'(set.sb);
      gc_open_capacity[set.owner / 3] = int'(set.capacity);
    end
  end

  function automatic int sb_capacity(input int sb);
    return (count_ones(sb_mask[sb]) - 1) * int'(Pages) * int'(UnitsPerPlanePage);
  endfunction

  // Watch the lone unit of the pad test reach the die scheduler
  longint lone_prog_cycle;
  always @(posedge clk) begin
    if (rst_n && prog_valid && prog_ready && lone_prog_cycle < 0) begin
      lone_prog_cycle = longint'(cycle);
    end
  end

  // Forget everything in flight, as the design does on reset
  task automatic clear_in_flight();
    // A failure that had not retired its superblock yet is lost with the reset
    foreach (sb_failed[sb]) begin
      if (!sb_retired[sb]) sb_failed[sb] = 1'b0;
    end
    failed_progs.delete();
    host_pending.delete();
    meta_pending.delete();
    gc_pending.delete();
    gc_updated.delete();
    gc_expect_valid.delete();
    upd_model_q.delete();
    data_programmed.delete();
    data_updated.delete();
    no_space_guess.delete();
    seq_seen.delete();
    prog_read_q.delete();
    prog_wait_q.delete();
    read_j = 0;
    read_pending = 1'b0;
    src_done_due.delete();
    src_done_slots.delete();
    close_due.delete();
    close_req.delete();
    for (int a = 0; a < NumAccumulators; a++) begin
      acc_closing[a] = 1'b0;
      for (int u = 0; u < UnitsPerPlanePage; u++) begin
        acc_used[a][u] = 1'b0;
      end
    end
    durable_due.delete();
    durable_value.delete();
    jrnl_durable = jrnl_head;
    mask_due.delete();
    mask_sb_q.delete();
    free_rsp_due = -1;
    // The metadata range starts over after reset, as after format
    meta_block_valid = 1'b0;
    meta_open_sb = -1;
    foreach (programmed[key]) begin
      if (int'(key >> ($bits(ppa_t) - BlockWidth)) >= int'(MetaFirst)) begin
        programmed.delete(key);
      end
    end
    foreach (last_page[key]) begin
      if (key / 4096 >= int'(MetaFirst)) begin
        last_page.delete(key);
      end
    end
    for (int sb = MetaFirst; sb <= MetaLast; sb++) begin
      block_order.delete(sb);
    end
  endtask

  task automatic random_host(input int count);
    for (int n = 0; n < count; n++) begin
      int part;
      part = ($urandom_range(0, 5) == 0) ? 1 : 0;
      send_host(part, $urandom_range(0, 1));
      if ($urandom_range(0, 2) == 0) begin
        repeat ($urandom_range(1, 6)) @(negedge clk);
      end
    end
  endtask

  // Send metadata units in the background and wait for all of them to complete
  task automatic meta_must_complete(input int count, input int limit, input string why);
    int target;
    longint start;
    target = meta_completed + count;
    start = longint'(cycle);
    fork
      for (int n = 0; n < count; n++) begin
        send_meta();
      end
    join_none
    while (meta_completed < target) begin
      @(negedge clk);
      if (longint'(cycle) > start + longint'(limit)) begin
        $fatal(1, "%0d of %0d metadata units completed %s", meta_completed + count - target,
               count, why);
      end
    end
  endtask

  // Send a host unit of partition 0 in the background and check that it still waits
  task automatic host_must_wait(output int full_before, input string failure);
    full_before = host_full[0];
    fork
      send_host(0, 0);
    join_none
    repeat (2000) @(negedge clk);
    if (host_full[0] != full_before || !wr_unit_valid) begin
      $fatal(1, "%s", failure);
    end
  endtask

  // A RETIRING superblock whose failures are all journaled, with good blocks left
  function automatic bit retiring_reusable(input int sb);
    logic [MaxMembers-1:0] left;
    if (sb_state[sb] != SbRetiring) return 1'b0;
    foreach (failed_progs[i]) begin
      if (failed_progs[i].block == sb) return 1'b0;
    end
    left = sb_mask[sb] & ~(retired_members.exists(sb) ? retired_members[sb] : '0);
    return count_ones(left) >= 2;
  endfunction

  // Erase closed superblocks of a partition and return them to its free list.
  // When too few are CLOSED, RETIRING ones follow without their failed blocks,
  // as GC would return them once their units had moved.
  task automatic recycle_closed(input int part, input int count);
    int done_count;
    done_count = 0;
    for (int sb = 0; sb < int'(MetaFirst) && done_count < count; sb++) begin
      if ((sb >= int'(Part1First)) == (part == 1) && sb_state[sb] == SbClosed && !sb_failed[sb]) begin
        recycle_one(part, sb);
        done_count++;
      end
    end
    for (int sb = 0; sb < int'(MetaFirst) && done_count < count; sb++) begin
      if ((sb >= int'(Part1First)) == (part == 1) && retiring_reusable(sb)) begin
        $display("tb_alloc: RETIRING superblock %0d returned without blocks %h", sb, retired_members[sb]);
        sb_mask[sb] &= ~retired_members[sb];
        sb_failed[sb] = 1'b0;
        sb_retired[sb] = 1'b0;
        sb_block_marked[sb] = 1'b0;
        recycle_one(part, sb);
        done_count++;
      end
    end
    if (done_count != count) begin
      $fatal(1, "only %0d closed superblocks to recycle", done_count);
    end
  endtask

  task automatic recycle_one(input int part, input int sb);
    foreach (programmed[key]) begin
      if (int'(key >> ($bits(ppa_t) - BlockWidth)) == sb) begin
        programmed.delete(key);
      end
    end
    foreach (last_page[key]) begin
      if (key / 4096 == sb) begin
        last_page.delete(key);
      end
    end
    block_order.delete(sb);
    sb_state[sb] = SbFree;
    sb_owner[sb] = -1;
    free_list[part].push_back(sb);
  endtask

  task automatic drain_all();
    longint start;
    start = longint'(cycle);
    while (host_pending.size() != 0 || meta_pending.size() != 0 || gc_pending.size() != 0) begin
      @(negedge clk);
      if (longint'(cycle) > start + 200000) begin
        foreach (host_pending[i]) begin
          $display("stuck host unit %0d part %0d stream %0d", i,
                   units_by_addr[HostBase + AddrWidth'(i) * 4096].part,
                   units_by_addr[HostBase + AddrWidth'(i) * 4096].stream);
        end
        $fatal(1, "%0d host, %0d GC and %0d metadata units never completed", host_pending.size(),
               gc_pending.size(), meta_pending.size());
      end
    end
    // Superblocks close once their updates are answered
    while (u_dut.u_open.close_count_q != 0) begin
      @(negedge clk);
      if (longint'(cycle) > start + 200000) $fatal(1, "superblock close never went out");
    end
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.channels = 4'(Channels);
    cfg.dies_per_ch = 3'(DiesPerCh);
    cfg.planes = 2'(Planes);
    cfg.pages = (PageWidth + 1)'(Pages);
    cfg.cell_mode = CellTlc;
    cfg.scratch_base = ScratchBase;
    cfg.meta_sb_first = SbWidth'(MetaFirst);
    cfg.meta_sb_last = SbWidth'(MetaLast);
    cfg.gc_reserve = '0;
    cfg.min_members = (MemberWidth + 1)'(MetaMinMembers);
    upd_hold = 1'b0;
    jrec_hold = 1'b0;
    durable_hold = 1'b0;
    fail_stream = -1;
    fail_meta = 1'b0;
    cfg.pad_timeout = 16'(PadTimeout);
    pwr_fail = 1'b0;
    wr_unit = '0;
    wr_unit_valid = 1'b0;
    meta_wr = '0;
    meta_wr_valid = 1'b0;
    gc_unit = '0;
    gc_unit_valid = 1'b0;
    pace_hold = '0;
    // Report no victim wherever no step drives GC, so host units end NO_SPACE at zero free
    gc_status = '0;
    gc_status.no_victim = '1;
    mount_collect = '0;
    jrnl_head = '0;
    jrnl_durable = '0;
    free_rsp_due = -1;
    read_j = 0;
    read_pending = 1'b0;
    last_close_done = 0;
    lone_prog_cycle = 0;
    cycle = 0;
    next_idx = 0;

    // Random member masks with bad members, at least two good
    for (int sb = 0; sb < 64; sb++) begin
      do begin
        sb_mask[sb] = '0;
        for (int ch = 0; ch < Channels; ch++) begin
          for (int die = 0; die < DiesPerCh; die++) begin
            for (int plane = 0; plane < Planes; plane++) begin
              sb_mask[sb][member(ch, die, plane)] = ($urandom_range(0, 99) < 80);
            end
          end
        end
      end while (count_ones(sb_mask[sb]) < 2);
      sb_state[sb] = SbFree;
      sb_owner[sb] = -1;
      sb_open_seq[sb] = 0;
      sb_failed[sb] = 1'b0;
      open_record.delete(sb);
      close_record.delete(sb);
      sb_retired[sb] = 1'b0;
    end
    // Metadata superblocks below the member minimum
    sb_mask[MetaThinSb] = '0;
    sb_mask[MetaThinSb][member(1, 1, 0)] = 1'b1;
    sb_mask[MetaShortSb] = '0;
    sb_mask[MetaShortSb][member(0, 0, 0)] = 1'b1;
    sb_mask[MetaShortSb][member(0, 1, 1)] = 1'b1;
    sb_mask[MetaShortSb][member(1, 0, 0)] = 1'b1;
    for (int sb = Part0First; sb <= Part0Last; sb++) free_list[0].push_back(sb);
    for (int sb = Part1First; sb <= Part1Last; sb++) free_list[1].push_back(sb);

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // One lone unit: padded and issued after PAD_TIMEOUT
    $display("tb_alloc: lone unit, pad timeout %0d", PadTimeout);
    lone_prog_cycle = -1;
    send_host(0, 0);
    lone_sent = longint'(cycle);
    while (lone_prog_cycle < 0) begin
      @(negedge clk);
      if (longint'(cycle) > lone_sent + 3000) begin
        $fatal(1, "lone unit never issued");
      end
    end
    if (lone_prog_cycle < lone_sent + PadTimeout ||
        lone_prog_cycle > lone_sent + PadTimeout + 700) begin
      $fatal(1, "lone unit issued after %0d cycles", lone_prog_cycle - lone_sent);
    end
    $display("tb_alloc: lone unit issued %0d cycles after acceptance",
             lone_prog_cycle - lone_sent);

    // Fail metadata programs and send more metadata units as each failure is
    // reported, while the host streams still sit in their first superblocks
    $display("tb_alloc: metadata program failures with metadata units behind them");
    begin
      int retires_before;
      int failed_before;
      int changes_before;
      longint start;
      retires_before = meta_retire_writes;
      changes_before = meta_sb_changes;
      fail_pct = 0;
      for (int round = 0; round < 2; round++) begin
        failed_before = progs_failed;
        fail_meta = 1'b1;
        fork
          repeat (8) send_meta();
        join_none
        start = longint'(cycle);
        while (progs_failed == failed_before) begin
          @(negedge clk);
          if (longint'(cycle) > start + 20000) begin
            $fatal(1, "no metadata program failed in round %0d", round);
          end
        end
        repeat (12) send_meta();
        while (meta_retire_writes < retires_before + round + 1) begin
          @(negedge clk);
          if (longint'(cycle) > start + 20000) begin
            $fatal(1, "no metadata retire write in round %0d", round);
          end
        end
        wait fork;
        drain_all();
      end
      fail_pct = 3;
      if (meta_retire_writes != retires_before + 2) begin
        $fatal(1, "%0d metadata retire writes for 2 failed programs",
               meta_retire_writes - retires_before);
      end
      $display("tb_alloc: 2 metadata programs failed, %0d metadata superblocks entered",
               meta_sb_changes - changes_before);
    end

    // Random traffic in both partitions and the metadata stream
    $display("tb_alloc: random traffic, %0d host units", HostUnits);
    // Fail one program of partition 0's GC stream, so relocated units are requeued
    fail_stream = TempGc;
    fork
      begin
        for (int n = 0; n < int'(HostUnits); n++) begin
          int part;
          part = ($urandom_range(0, 5) == 0) ? 1 : 0;
          send_host(part, $urandom_range(0, 1));
          if ($urandom_range(0, 2) == 0) begin
            repeat ($urandom_range(1, 6)) @(negedge clk);
          end
          if (n % 500 == 499) begin
            $display("tb_alloc: %0d host units sent, %0d updated, %0d programs, %0d failed",
                     n + 1, host_updated, progs_done, progs_failed);
          end
        end
      end
      begin
        for (int n = 0; n < int'(MetaUnits); n++) begin
          repeat ($urandom_range(20, 200)) @(negedge clk);
          send_meta();
        end
      end
      begin
        repeat (2000) @(negedge clk);
        random_gc(GcUnits);
      end
    join

    // Drain: pad timeouts flush the partial programs
    $display("tb_alloc: draining");
    drain_all();
    $display("tb_alloc: GC units: %0d committed, %0d failed their CAS, %0d without space",
             gc_committed, gc_cas_failed, gc_no_space);

    // Pace hold: host units of partition 0 wait while GC units and partition 1 go on
    $display("tb_alloc: pace hold on partition 0");
    if (free_list[0].size() < 4) recycle_closed(0, 4);
    begin
      int placed_before;
      int gc_before;
      pace_hold = 2'b01;
      placed_before = host_placed_evts[0];
      gc_before = gc_placed_evts[0];
      fork
        for (int n = 0; n < 8; n++) send_host(0, $urandom_range(0, 1));
      join_none
      for (int n = 0; n < 12; n++) send_gc(0, 1'b0);
      repeat (500) @(negedge clk);
      if (host_placed_evts[0] != placed_before || gc_placed_evts[0] - gc_before != 12) begin
        $fatal(1, "pace hold: %0d host units of partition 0 placed, %0d GC units placed",
               host_placed_evts[0] - placed_before, gc_placed_evts[0] - gc_before);
      end
      pace_hold = 2'b00;
      wait fork;

      // A hold of the other partition leaves partition 0 alone
      pace_hold = 2'b10;
      repeat (5) @(negedge clk);
      placed_before = host_placed_evts[0];
      for (int n = 0; n < 4; n++) send_host(0, 0);
      repeat (20) @(negedge clk);
      if (host_placed_evts[0] - placed_before != 4) $fatal(1, "pace hold of partition 1 held partition 0");
      pace_hold = 2'b00;
      $display("tb_alloc: held host units waited %0d cycles while 12 GC units were placed",
               held_waits);
    end
    drain_all();


    // Back-to-back units into open superblocks
    begin
      longint start;
      int accepted;
      start = longint'(cycle);
      accepted = 0;
      accept_run_max = 0;
      for (int n = 0; n < 48; n++) begin
        send_host(0, 1);
        accepted++;
      end
      $display("tb_alloc: burst of %0d units accepted in %0d cycles, longest run %0d a cycle",
               accepted, longint'(cycle) - start, accept_run_max);
    end
    drain_all();

    // Reset in the middle of traffic
    $display("tb_alloc: reset in traffic");
    fork
      random_host(400);
      repeat (600) @(negedge clk);
    join_any
    disable fork;
    wr_unit_valid = 1'b0;
    meta_wr_valid = 1'b0;
    rst_n = 1'b0;
    clear_in_flight();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_alloc: traffic after reset");
    random_host(600);
    drain_all();

    // GC space rules, from a reset so that no stream holds a superblock
    $display("tb_alloc: GC space rules");

    // Keep programs from failing here, because a failed GC program abandons the
    // superblock that the host unit waits on, and the unit then ends NO_SPACE by rule
    fail_pct = 0;
    rst_n = 1'b0;
    clear_in_flight();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    begin
      int unsigned parked [2][$];
      int no_space_before;
      int full_before;
      int sb;
      int progs_before;
      int room_placed;
      int gc_filled;
      longint release_cycle;
      longint wait_start;

      // Leave partition 1 one free superblock: the GC stream may not open it
      if (free_list[1].size() == 0) recycle_closed(1, 1);
      while (free_list[1].size() > 1) parked[1].push_back(free_list[1].pop_back());
      no_space_before = gc_no_space;
      send_gc(1, 1'b0);
      repeat (50) @(negedge clk);
      if (gc_no_space != no_space_before + 1 || free_list[1].size() != 1 || gc_room[1] != '0) begin
        $fatal(1, "GC unit at the last free superblock: %0d refused, %0d free, room %0d",
               gc_no_space - no_space_before, free_list[1].size(), gc_room[1]);
      end
      $display("tb_alloc: GC unit refused with one free superblock left");

      // The mount's collection takes it, and the program waits while GC has units to come
      sb = int'(free_list[1][0]);
      mount_collect[1] = 1'b1;
      gc_status.units_pending[1] = 1'b1;
      progs_before = progs_to_sb.exists(sb) ? progs_to_sb[sb] : 0;
      send_gc(1, 1'b0);
      wait_start = longint'(cycle);
      while (int'(gc_room[1]) != sb_capacity(sb) - 1 && longint'(cycle) < wait_start + 4000) begin
        @(negedge clk);
      end
      mount_collect[1] = 1'b0;
      if (free_list[1].size() != 0 || gc_open_sb[1] != sb ||
          int'(gc_room[1]) != sb_capacity(sb) - 1 || gc_open_capacity[1] != sb_capacity(sb)) begin
        $fatal(1, "mount collection did not take the last free superblock %0d: room %0d of %0d",
               sb, gc_room[1], sb_capacity(sb));
      end
      repeat (3 * PadTimeout) @(negedge clk);
      if ((progs_to_sb.exists(sb) ? progs_to_sb[sb] : 0) != progs_before) begin
        $fatal(1, "GC program padded while GC had units to come");
      end
      room_placed = int'(gc_room[1]);
      gc_status.units_pending[1] = 1'b0;
      release_cycle = longint'(cycle);
      while ((progs_to_sb.exists(sb) ? progs_to_sb[sb] : 0) == progs_before &&
             longint'(cycle) < release_cycle + PadTimeout + 700) begin
        @(negedge clk);
      end
      if ((progs_to_sb.exists(sb) ? progs_to_sb[sb] : 0) == progs_before ||
          longint'(cycle) < release_cycle + PadTimeout) begin
        $fatal(1, "held GC program issued %0d cycles after the hold ended",
               longint'(cycle) - release_cycle);
      end
      if (!(int'(gc_room[1]) < room_placed)) begin
        $fatal(1, "room %0d did not fall with the pad units", gc_room[1]);
      end
      $display("tb_alloc: held GC program padded %0d cycles after the hold ended, room %0d",
               longint'(cycle) - release_cycle, gc_room[1]);

      // A host stream held at the GC reserve waits, and completes NO_SPACE once GC has no victim
      gc_status.no_victim = '0;
      cfg.gc_reserve = 1;
      if (free_list[0].size() == 0) recycle_closed(0, 1);
      while (free_list[0].size() > 1) parked[0].push_back(free_list[0].pop_back());
      host_must_wait(full_before, "host unit at the GC reserve did not wait");
      gc_status.no_victim[0] = 1'b1;
      wait fork;
      repeat (5) @(negedge clk);
      if (host_full[0] != full_before + 1) begin
        $fatal(1, "host unit at the GC reserve with no victim did not complete NO_SPACE");
      end
      $display("tb_alloc: host unit at the GC reserve ended NO_SPACE once GC had no victim");

      // A stalled GC whose stream may not open the last free superblock ends the host unit at once
      gc_status = '0;
      gc_status.stalled[0] = 1'b1;
      if (free_list[0].size() != 1) begin
        $fatal(1, "partition 0 has %0d free superblocks, the step needs 1", free_list[0].size());
      end
      full_before = host_full[0];
      send_host(0, 0);
      repeat (5) @(negedge clk);
      if (host_full[0] != full_before + 1) begin
        $fatal(1, "host unit at the GC reserve with GC stalled did not complete NO_SPACE");
      end
      $display("tb_alloc: host unit at the GC reserve ended NO_SPACE with GC stalled");

      // With a last fit the GC stream may still open it, so the host unit waits
      gc_status.last_fit[0] = 1'b1;
      host_must_wait(full_before,
                     "host unit ended while a last fit lets the stalled GC open a superblock");

      // A GC unit opens the last free superblock by the last fit
      sb = int'(free_list[0][0]);
      no_space_before = gc_no_space;
      send_gc(0, 1'b0);
      wait_start = longint'(cycle);
      while (int'(gc_room[0]) != sb_capacity(sb) - 1 && longint'(cycle) < wait_start + 4000) begin
        @(negedge clk);
      end
      if (free_list[0].size() != 0 || gc_open_sb[0] != sb || gc_no_space != no_space_before ||
          int'(gc_room[0]) != sb_capacity(sb) - 1) begin
        $fatal(1, "last fit did not take the last free superblock %0d: room %0d, %0d free", sb, gc_room[0],
               free_list[0].size());
      end
      $display("tb_alloc: GC unit placed in the last free superblock %0d by the last fit", sb);

      // The waiting host unit stays at zero free superblocks while the victims are collected
      gc_status.stalled[0] = 1'b0;
      repeat (2000) @(negedge clk);
      if (host_full[0] != full_before || !wr_unit_valid) begin
        $fatal(1, "host unit ended at zero free superblocks while victims were being collected");
      end
      $display("tb_alloc: host unit waits at zero free superblocks while GC collects into superblock %0d",
               sb);

      // It also waits for a stalled GC while the GC stream can still place copies
      gc_status.stalled[0] = 1'b1;
      repeat (2000) @(negedge clk);
      if (host_full[0] != full_before || !wr_unit_valid) begin
        $fatal(1, "host unit ended at zero free superblocks while the stalled GC held a superblock");
      end

      // Erase two victims, and the host stream opens one for the unit
      recycle_closed(0, 2);
      wait_start = longint'(cycle);
      wait fork;
      repeat (5) @(negedge clk);
      if (host_full[0] != full_before || !u_dut.cur_valid_q[0]) begin
        $fatal(1, "host unit did not take a superblock once victims were erased: %0d NO_SPACE",
               host_full[0] - full_before);
      end
      $display("tb_alloc: host unit placed %0d cycles after two victims were erased, %0d free",
               longint'(cycle) - wait_start, free_list[0].size());

      // Fill the GC superblock at zero free superblocks with GC stalled, and a cold
      // host unit waits until the GC stream has no superblock left
      while (free_list[0].size() > 0) parked[0].push_back(free_list[0].pop_back());
      full_before = host_full[0];
      fork
        send_host(0, 1);
      join_none
      gc_filled = 0;
      while (u_dut.cur_valid_q[TempGc] && gc_filled < 2 * sb_capacity(sb)) begin
        if (host_full[0] != full_before) begin
          $fatal(1, "host unit ended NO_SPACE while the stalled GC still held superblock %0d", sb);
        end
        send_gc(0, 1'b0);
        gc_filled++;
      end
      wait fork;
      repeat (5) @(negedge clk);
      if (u_dut.cur_valid_q[TempGc] || host_full[0] != full_before + 1) begin
        $fatal(1, "host unit at zero free superblocks with GC stalled and blocked did not complete NO_SPACE");
      end
      $display("tb_alloc: host unit ended NO_SPACE once %0d GC units filled superblock %0d with GC stalled",
               gc_filled, sb);
      gc_status = '0;
      gc_status.no_victim = '1;
      cfg.gc_reserve = '0;
      foreach (parked[p]) begin
        foreach (parked[p][i]) free_list[p].push_back(parked[p][i]);
      end

      // Leave room for the cold and GC streams to open a superblock each
      if (free_list[0].size() < 4) recycle_closed(0, 4 - free_list[0].size());
    end
    drain_all();

    // GC units come while a GC program is being padded: the program is padded to
    // its end, and the units wait for the next one
    $display("tb_alloc: GC hold arriving while a GC program is padded");
    fail_pct = 0;

    // Leave the GC stream room to open, because the last fit above can fill a small superblock
    if (free_list[0].size() < 2) recycle_closed(0, 2 - free_list[0].size());
    for (int offset = 0; offset < 2; offset++) begin
      longint start;
      int pads_before;
      int held_pads;
      int committed_before;

      // Open a GC program with one unit and wait for its pad timeout
      send_gc(0, 1'b0);
      start = longint'(cycle);
      while (!u_dut.u_stream.pad_want_o[TempGc]) begin
        @(negedge clk);
        if (longint'(cycle) > start + PadTimeout + 100) $fatal(1, "GC program never padded");
      end
      repeat (offset) @(negedge clk);

      // Raise the hold within the padding and send units behind it
      pads_before = pad_units;
      committed_before = gc_committed + gc_cas_failed;
      gc_status.units_pending[0] = 1'b1;
      for (int n = 0; n < 6; n++) send_gc(0, 1'b0);
      repeat (3 * PadTimeout) @(negedge clk);
      held_pads = pad_units - pads_before;
      if (held_pads == 0) begin
        $fatal(1, "GC program that had started padding was not issued under the hold");
      end
      gc_status.units_pending[0] = 1'b0;
      drain_all();
      if (gc_committed + gc_cas_failed != committed_before + 7) begin
        $fatal(1, "%0d of 7 GC units committed after the hold",
               gc_committed + gc_cas_failed - committed_before);
      end
      $display("tb_alloc: hold %0d cycles into the padding, %0d pad units issued under it",
               offset, held_pads);
    end
    fail_pct = 3;

    // Metadata completions while the map update port is held: a few host programs
    // keep the host completion engine waiting
    $display("tb_alloc: metadata units behind held map updates");

    // Return closed superblocks first, because the earlier phases leave partition 0
    // without free space and its units would then complete at once with NO_SPACE
    if (free_list[0].size() < 4) recycle_closed(0, 4 - free_list[0].size());
    cfg.pad_timeout = '0;
    upd_hold = 1'b1;
    begin
      int no_space_before;
      int held;
      no_space_before = host_no_space;
      fork
        for (int n = 0; n < 6; n++) begin
          send_host(0, $urandom_range(0, 1));
        end
      join_none
      repeat (2000) @(negedge clk);
      if (host_no_space != no_space_before) begin
        $fatal(1, "%0d host units got NO_SPACE with free superblocks",
               host_no_space - no_space_before);
      end

      // Count the outstanding host units that are already on flash
      held = 0;
      foreach (programmed[key]) begin
        foreach (host_pending[idx]) begin
          if (programmed[key] == unsigned'(32'((HostBase + AddrWidth'(idx) * 4096) >> 12))) begin
            held++;
          end
        end
      end
      if (held == 0) begin
        $fatal(1, "no programmed host unit is waiting for its update (%0d outstanding)",
               host_pending.size());
      end
      $display("tb_alloc: %0d programmed host units wait for their updates", held);
    end
    meta_must_complete(8, 20000, "while map updates were held");
    upd_hold = 1'b0;
    wait fork;
    drain_all();

    // Host programs take every slot they can while map updates are held. Full
    // superblocks cannot close meanwhile, so intake may also stop at the open limit.
    $display("tb_alloc: host units fill the program slots");
    if (free_list[0].size() < 6) recycle_closed(0, 6 - free_list[0].size());
    upd_hold = 1'b1;
    fork
      random_host(100);
    join_none
    repeat (6000) @(negedge clk);
    if (u_dut.u_slots.slot_free_q != '0 && $countones(u_dut.u_slots.slot_free_q) > 2 &&
        !(|u_dut.u_open.open_limited)) begin
      $fatal(1, "host intake stopped with %0d free slots", $countones(u_dut.u_slots.slot_free_q));
    end
    $display("tb_alloc: %0d free slots with host intake stalled, open limit %s",
             $countones(u_dut.u_slots.slot_free_q), (|u_dut.u_open.open_limited) ? string'("reached") : string'("not reached"));
    meta_must_complete(8, 20000, "with the host holding the program slots");
    upd_hold = 1'b0;
    wait fork;
    drain_all();

    // A host open waits for the journal while the metadata stream crosses into its
    // next superblock
    $display("tb_alloc: metadata superblock change while the journal is held");
    recycle_closed(0, 4);
    // A failed program would journal its block first and keep the open from the journal
    fail_pct = 0;
    while (prog_read_q.size() != 0 || prog_wait_q.size() != 0 || u_dut.u_open.bad_pend_q ||
           u_dut.host_bad_valid || u_dut.meta_bad_valid) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    jrec_hold = 1'b1;
    begin
      longint start;
      logic [SbWidth-1:0] meta_sb_held;
      int unsigned held_state;
      fork
        for (int n = 0; n < 40; n++) begin
          send_host(0, 0);
        end
      join_none
      start = longint'(cycle);
      // Any record of the sequencer holds it at the journal, an open's or a close's
      while (u_dut.u_open.state_q != u_dut.u_open.OpenJrec &&
             u_dut.u_open.state_q != u_dut.u_open.CloseJrec &&
             u_dut.u_open.state_q != u_dut.u_open.BadJrec) begin
        @(negedge clk);
        if (longint'(cycle) > start + 40000) begin
          $fatal(1, "no open or close reached the journal");
        end
      end
      meta_sb_held = u_dut.u_stream.cur_sb_q[6];
      held_state = u_dut.u_open.state_q;
      fork
        for (int n = 0; n < 24; n++) begin
          send_meta();
        end
      join_none
      start = longint'(cycle);
      while (u_dut.u_stream.cur_sb_q[6] == meta_sb_held) begin
        @(negedge clk);
        if (u_dut.u_open.state_q != held_state) begin
          $fatal(1, "superblock sequencer left the journal wait");
        end
        if (longint'(cycle) > start + 40000) begin
          $fatal(1, "metadata stream stuck in superblock %0d behind a held host open",
                 meta_sb_held);
        end
      end
      $display("tb_alloc: metadata stream moved from superblock %0d to %0d", meta_sb_held,
               u_dut.u_stream.cur_sb_q[6]);
    end
    jrec_hold = 1'b0;
    fail_pct = 3;
    wait fork;
    drain_all();

    // Requeued units wait for the open record of their new superblock, which only
    // metadata programs make durable
    $display("tb_alloc: requeued units behind a journal gate");
    if (free_list[0].size() < 2) begin
      recycle_closed(0, 2);
    end
    send_host(0, 0);
    drain_all();

    // Start in a superblock with rows left and none opened ahead. A failure in the
    // last row could move the units to a superblock whose record is already durable.
    while (u_dut.u_stream.next_valid_q[0] || (int'(u_dut.u_stream.cur_page_q[0]) >= Pages - 2)) begin
      send_host(0, 0);
      drain_all();
    end
    $display("tb_alloc: stream 0 at page %0d of superblock %0d", u_dut.u_stream.cur_page_q[0],
             u_dut.u_stream.cur_sb_q[0]);

    // Refill the free list, because the search above can use it up and the failed
    // units then wait for a free superblock instead of the journal
    if (free_list[0].size() < 2) recycle_closed(0, 2 - free_list[0].size());

    // Wait for the records still in the journal to become durable. The open record of
    // the current superblock can be among them, and held there it keeps stream 0 from
    // programming, so nothing fails and nothing is requeued.
    begin
      longint start;
      start = longint'(cycle);
      while (durable_due.size() != 0 || !u_dut.gate_ok[0]) begin
        @(negedge clk);
        if (longint'(cycle) > start + 2000) begin
          $fatal(1, "open record of superblock %0d never became durable", u_dut.u_stream.cur_sb_q[0]);
        end
      end
    end
    durable_hold = 1'b1;
    fail_stream = 0;
    fork
      for (int n = 0; n < 6; n++) begin
        send_host(0, 0);
      end
    join_none
    begin
      longint start;
      start = longint'(cycle);
      while (u_dut.rq_units[0] == 0 || u_dut.gate_ok[0]) begin
        @(negedge clk);
        if (longint'(cycle) > start + 40000) begin
          $fatal(1, "no requeued unit waited for the journal (%0d requeued, gate %0d)",
                 u_dut.rq_units[0], u_dut.gate_ok[0]);
        end
      end
      $display("tb_alloc: %0d units requeued to superblock %0d, open record not durable",
               u_dut.rq_units[0], u_dut.u_stream.cur_sb_q[0]);
    end
    meta_must_complete(8, 20000, "while requeued units waited for the journal");

    // Requeued journal units must pass the waiting host units too
    fail_meta = 1'b1;
    meta_must_complete(8, 20000, "after a metadata program failed behind requeued host units");
    if (fail_meta) begin
      $fatal(1, "no metadata program failed behind the requeued host units");
    end
    if (u_dut.rq_units[0] == 0 || u_dut.gate_ok[0]) begin
      $fatal(1, "journal gate opened with the durable pointer held");
    end
    durable_hold = 1'b0;
    wait fork;
    drain_all();

    // Fail the last program of a superblock, so the stream abandons a superblock it
    // has already closed. The abandon is hidden from the intake until the CLOSED
    // write has landed, then until the CLOSED close waits at its table write.
    $display("tb_alloc: program failure in a superblock the stream has already closed");
    fail_pct = 0;
    for (int round = 0; round < 2; round++) begin
      longint start;
      int sb;
      int unsigned second_before;
      int unsigned path_before;
      second_before = second_closes;
      path_before = (round == 0) ? second_left : second_head;
      if (free_list[0].size() < 3) recycle_closed(0, 3 - free_list[0].size());
      force u_dut.abandon_q = '0;
      hold_failed_sb = (round == 1);
      fail_last_sb = -1;
      fail_last_stream = 0;
      // Send from a thread of its own, because a held close also holds the next open
      fork
        while (fail_last_sb < 0) send_host(0, 0);
      join_none
      start = longint'(cycle);
      while (fail_last_sb < 0) begin
        @(negedge clk);
        if (longint'(cycle) > start + 40000) $fatal(1, "no last program of stream 0 failed");
      end
      sb = fail_last_sb;
      hold_failed_sb = 1'b0;

      // Wait for the failure to reach the stream and for the close to land or wait
      start = longint'(cycle);
      while (!u_dut.u_stream.abandon_q[0] ||
             ((round == 0) ? (sb_state[sb] != SbClosed) :
                             !(u_dut.u_open.state_q == u_dut.u_open.CloseSet &&
                               int'(u_dut.u_open.close_head.sb) == sb))) begin
        @(negedge clk);
        if (longint'(cycle) > start + 40000) begin
          $fatal(1, "round %0d: superblock %0d in state %0d, abandon pending %0b", round, sb,
                 sb_state[sb], u_dut.u_stream.abandon_q[0]);
        end
      end
      if (sb_state[sb] != ((round == 0) ? SbClosed : SbOpen) || !close_record.exists(sb) == (round == 1)) begin
        $fatal(1, "round %0d: superblock %0d in state %0d before the abandon", round, sb, sb_state[sb]);
      end
      release u_dut.abandon_q;
      start = longint'(cycle);
      while (u_dut.u_stream.abandon_q[0]) begin
        @(negedge clk);
        if (longint'(cycle) > start + 20000) $fatal(1, "abandon of superblock %0d never taken", sb);
      end
      hold_sb = -1;
      wait fork;
      drain_all();
      if (sb_state[sb] != SbRetiring || second_closes != second_before + 1 ||
          ((round == 0) ? second_left : second_head) != path_before + 1) begin
        $fatal(1, "round %0d: superblock %0d in state %0d after %0d second closes", round, sb,
               sb_state[sb], second_closes - second_before);
      end
      $display("tb_alloc: superblock %0d closed, then turned RETIRING by an SB_CLOSE record of its own (%s)",
               sb, (round == 0) ? string'("CLOSED write landed") : string'("CLOSED write held"));
    end
    fail_pct = 3;

    // Use up the metadata range: the stream wraps to the unreclaimed first
    // superblock and waits there, so nothing is reprogrammed
    $display("tb_alloc: metadata range used up");
    begin
      longint last_accept;
      int accepted;
      accepted = 0;
      fork
        forever begin
          send_meta();
          accepted++;
        end
      join_none
      last_accept = longint'(cycle);
      while (longint'(cycle) < last_accept + 20000) begin
        @(negedge clk);
        if (meta_taken) begin
          last_accept = longint'(cycle);
        end
        if (accepted > 400) begin
          $fatal(1, "metadata range never ran out");
        end
      end
      // Units of a failed program wait in the requeue queue for a superblock
      if (meta_pending.size() != 1 + int'(u_dut.rq_units[1]) || meta_wr_ready) begin
        $fatal(1, "%0d metadata units outstanding after the range ran out, %0d requeued",
               meta_pending.size(), u_dut.rq_units[1]);
      end
      for (int sb = MetaFirst; sb <= MetaLast; sb++) begin
        if ((count_ones(sb_mask[sb]) < MetaMinMembers) == meta_progs.exists(sb)) begin
          $fatal(1, "metadata superblock %0d used %0d times", sb,
                 meta_progs.exists(sb) ? meta_progs[sb] : 0);
        end
      end
      $display("tb_alloc: %0d metadata units took the rest of the range", accepted);
      disable fork;
      meta_wr_valid = 1'b0;
    end

    // Fail a metadata program in the first row of a superblock that keeps enough
    // members, when the traffic left no later row after a failure. A reset starts
    // the metadata range over, and single units padded at once step the stream
    // through its rows slowly enough for the failure to be marked first.
    if (meta_stay_progs == 0) begin
      longint start;
      int forced_sb;
      int roomy;
      $display("tb_alloc: metadata program failure in a first row");
      roomy = 0;
      for (int sb = MetaFirst; sb <= MetaLast; sb++) begin
        if (count_ones(sb_mask[sb]) >= MetaMinMembers + int'(Planes)) roomy++;
      end
      if (roomy == 0) $fatal(1, "no metadata superblock keeps MIN_MEMBERS after losing a die");
      rst_n = 1'b0;
      clear_in_flight();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      // Number the units from zero again, because the tag is eight bits wide and
      // the traffic so far may have used most of them
      meta_sent = 0;
      fail_pct = 0;
      forced_sb = -1;
      start = longint'(cycle);
      while (meta_stay_progs == 0) begin
        if (!fail_meta && meta_open_sb >= 0 && meta_open_sb != forced_sb && meta_top_page[meta_open_sb] == 0 &&
            meta_left(meta_open_sb) >= MetaMinMembers + int'(Planes)) begin
          forced_sb = meta_open_sb;
          fail_meta = 1'b1;
        end
        send_meta();
        repeat (40) @(negedge clk);

        // Hold the next unit until the failure is marked, because rows started before
        // the mark do not count and the range can run out while each failure is marked late
        if (forced_sb >= 0 && !fail_meta && meta_open_sb == forced_sb) begin
          longint hold_start;
          hold_start = longint'(cycle);
          while (!meta_mark_page.exists(forced_sb) && longint'(cycle) < hold_start + 4000) begin
            @(negedge clk);
          end
        end
        if (longint'(cycle) > start + 60000) begin
          $fatal(1, "no metadata program in a later row after the failure in superblock %0d", forced_sb);
        end
      end
      fail_meta = 1'b0;
      drain_all();

      // Give the SB_BAD records of the failure time to reach the journal
      start = longint'(cycle);
      while (failed_progs.size() != 0 && longint'(cycle) < start + 20000) @(negedge clk);
      $display("tb_alloc: metadata superblock %0d kept for %0d programs after its failure", forced_sb,
               meta_stay_progs);
      fail_pct = 3;
    end

    // Stripe order: data of a superblock takes write sequences in position order
    foreach (block_order[sb]) begin
      order_t list [$];
      list = block_order[sb];
      list.sort() with (item.pos);
      for (int i = 1; i < list.size(); i++) begin
        if (list[i].seq < list[i - 1].seq && !sb_failed[sb]) begin
          $fatal(1, "superblock %0d: position %0d has an older sequence than %0d", sb,
                 list[i].pos, list[i - 1].pos);
        end
      end
    end
    if (failed_progs.size() != 0) begin
      $fatal(1, "%0d failed programs without their retire write or SB_BAD records",
             failed_progs.size());
    end
    $display("tb_alloc: %0d retire writes (%0d metadata), %0d SB_BAD records", retire_writes,
             meta_retire_writes, bad_records);
    $display("tb_alloc: %0d SB_OPEN and SB_CLOSE records, each ahead of its table write, %0d RETIRING closes after a CLOSED one (%0d at the head, %0d after it left), %0d merged or dropped",
             events_recorded, second_closes, second_head, second_left, second_dropped);
    if (events_recorded == 0 || open_record.size() != 0 || close_record.size() != 0) begin
      $fatal(1, "superblock events not seen or left without their table write");
    end
    $display("tb_alloc: %0d metadata programs in later rows of a superblock after a failure in it",
             meta_stay_progs);
    if (meta_retire_writes == 0 || bad_records == 0 || meta_stay_progs == 0) begin
      $fatal(1, "retirement coverage hole");
    end
    foreach (sb_failed[sb]) begin
      if (sb_failed[sb] && !sb_retired[sb] && sb < int'(MetaFirst)) begin
        $fatal(1, "superblock %0d had a failed program but was not retired", sb);
      end
    end
    if (gc_committed == 0 || gc_cas_failed == 0 || gc_no_space == 0 || closes_checked == 0 ||
        held_waits == 0 || foreign_dones == 0 || gc_failed_units == 0) begin
      $fatal(1, "GC coverage hole: %0d committed, %0d CAS failed, %0d NO_SPACE, %0d closes, %0d held cycles",
             gc_committed, gc_cas_failed, gc_no_space, closes_checked, held_waits);
    end
    $display("tb_alloc: GC units %0d committed, %0d CAS failed, %0d NO_SPACE, %0d in failed programs; %0d superblock closes checked against their updates",
             gc_committed, gc_cas_failed, gc_no_space, gc_failed_units, closes_checked);
    if (progs_failed == 0 || host_no_space == 0 || pad_units == 0 || retired_sets == 0 ||
        parity_only_progs == 0) begin
      $fatal(1, "coverage hole: %0d failures, %0d NO_SPACE, %0d pads, %0d retired, %0d parity only",
             progs_failed, host_no_space, pad_units, retired_sets, parity_only_progs);
    end
    $display("tb_alloc: %0d host units updated, %0d NO_SPACE, %0d metadata units", host_updated,
             host_no_space, meta_completed);
    $display("tb_alloc: %0d programs, %0d failed and requeued, %0d pad units, %0d retired",
             progs_done, progs_failed, pad_units, retired_sets);
    $display("tb_alloc: %0d parity-only programs, %0d metadata parity pages moved off a failed die",
             parity_only_progs, meta_parity_moved);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #100ms;
    $fatal(1, "timeout");
  end

endmodule
