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
    output logic                   event_owed_o,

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
  // Let only RecDepth records into a queue as deep as its SRAM macros
  // Records queued beyond RecDepth would hold the walk's next unit lookup behind their
  // own lookups and slow the walk.
  localparam int unsigned RecQueueDepth = 64;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned Bursts = RecordsPerUnit / BurstBeats;
  localparam int unsigned BurstsWidth = $clog2(Bursts + 1);
  localparam int unsigned InflightWidth = $clog2(RecQueueDepth + 1) + 1;
  localparam int unsigned AnsDepth = 64;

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

  state_e                               state_q;
  logic           [     SetupWidth-1:0] setup_sent_q;
  logic           [     SetupWidth-1:0] setup_got_q;
  item_j_t        [    SbtSegments-1:0] sbt_j_q;
  item_j_t                              part_j_q;
  ppa_t                                 unit_ppa_q;
  logic           [   JrnlSeqWidth-1:0] unit_first_q;
  logic           [MountEpochWidth-1:0] unit_epoch_q;
  logic           [    BufferWidth-1:0] buffer_q;
  logic           [   JrnlSeqWidth-1:0] expected_q;
  logic                                 unit_padded_q;
  logic                                 walk_broken_q;
  logic           [   JrnlSeqWidth-1:0] end_seq_q;
  logic           [      BeatWidth-1:0] beat_q;

  logic                                 mine_done;
  logic                                 answer_pop;
  replay_answer_t                       answer_head;
  logic                                 answer_valid;
  logic                                 pipe_idle;
  logic                                 close_start;
  logic                                 close_scanned;
  logic           [  WriteSeqWidth-1:0] close_write_seq;
  logic                                 close_go;
  logic                                 close_done;

  assign mine_done = rd_done_valid_i && (rd_done_i.src == RdSrcMount) &&
                     rd_done_i.tag[MountTagReplayBit];

  // ---------------------------------------------------------------------------
  // Directory requests: setup, next unit and record lookups
  // ---------------------------------------------------------------------------

  dir_req_t      rec_dir_req;
  logic          rec_dir_want;
  logic          rec_dir_fire;
  logic          fsm_dir_want;
  logic          fsm_dir_fire;
  dir_req_t      fsm_dir_req;
  replay_owner_e fsm_dir_owner;
  logic          dir_idle;

  assign fsm_dir_want  = (state_q == StSetup) || ((state_q == StUnitNext) && !walk_broken_q);
  assign fsm_dir_owner = (state_q == StSetup) ? ReplayOwnSetup : ReplayOwnUnit;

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

  mw_jrnl_replay_dir #(
      .AnsDepth(AnsDepth)
  ) u_dir (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .walk_want_i    (fsm_dir_want),
      .walk_owner_i   (fsm_dir_owner),
      .walk_req_i     (fsm_dir_req),
      .walk_fire_o    (fsm_dir_fire),
      .rec_req_i      (rec_dir_req),
      .rec_want_i     (rec_dir_want),
      .rec_fire_o     (rec_dir_fire),
      .dir_req_o      (dir_req_o),
      .dir_req_valid_o(dir_req_valid_o),
      .dir_req_ready_i(dir_req_ready_i),
      .dir_rsp_i      (dir_rsp_i),
      .dir_rsp_valid_i(dir_rsp_valid_i),
      .answer_o       (answer_head),
      .answer_valid_o (answer_valid),
      .answer_pop_i   (answer_pop),
      .idle_o         (dir_idle)
  );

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

  logic  [AddrWidth-1:0] buffer_base_q;

  // Register the buffer base of the walk and the close
  // The register keeps cfg_i off their read addresses.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_base_q <= '0;
    end else begin
      buffer_base_q <= cfg_i.scratch_base + DirReplayOffset;
    end
  end

  assign buffer_addr = buffer_base_q + AddrWidth'({buffer_q, 12'h000});

  assign fsm_answer_pop = answer_valid &&
                          ((answer_head.owner == ReplayOwnSetup) ||
                           ((state_q == StUnitAnswer) && (answer_head.owner == ReplayOwnUnit)));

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
  logic [$clog2(RecQueueDepth+1)-1:0] rec_count;
  logic [            BurstsWidth-1:0] bursts_q;
  logic [          InflightWidth-1:0] inflight_q;
  logic                               ar_room;
  logic                               ar_fire;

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
      if (fsm_answer_pop && (answer_head.owner == ReplayOwnSetup)) begin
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

  // Report no end below Jo. A walk that stops there has replayed nothing, and
  // every label is at or above Jo.
  logic [JrnlSeqWidth-1:0] end_seq;

  assign end_seq = seq_reached(end_seq_q, ctx_i.oldest_label) ? end_seq_q : ctx_i.oldest_label;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_o <= 1'b0;
      end_o       <= '0;
      done_o      <= 1'b0;
    end else begin
      end_valid_o <= (state_q == StClose) && close_scanned;
      if ((state_q == StClose) && close_scanned) begin
        end_o.end_seq   <= end_seq;
        end_o.write_seq <= (close_write_seq > ctx_i.write_seq) ? close_write_seq : ctx_i.write_seq;
      end
      done_o <= (state_q == StFinish) && close_done;
    end
  end

  assign error_o = 1'b0;

  // ---------------------------------------------------------------------------
  // Record effects
  // ---------------------------------------------------------------------------

  logic                                        apply_idle;
  logic                                        rec_answer_pop;
  logic    [SbtSegments-1:0]                   sbt_found;
  logic    [SbtSegments-1:0][JrnlSeqWidth-1:0] sbt_label;
  sb_set_t                                     walk_set;
  logic                                        walk_set_valid;
  logic                                        walk_mask_valid;
  logic    [    SbWidth-1:0]                   walk_mask_sb;

  for (genvar i = 0; i < SbtSegments; i++) begin : g_sbt
    assign sbt_found[i] = sbt_j_q[i].found;
    assign sbt_label[i] = sbt_j_q[i].label;
  end

  mw_jrnl_replay_apply #(
      .RecDepth(RecQueueDepth)
  ) u_apply (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .idle_o          (apply_idle),
      .rec_push_i      (rec_push),
      .rec_i           (beat_record),
      .rec_count_o     (rec_count),
      .rec_full_o      (rec_full),
      .sbt_found_i     (sbt_found),
      .sbt_label_i     (sbt_label),
      .part_found_i    (part_j_q.found),
      .part_label_i    (part_j_q.label),
      .dir_req_o       (rec_dir_req),
      .dir_want_o      (rec_dir_want),
      .dir_fire_i      (rec_dir_fire),
      .answer_i        (answer_head.rsp),
      .answer_valid_i  (answer_valid && (answer_head.owner == ReplayOwnRecord)),
      .answer_pop_o    (rec_answer_pop),
      .upd_req_o       (upd_req_o),
      .upd_valid_o     (upd_valid_o),
      .upd_ready_i     (upd_ready_i),
      .upd_done_i      (upd_done_i),
      .upd_done_valid_i(upd_done_valid_i),
      .upd_idle_i      (upd_idle_i),
      .set_o           (walk_set),
      .set_valid_o     (walk_set_valid),
      .set_ready_i     (set_ready_i),
      .bbt_wr_o        (bbt_wr_o),
      .bbt_wr_valid_o  (bbt_wr_valid_o),
      .bbt_ready_i     (bbt_ready_i),
      .mask_req_valid_o(walk_mask_valid),
      .mask_req_sb_o   (walk_mask_sb),
      .mask_req_ready_i(mask_req_ready_i),
      .mask_rsp_valid_i(mask_rsp_valid_i),
      .mask_rsp_i      (mask_rsp_i),
      .wptr_valid_o    (wptr_valid_o),
      .wptr_part_o     (wptr_part_o),
      .wptr_o          (wptr_o)
  );

  assign answer_pop = rec_answer_pop || fsm_answer_pop;
  assign pipe_idle  = apply_idle && dir_idle;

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
      .buffer_base_i   (buffer_base_q),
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
      .event_owed_o    (event_owed_o),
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
  assign mask_req_sb_o    = close_mask_valid ? close_mask_sb : walk_mask_sb;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_rd_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `MW_ASSERT_HANDSHAKE(a_set_hs, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT_HANDSHAKE(a_mask_hs, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT(a_burst_okay, (r_valid_i && r_ready_o) |-> (r_i.resp == AxiRespOkay))
  `MW_ASSERT(a_burst_length, beat_fire |-> (r_i.last == (beat_q[$clog2(BurstBeats)-1:0] == '1)))
  `MW_ASSERT(a_beat_room, beat_fire |-> !rec_full && (inflight_q != '0))
  `MW_ASSERT(a_rec_credit, (InflightWidth'(rec_count) + inflight_q) <= InflightWidth'(RecDepth))
  `MW_ASSERT(
      a_ports_apart,
      !(walk_rd_valid && close_rd_valid) && !(walk_set_valid && close_set_valid) && !(walk_mask_valid && close_mask_valid))
  `MW_ASSERT_KNOWN(a_end_known, end_valid_o)
  `MW_ASSERT_KNOWN(a_done_known, done_o)
  `MW_COVER(c_gap_missing, (state_q == StUnitAnswer) && fsm_answer_pop && !answer_head.rsp.found)
  `MW_COVER(c_gap_epoch,
            (state_q == StUnitAnswer) && fsm_answer_pop && answer_head.rsp.found && epoch_newer(
            unit_epoch_q, answer_head.rsp.epoch))
  `MW_COVER(c_torn_unit, (state_q == StUnitWait) && mine_done && rd_done_i.err)

endmodule
