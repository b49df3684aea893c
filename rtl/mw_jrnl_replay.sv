// Journal replay of a mount

module mw_jrnl_replay
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Mount sequencer. The newest epoch of the context is the sequencer's own.
    input  logic       start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mount_ctx_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       end_valid_o,
    output mount_end_t end_o,
    input  logic       live_i,
    output logic       done_o,
    output logic       error_o,

    // Recovery directory
    output dir_req_t dir_req_o,
    output logic     dir_req_valid_o,
    input  logic     dir_req_ready_i,
    input  dir_rsp_t dir_rsp_i,
    input  logic     dir_rsp_valid_i,

    // Die reads
    output rd_req_t  rd_req_o,
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    input  rd_done_t rd_done_i,
    input  logic     rd_done_valid_i,

    // Journal units from DRAM
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    // The read ID is the sequencer's
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_r_t  r_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    r_valid_i,
    output logic    r_ready_o,

    // Update pipeline
    output upd_req_t  upd_req_o,
    output logic      upd_valid_o,
    input  logic      upd_ready_i,
    // Only the source of a completion is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  upd_done_t upd_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      upd_done_valid_i,
    input  logic      upd_idle_i,

    // Superblock table, bad-block table and member masks
    output sb_set_t                  set_o,
    output logic                     set_valid_o,
    input  logic                     set_ready_i,
    output bbt_wr_t                  bbt_wr_o,
    output logic                     bbt_wr_valid_o,
    input  logic                     bbt_ready_i,
    output logic                     mask_req_valid_o,
    output logic    [   SbWidth-1:0] mask_req_sb_o,
    input  logic                     mask_req_ready_i,
    input  logic                     mask_rsp_valid_i,
    input  logic    [MaxMembers-1:0] mask_rsp_i,

    // Sequential-append write pointers
    output logic              wptr_valid_o,
    output logic              wptr_part_o,
    output logic [LbaWidth:0] wptr_o,

    // Superblock table scan and journal appends of the close
    output logic                   scan_req_valid_o,
    output logic     [SbWidth-1:0] scan_req_start_o,
    input  logic                   scan_req_ready_i,
    input  sb_scan_t               scan_i,
    input  logic                   scan_valid_i,
    output jrec_t                  jrec_o,
    output logic                   jrec_valid_o,
    input  logic                   jrec_ready_i,

    // Relocation of unfinished rows: GC runs on the partitions in collect_o
    output logic [        1:0] collect_o,
    input  logic               zero_valid_i,
    input  logic [SbWidth-1:0] zero_sb_i
);

  `include "mw_assert.svh"

  localparam int unsigned SbtSegments = MaxSuperblocks / 256;
  localparam int unsigned SetupLookups = SbtSegments + 1;
  localparam int unsigned SetupWidth = $clog2(SetupLookups + 1);
  localparam int unsigned RecordsPerUnit = UnitBytes / 16;
  localparam int unsigned BeatWidth = $clog2(RecordsPerUnit);
  localparam int unsigned Buffers = 8;
  localparam int unsigned BufferWidth = $clog2(Buffers);
  localparam int unsigned RecDepth = 16;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned Bursts = RecordsPerUnit / BurstBeats;
  localparam int unsigned BurstsWidth = $clog2(Bursts + 1);
  localparam int unsigned InflightWidth = $clog2(RecDepth + 1) + 1;
  localparam int unsigned JoinDepth = 24;
  localparam int unsigned AnsDepth = 24;
  localparam int unsigned AnsCountWidth = $clog2(AnsDepth + 1);
  localparam int unsigned OutstandingWidth = 6;
  localparam int unsigned MaxOutstanding = 32;
  // An SB_BAD record with this map index bit set comes from a program failure
  localparam int unsigned ProgFailBit = 15;

  typedef enum logic [1:0] {
    OwnSetup,
    OwnUnit,
    OwnRecord
  } owner_e;

  typedef struct packed {
    owner_e   owner;
    dir_rsp_t rsp;
  } answer_t;

  // Lookups of one record: 0 map or bad-block item, 1 old bitmap, 2 new bitmap
  typedef struct packed {
    jrec_t      record;
    logic [2:0] need;
  } join_t;

  typedef struct packed {
    logic                    found;
    logic [JrnlSeqWidth-1:0] label;
  } item_j_t;

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StSetupWait,
    StUnitRead,
    StUnitWait,
    StUnitRecords,
    StUnitNext,
    StUnitAnswer,
    StDrain,
    StClose,
    StLive,
    StFinish
  } state_e;

  state_e                        state_q;
  logic    [     SetupWidth-1:0] setup_sent_q;
  logic    [     SetupWidth-1:0] setup_got_q;
  item_j_t [    SbtSegments-1:0] sbt_j_q;
  item_j_t                       part_j_q;
  ppa_t                          unit_ppa_q;
  logic    [   JrnlSeqWidth-1:0] unit_first_q;
  logic    [MountEpochWidth-1:0] unit_epoch_q;
  logic    [    BufferWidth-1:0] buffer_q;
  logic    [   JrnlSeqWidth-1:0] expected_q;
  logic                          unit_padded_q;
  logic                          walk_broken_q;
  logic    [   JrnlSeqWidth-1:0] end_seq_q;
  logic    [      BeatWidth-1:0] beat_q;

  logic                          mine_done;
  logic                          answer_pop;
  answer_t                       answer_head;
  logic                          answer_empty;
  logic                          pipe_idle;
  logic                          close_start;
  logic                          close_scanned;
  logic    [  WriteSeqWidth-1:0] close_write_seq;
  logic                          close_go;
  logic                          close_done;

  assign mine_done = rd_done_valid_i && (rd_done_i.src == RdSrcMount) &&
                     rd_done_i.tag[MountTagReplayBit];

  // ---------------------------------------------------------------------------
  // Directory requests: setup, next unit and record lookups
  // ---------------------------------------------------------------------------

  dir_req_t                     rec_dir_req;
  logic                         rec_dir_valid;
  logic                         rec_dir_fire;
  logic                         fsm_dir_fire;
  dir_req_t                     fsm_dir_req;
  logic                         fsm_dir_valid;
  logic                         dir_fire;
  owner_e                       dir_owner;
  logic     [AnsCountWidth-1:0] reserved_q;
  logic                         dir_room;

  logic                         rec_waiting_q;

  // A record lookup that is already offered keeps the port until it is taken
  assign dir_room = (reserved_q < AnsCountWidth'(AnsDepth));
  assign fsm_dir_valid   = ((state_q == StSetup) || ((state_q == StUnitNext) && !walk_broken_q)) &&
                           !rec_waiting_q;
  assign dir_req_o = fsm_dir_valid ? fsm_dir_req : rec_dir_req;
  assign dir_req_valid_o = dir_room && (fsm_dir_valid || rec_dir_valid);
  assign dir_fire = dir_req_valid_o && dir_req_ready_i;
  assign rec_dir_fire = dir_fire && !fsm_dir_valid;
  assign fsm_dir_fire = dir_fire && fsm_dir_valid;
  assign dir_owner = !fsm_dir_valid ? OwnRecord : (state_q == StSetup) ? OwnSetup : OwnUnit;

  // Look up every table segment and the partition state first, then journal units
  always_comb begin
    fsm_dir_req = '0;
    if (state_q == StSetup) begin
      if (setup_sent_q == SetupWidth'(SbtSegments)) begin
        fsm_dir_req.kind = OobCkptPart;
      end else begin
        fsm_dir_req.kind = OobCkptSbt;
        fsm_dir_req.key  = JrnlSeqWidth'(setup_sent_q) << 8;
      end
    end else begin
      fsm_dir_req.kind = OobJournal;
      fsm_dir_req.key  = expected_q;
    end
  end

  // Owners of the answers in flight, and the answers themselves
  owner_e                     owner_head;
  logic                       owner_empty;
  logic                       owner_full;
  logic   [AnsCountWidth-1:0] owner_count;
  logic                       answer_full;
  logic   [AnsCountWidth-1:0] answer_count;

  mw_fifo #(
      .T    (owner_e),
      .Depth(AnsDepth)
  ) u_owner_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dir_fire),
      .data_i (dir_owner),
      .pop_i  (dir_rsp_valid_i),
      .data_o (owner_head),
      .empty_o(owner_empty),
      .full_o (owner_full),
      .count_o(owner_count)
  );

  mw_fifo #(
      .T    (answer_t),
      .Depth(AnsDepth)
  ) u_answer_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dir_rsp_valid_i),
      .data_i ('{owner: owner_head, rsp: dir_rsp_i}),
      .pop_i  (answer_pop),
      .data_o (answer_head),
      .empty_o(answer_empty),
      .full_o (answer_full),
      .count_o(answer_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q    <= '0;
      rec_waiting_q <= 1'b0;
    end else begin
      reserved_q    <= reserved_q + AnsCountWidth'(dir_fire) - AnsCountWidth'(answer_pop);
      rec_waiting_q <= dir_req_valid_o && !dir_req_ready_i && !fsm_dir_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit walk
  // ---------------------------------------------------------------------------

  logic                  fsm_answer_pop;
  logic                  beat_fire;
  jrec_t                 beat_record;
  logic                  rec_push;
  logic                  rec_full;
  logic                  unit_ok;
  logic                  next_ok;
  logic  [AddrWidth-1:0] buffer_addr;

  assign buffer_addr = cfg_i.scratch_base + DirReplayOffset + AddrWidth'({buffer_q, 12'h000});

  assign fsm_answer_pop = !answer_empty &&
                          ((answer_head.owner == OwnSetup) ||
                           ((state_q == StUnitAnswer) && (answer_head.owner == OwnUnit)));

  // The unit read back is the one the directory named
  assign unit_ok = !rd_done_i.err && (rd_done_i.oob.kind == OobJournal) &&
                   (rd_done_i.oob.word == unit_first_q);

  // A unit of an older epoch than the one before it lies beyond an earlier gap
  assign next_ok = answer_head.rsp.found && (answer_head.rsp.label == expected_q) && !epoch_newer(
      unit_epoch_q, answer_head.rsp.epoch
  );

  rd_req_t walk_rd;

  always_comb begin
    walk_rd          = '0;
    walk_rd.src      = RdSrcMount;
    walk_rd.tag      = OpTagWidth'(1) << MountTagReplayBit;
    walk_rd.ppa      = unit_ppa_q;
    walk_rd.addr     = buffer_addr;
    walk_rd.oob_only = 1'b0;
  end

  // Read a unit in short bursts that the record queue can always take. The R channel is
  // shared with the directory, whose answers the queued records wait for, so a burst must
  // never be held up halfway.
  logic [$clog2(RecDepth+1)-1:0] rec_count;
  logic [       BurstsWidth-1:0] bursts_q;
  logic [     InflightWidth-1:0] inflight_q;
  logic                          ar_room;
  logic                          ar_fire;

  always_comb begin
    ar_o       = '0;
    ar_o.addr  = buffer_addr + AddrWidth'({bursts_q, 7'h00});
    ar_o.len   = 8'(BurstBeats - 1);
    ar_o.size  = 3'd4;
    ar_o.burst = AxiBurstIncr;
  end

  logic walk_rd_valid;

  assign ar_room       = ((InflightWidth)'(rec_count) + inflight_q + (InflightWidth)'(BurstBeats)) <=
                         (InflightWidth)'(RecDepth);
  assign walk_rd_valid = (state_q == StUnitRead);
  assign ar_valid_o = (state_q == StUnitRecords) && (bursts_q != BurstsWidth'(Bursts)) && ar_room;
  assign ar_fire = ar_valid_o && ar_ready_i;
  assign r_ready_o = (state_q == StUnitRecords);
  assign beat_fire = r_valid_i && r_ready_o;
  assign beat_record = jrec_t'(r_i.data);

  // Take each record in sequence order and drop those below the oldest label
  always_comb begin
    rec_push = 1'b0;
    if (beat_fire && !unit_padded_q && !walk_broken_q && (beat_record.typ != JrPad) &&
        (beat_record.seq == expected_q)) begin
      rec_push = seq_reached(beat_record.seq, ctx_i.oldest_label);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      setup_sent_q  <= '0;
      setup_got_q   <= '0;
      sbt_j_q       <= '0;
      part_j_q      <= '0;
      unit_ppa_q    <= '0;
      unit_first_q  <= '0;
      unit_epoch_q  <= '0;
      buffer_q      <= '0;
      expected_q    <= '0;
      unit_padded_q <= 1'b0;
      walk_broken_q <= 1'b0;
      end_seq_q     <= '0;
      beat_q        <= '0;
      bursts_q      <= '0;
      inflight_q    <= '0;
    end else begin
      inflight_q <= inflight_q + (ar_fire ? (InflightWidth)'(BurstBeats) : '0) -
                    (InflightWidth)'(beat_fire);

      // Table segment labels, then the partition state label
      if (fsm_answer_pop && (answer_head.owner == OwnSetup)) begin
        setup_got_q <= setup_got_q + 1'b1;
        if (setup_got_q == SetupWidth'(SbtSegments)) begin
          part_j_q <= '{found: answer_head.rsp.found, label: answer_head.rsp.label};
        end else begin
          sbt_j_q[setup_got_q[$clog2(SbtSegments)-1:0]] <=
              '{found: answer_head.rsp.found, label: answer_head.rsp.label};
        end
      end

      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q      <= StSetup;
            setup_sent_q <= '0;
            setup_got_q  <= '0;
            unit_ppa_q   <= ctx_i.start_ppa;
            unit_first_q <= ctx_i.start_seq;
            unit_epoch_q <= ctx_i.start_epoch;
            expected_q   <= ctx_i.start_seq;
            end_seq_q    <= ctx_i.oldest_label;
          end
        end

        StSetup: begin
          if (fsm_dir_fire) begin
            setup_sent_q <= setup_sent_q + 1'b1;
            if (setup_sent_q == SetupWidth'(SetupLookups - 1)) begin
              state_q <= StSetupWait;
            end
          end
        end

        StSetupWait: begin
          if (setup_got_q == SetupWidth'(SetupLookups)) begin
            state_q <= ctx_i.start_found ? StUnitRead : StDrain;
          end
        end

        StUnitRead: begin
          if (rd_req_ready_i) begin
            state_q <= StUnitWait;
          end
        end

        StUnitWait: begin
          unit_padded_q <= 1'b0;
          beat_q        <= '0;
          bursts_q      <= '0;
          if (mine_done) begin
            if (unit_ok) begin
              state_q <= StUnitRecords;
            end else begin
              end_seq_q <= unit_first_q;
              state_q   <= StDrain;
            end
          end
        end

        StUnitRecords: begin
          if (ar_fire) begin
            bursts_q <= bursts_q + 1'b1;
          end
          if (beat_fire) begin
            beat_q <= beat_q + 1'b1;
            if (!unit_padded_q && !walk_broken_q) begin
              if (beat_record.typ == JrPad) begin
                unit_padded_q <= 1'b1;
              end else if (beat_record.seq == expected_q) begin
                expected_q <= expected_q + 1'b1;
              end else begin
                walk_broken_q <= 1'b1;
              end
            end
            if (beat_q == '1) begin
              buffer_q <= buffer_q + 1'b1;
              state_q  <= StUnitNext;
            end
          end
        end

        StUnitNext: begin
          if (walk_broken_q) begin
            end_seq_q <= expected_q;
            state_q   <= StDrain;
          end else if (fsm_dir_fire) begin
            state_q <= StUnitAnswer;
          end
        end

        StUnitAnswer: begin
          if (fsm_answer_pop) begin
            if (next_ok) begin
              unit_ppa_q   <= answer_head.rsp.ppa;
              unit_first_q <= expected_q;
              unit_epoch_q <= answer_head.rsp.epoch;
              state_q      <= StUnitRead;
            end else begin
              end_seq_q <= expected_q;
              state_q   <= StDrain;
            end
          end
        end

        StDrain: begin
          walk_broken_q <= 1'b0;
          if (pipe_idle) begin
            state_q <= StClose;
          end
        end

        StClose: begin
          if (close_scanned) begin
            state_q <= StLive;
          end
        end

        StLive: begin
          if (live_i) begin
            state_q <= StFinish;
          end
        end

        default: begin
          if (close_done) begin
            state_q <= StIdle;
          end
        end
      endcase
    end
  end

  // Report the end once the last record has taken effect and the open superblocks are scanned
  assign close_start = (state_q == StDrain) && pipe_idle;
  assign close_go    = (state_q == StLive) && live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_o <= 1'b0;
      end_o       <= '0;
      done_o      <= 1'b0;
    end else begin
      end_valid_o <= (state_q == StClose) && close_scanned;
      if ((state_q == StClose) && close_scanned) begin
        end_o.end_seq   <= end_seq_q;
        end_o.write_seq <= (close_write_seq > ctx_i.write_seq) ? close_write_seq : ctx_i.write_seq;
      end
      done_o <= (state_q == StFinish) && close_done;
    end
  end

  assign error_o = 1'b0;

  // ---------------------------------------------------------------------------
  // Record lookups
  // ---------------------------------------------------------------------------

  jrec_t                           rec_head;
  logic  [$clog2(JoinDepth+1)-1:0] join_count;
  logic                            rec_empty;
  logic                            rec_pop;
  logic  [                    2:0] rec_need;
  logic  [                    2:0] rec_sent_q;
  logic  [                    2:0] rec_left;
  logic  [                    1:0] rec_slot;
  join_t                           join_head;
  logic                            join_empty;
  logic                            join_full;
  logic                            join_pop;
  logic                            is_data;

  mw_fifo #(
      .T    (jrec_t),
      .Depth(RecDepth)
  ) u_rec_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rec_push),
      .data_i (beat_record),
      .pop_i  (rec_pop),
      .data_o (rec_head),
      .empty_o(rec_empty),
      .full_o (rec_full),
      .count_o(rec_count)
  );

  function automatic logic data_record(input jr_type_e typ);
    return (typ == JrHost) || (typ == JrReloc) || (typ == JrTrim) || (typ == JrLost);
  endfunction

  assign is_data = data_record(rec_head.typ);

  always_comb begin
    rec_need = '0;
    if (is_data) begin
      rec_need = {rec_head.new_loc.valid, rec_head.old_loc.valid, 1'b1};
    end else if (rec_head.typ == JrSbBad) begin
      rec_need = 3'b001;
    end
  end

  // Lowest lookup still to send
  assign rec_left = rec_need & ~rec_sent_q;
  assign rec_slot = rec_left[0] ? 2'd0 : rec_left[1] ? 2'd1 : 2'd2;

  always_comb begin
    rec_dir_req = '0;
    unique case (rec_slot)
      2'd0: begin
        rec_dir_req.kind = is_data ? OobCkptMap : OobCkptBbt;
        rec_dir_req.key  = is_data ? JrnlSeqWidth'(rec_head.map_idx) :
                           JrnlSeqWidth'(rec_head.new_loc.ppa.block);
      end
      2'd1: begin
        rec_dir_req.kind = OobCkptBitmap;
        rec_dir_req.key  = JrnlSeqWidth'(rec_head.old_loc.ppa);
      end
      default: begin
        rec_dir_req.kind = OobCkptBitmap;
        rec_dir_req.key  = JrnlSeqWidth'(rec_head.new_loc.ppa);
      end
    endcase
  end

  assign rec_dir_valid = !rec_empty && (rec_left != '0) && !fsm_dir_valid;

  // The record joins its answers once every lookup has gone out
  assign rec_pop = !rec_empty && !join_full &&
                   ((rec_left == '0) ||
                    (rec_dir_fire && ((rec_left & ~(3'b001 << rec_slot)) == '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_sent_q <= '0;
    end else if (rec_pop) begin
      rec_sent_q <= '0;
    end else if (rec_dir_fire) begin
      rec_sent_q <= rec_sent_q | (3'b001 << rec_slot);
    end
  end

  mw_fifo #(
      .T    (join_t),
      .Depth(JoinDepth)
  ) u_join_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rec_pop),
      .data_i ('{record: rec_head, need: rec_need}),
      .pop_i  (join_pop),
      .data_o (join_head),
      .empty_o(join_empty),
      .full_o (join_full),
      .count_o(join_count)
  );

  // ---------------------------------------------------------------------------
  // Join answers and decide each effect
  // ---------------------------------------------------------------------------

  item_j_t [2:0] got_j_q;
  logic    [2:0] got_q;
  logic    [2:0] join_left;
  logic    [1:0] join_slot;
  logic          join_take;
  logic          join_ready;

  assign join_left = join_head.need & ~got_q;
  assign join_slot = join_left[0] ? 2'd0 : join_left[1] ? 2'd1 : 2'd2;
  assign join_take  = !join_empty && (join_left != '0) && !answer_empty &&
                      (answer_head.owner == OwnRecord);
  assign answer_pop = join_take || fsm_answer_pop;

  assign join_ready = !join_empty && (join_left == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      got_q   <= '0;
      got_j_q <= '0;
    end else if (join_pop) begin
      got_q <= '0;
    end else if (join_take) begin
      got_q[join_slot]   <= 1'b1;
      got_j_q[join_slot] <= '{found: answer_head.rsp.found, label: answer_head.rsp.label};
    end
  end

  // A record applies to an item whose label it has reached
  function automatic logic passes(input item_j_t item, input logic [JrnlSeqWidth-1:0] seq);
    return item.found && seq_reached(seq, item.label);
  endfunction

  function automatic item_j_t sbt_item(input logic [SbWidth-9:0] segment);
    return sbt_j_q[segment];
  endfunction

  typedef enum logic [2:0] {
    DoNothing,
    DoUpdate,
    DoOpen,
    DoClose,
    DoErase,
    DoBad
  } action_e;

  typedef struct packed {
    action_e           action;
    jrec_t             record;
    replay_apply_t     apply;
    logic              wptr;
    logic              wptr_part;
    logic [LbaWidth:0] wptr_value;
  } dispatch_t;

  dispatch_t decided;
  logic      in_meta;

  assign in_meta = (join_head.record.map_idx[SbWidth-1:0] >= cfg_i.meta_sb_first) &&
                   (join_head.record.map_idx[SbWidth-1:0] <= cfg_i.meta_sb_last);

  always_comb begin
    jrec_t                   record;
    logic  [MapIdxWidth-1:0] offset;
    logic                    sb_passes;
    record = join_head.record;
    decided = '0;
    decided.record = record;
    sb_passes = passes(sbt_item(record.map_idx[SbWidth-1:8]), record.seq) && !in_meta;

    decided.apply.map = passes(got_j_q[0], record.seq);
    decided.apply.old_cnt = record.old_loc.valid &&
        passes(sbt_item(record.old_loc.ppa.block[SbWidth-1:8]), record.seq);
    decided.apply.new_cnt = record.new_loc.valid &&
        passes(sbt_item(record.new_loc.ppa.block[SbWidth-1:8]), record.seq);
    decided.apply.old_bit = record.old_loc.valid && passes(got_j_q[1], record.seq);
    decided.apply.new_bit = record.new_loc.valid && passes(got_j_q[2], record.seq);

    // Move a sequential-append pointer past the index of a host record
    decided.wptr_part = cfg_i.part[1].enable && (record.map_idx >= cfg_i.part[1].map_base);
    offset = record.map_idx - cfg_i.part[decided.wptr_part].map_base;
    decided.wptr_value = (LbaWidth + 1)'(offset) + 1'b1;
    decided.wptr = (record.typ == JrHost) && cfg_i.part[decided.wptr_part].enable &&
                   (cfg_i.part[decided.wptr_part].mode == ModeSeqAppend) &&
                   (record.map_idx >= cfg_i.part[decided.wptr_part].map_base) &&
                   ({1'b0, offset} < (MapIdxWidth + 1)'(cfg_i.part[decided.wptr_part].capacity)) &&
                   passes(part_j_q, record.seq);

    unique case (record.typ)
      JrHost, JrReloc, JrTrim, JrLost: begin
        decided.action = (decided.apply != '0) || decided.wptr ? DoUpdate : DoNothing;
      end
      JrSbOpen:  decided.action = sb_passes ? DoOpen : DoNothing;
      JrSbClose: decided.action = sb_passes ? DoClose : DoNothing;
      JrSbErase: decided.action = sb_passes ? DoErase : DoNothing;
      JrSbBad:   decided.action = passes(got_j_q[0], record.seq) ? DoBad : DoNothing;
      default:   decided.action = DoNothing;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Dispatch, one record at a time in sequence order
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    DsIdle,
    DsUpdate,
    DsQuiet,
    DsMaskReq,
    DsMaskWait,
    DsSet,
    DsBad
  } dispatch_state_e;

  dispatch_state_e                        ds_q;
  dispatch_t                              disp_q;
  logic            [ ValidCountWidth-1:0] capacity_q;
  logic            [OutstandingWidth-1:0] outstanding_q;
  logic            [      MaxMembers-1:0] exist_mask;
  logic            [       MemberWidth:0] good;
  logic            [ ValidCountWidth-1:0] member_units_q;
  logic                                   upd_fire;
  logic                                   upd_back;
  logic                                   walk_set_valid;
  sb_set_t                                walk_set;
  logic                                   walk_mask_valid;

  assign join_pop = join_ready && (ds_q == DsIdle);
  assign upd_fire = upd_valid_o && upd_ready_i;
  assign upd_back = upd_done_valid_i && (upd_done_i.src == UpdSrcWidth'(UpdSrcJrnl));

  // Members of the geometry
  always_comb begin
    for (int m = 0; m < MaxMembers; m++) begin
      logic [MemberWidth-1:0] index;
      index = MemberWidth'(m);
      exist_mask[m] = ({1'b0, index[5:3]} < cfg_i.channels) &&
                      ({1'b0, index[2:1]} < cfg_i.dies_per_ch) &&
                      ({1'b0, index[0]} < cfg_i.planes);
    end
  end

  always_comb begin
    good = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      good = good + (MemberWidth + 1)'(mask_rsp_i[m] && exist_mask[m]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_q           <= DsIdle;
      disp_q         <= '0;
      capacity_q     <= '0;
      outstanding_q  <= '0;
      member_units_q <= '0;
    end else begin
      member_units_q <= ValidCountWidth'(cfg_i.pages) * ValidCountWidth'(UnitsPerPlanePage);
      outstanding_q  <= outstanding_q + OutstandingWidth'(upd_fire) - OutstandingWidth'(upd_back);

      unique case (ds_q)
        DsIdle: begin
          if (join_pop) begin
            disp_q <= decided;
            unique case (decided.action)
              DoUpdate: ds_q <= DsUpdate;
              DoOpen, DoClose, DoErase: ds_q <= DsQuiet;
              DoBad: ds_q <= DsBad;
              default: ds_q <= DsIdle;
            endcase
          end
        end
        DsUpdate: begin
          if (upd_ready_i) begin
            ds_q <= DsIdle;
          end
        end
        DsQuiet: begin
          if ((outstanding_q == '0) && upd_idle_i) begin
            ds_q <= (disp_q.action == DoErase) ? DsSet : DsMaskReq;
          end
        end
        DsMaskReq: begin
          if (mask_req_ready_i) begin
            ds_q <= DsMaskWait;
          end
        end
        DsMaskWait: begin
          if (mask_rsp_valid_i) begin
            capacity_q <= (good > (MemberWidth + 1)'(1)) ?
                          ValidCountWidth'(good - 1'b1) * member_units_q : '0;
            ds_q <= DsSet;
          end
        end
        DsSet: begin
          if (set_ready_i) begin
            ds_q <= DsIdle;
          end
        end
        default: begin
          if (bbt_ready_i) begin
            ds_q <= DsIdle;
          end
        end
      endcase
    end
  end

  // Replay operations of the update pipeline
  always_comb begin
    upd_req_o        = '0;
    upd_req_o.op     = UpdReplay;
    upd_req_o.record = disp_q.record;
    upd_req_o.apply  = disp_q.apply;
  end

  assign upd_valid_o  = (ds_q == DsUpdate);
  assign wptr_valid_o = upd_fire && disp_q.wptr;
  assign wptr_part_o  = disp_q.wptr_part;
  assign wptr_o       = disp_q.wptr_value;

  // Superblocks with a replayed program failure close as RETIRING
  localparam int unsigned FailedMax = 4;

  logic [        FailedMax-1:0]              failed_valid_q;
  logic [        FailedMax-1:0][SbWidth-1:0] failed_sb_q;
  logic [$clog2(FailedMax)-1:0]              failed_next_q;
  logic                                      failed_hit;
  logic                                      failed_note;
  logic                                      failed_forget;
  logic [          SbWidth-1:0]              decided_sb;

  assign decided_sb = decided.record.map_idx[SbWidth-1:0];
  assign failed_note   = join_pop && (decided.record.typ == JrSbBad) &&
                         decided.record.map_idx[ProgFailBit];
  assign failed_forget = join_pop && ((decided.action == DoOpen) || (decided.action == DoErase));

  always_comb begin
    failed_hit = 1'b0;
    for (int i = 0; i < FailedMax; i++) begin
      if (failed_valid_q[i] && (failed_sb_q[i] == walk_set.sb)) begin
        failed_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_valid_q <= '0;
      failed_sb_q    <= '0;
      failed_next_q  <= '0;
    end else if (start_i) begin
      failed_valid_q <= '0;
    end else begin
      for (int i = 0; i < FailedMax; i++) begin
        if (failed_forget && (failed_sb_q[i] == decided_sb)) begin
          failed_valid_q[i] <= 1'b0;
        end
      end
      if (failed_note) begin
        failed_valid_q[failed_next_q] <= 1'b1;
        failed_sb_q[failed_next_q]    <= decided_sb;
        failed_next_q                 <= failed_next_q + 1'b1;
      end
    end
  end

  // Superblock events: {part, stream, sb} in the low map index bits
  always_comb begin
    walk_set       = '0;
    walk_set.sb    = disp_q.record.map_idx[SbWidth-1:0];
    walk_set.part  = disp_q.record.map_idx[SbWidth+StreamWidth];
    walk_set.owner = disp_q.record.map_idx[SbWidth+:StreamWidth];
    unique case (disp_q.action)
      DoOpen: begin
        walk_set.state    = SbOpen;
        walk_set.capacity = capacity_q;
      end
      DoClose: begin
        walk_set.state     = failed_hit ? SbRetiring : SbClosed;
        walk_set.capacity  = capacity_q;
        walk_set.close_seq = ctx_i.write_seq;
      end
      default: begin
        walk_set.state       = SbFree;
        walk_set.owner       = '0;
        walk_set.load        = 1'b1;
        walk_set.erase_count = disp_q.record.new_loc.ppa[EraseCountWidth-1:0];
      end
    endcase
  end

  assign walk_set_valid = (ds_q == DsSet);
  assign walk_mask_valid = (ds_q == DsMaskReq);

  assign bbt_wr_o.block = disp_q.record.new_loc.ppa.block;
  assign bbt_wr_o.member = member_of(disp_q.record.new_loc.ppa);
  assign bbt_wr_o.bad = 1'b1;
  assign bbt_wr_valid_o = (ds_q == DsBad);

  assign pipe_idle = rec_empty && join_empty && (reserved_q == '0) && (ds_q == DsIdle) &&
                     (outstanding_q == '0) && upd_idle_i;

  // ---------------------------------------------------------------------------
  // Open superblock close
  // ---------------------------------------------------------------------------

  rd_req_t               close_rd;
  logic                  close_rd_done;
  logic                  close_rd_valid;
  sb_set_t               close_set;
  logic                  close_set_valid;
  logic                  close_mask_valid;
  logic    [SbWidth-1:0] close_mask_sb;

  assign close_rd_done = mine_done && ((state_q == StClose) || (state_q == StLive) ||
                                       (state_q == StFinish));

  mw_jrnl_replay_close u_close (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .start_i         (close_start),
      .scanned_o       (close_scanned),
      .write_seq_o     (close_write_seq),
      .go_i            (close_go),
      .close_seq_i     (end_o.write_seq),
      .done_o          (close_done),
      .scan_req_valid_o(scan_req_valid_o),
      .scan_req_start_o(scan_req_start_o),
      .scan_req_ready_i(scan_req_ready_i),
      .scan_i          (scan_i),
      .scan_valid_i    (scan_valid_i),
      .mask_req_valid_o(close_mask_valid),
      .mask_req_sb_o   (close_mask_sb),
      .mask_req_ready_i(mask_req_ready_i),
      .mask_rsp_valid_i(mask_rsp_valid_i),
      .mask_rsp_i      (mask_rsp_i),
      .rd_req_o        (close_rd),
      .rd_req_valid_o  (close_rd_valid),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_done_i       (rd_done_i),
      .rd_done_valid_i (close_rd_done),
      .set_o           (close_set),
      .set_valid_o     (close_set_valid),
      .set_ready_i     (set_ready_i),
      .jrec_o          (jrec_o),
      .jrec_valid_o    (jrec_valid_o),
      .jrec_ready_i    (jrec_ready_i),
      .collect_o       (collect_o),
      .zero_valid_i    (zero_valid_i),
      .zero_sb_i       (zero_sb_i)
  );

  // The walk and the close never use the shared ports at the same time
  assign rd_req_valid_o   = walk_rd_valid || close_rd_valid;
  assign rd_req_o         = close_rd_valid ? close_rd : walk_rd;
  assign set_valid_o      = walk_set_valid || close_set_valid;
  assign set_o            = close_set_valid ? close_set : walk_set;
  assign mask_req_valid_o = walk_mask_valid || close_mask_valid;
  assign mask_req_sb_o    = close_mask_valid ? close_mask_sb : walk_set.sb;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_dir_hs, dir_req_valid_o, dir_req_ready_i, dir_req_o)
  `MW_ASSERT_HANDSHAKE(a_rd_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `MW_ASSERT_HANDSHAKE(a_upd_hs, upd_valid_o, upd_ready_i, upd_req_o)
  `MW_ASSERT_HANDSHAKE(a_set_hs, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT_HANDSHAKE(a_bbt_hs, bbt_wr_valid_o, bbt_ready_i, bbt_wr_o)
  `MW_ASSERT_HANDSHAKE(a_mask_hs, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT(a_answer_room, dir_rsp_valid_i |-> !answer_full && !owner_empty)
  `MW_ASSERT(a_owner_room, dir_fire |-> !owner_full)
  `MW_ASSERT(a_owners_match,
             ({1'b0, owner_count} + {1'b0, answer_count}) == (AnsCountWidth + 1)'(reserved_q))
  `MW_ASSERT(a_fifo_bounds, (int'(rec_count) <= RecDepth) && (int'(join_count) <= JoinDepth))
  `MW_ASSERT(a_answers_reserved, reserved_q <= AnsCountWidth'(AnsDepth))
  `MW_ASSERT(a_burst_okay, (r_valid_i && r_ready_o) |-> (r_i.resp == AxiRespOkay))
  `MW_ASSERT(a_burst_length, beat_fire |-> (r_i.last == (beat_q[$clog2(BurstBeats)-1:0] == '1)))
  `MW_ASSERT(a_beat_room, beat_fire |-> !rec_full && (inflight_q != '0))
  `MW_ASSERT(
      a_ports_apart,
      !(walk_rd_valid && close_rd_valid) && !(walk_set_valid && close_set_valid) && !(walk_mask_valid && close_mask_valid))
  `MW_ASSERT(a_outstanding_bound, outstanding_q <= OutstandingWidth'(MaxOutstanding))
  `MW_ASSERT(a_no_done_unasked, upd_back |-> (outstanding_q != '0) || upd_fire)
  `MW_ASSERT(a_quiet_before_set, (ds_q == DsSet) |-> (outstanding_q == '0))
  `MW_ASSERT_KNOWN(a_end_known, end_valid_o)
  `MW_ASSERT_KNOWN(a_done_known, done_o)
  `MW_COVER(c_gap_missing, (state_q == StUnitAnswer) && fsm_answer_pop && !answer_head.rsp.found)
  `MW_COVER(c_gap_epoch,
            (state_q == StUnitAnswer) && fsm_answer_pop && answer_head.rsp.found && epoch_newer(
            unit_epoch_q, answer_head.rsp.epoch))
  `MW_COVER(c_torn_unit, (state_q == StUnitWait) && mine_done && rd_done_i.err)
  `MW_COVER(
      c_split_effects,
      join_pop && (decided.action == DoUpdate) && !decided.apply.map && (decided.apply.new_cnt || decided.apply.old_cnt))

endmodule
