// Journal and format

module mw_jrnl
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic pwr_fail_i,

    // Format and mount
    input  logic format_start_i,
    input  logic mount_start_i,
    output logic format_done_o,
    output logic mount_done_o,
    output logic mount_error_o,
    output logic state_ready_o,

    // Appends
    input  jrec_t [NumJrnlSources-1:0] jrec_i,
    input  logic  [NumJrnlSources-1:0] jrec_valid_i,
    output logic  [NumJrnlSources-1:0] jrec_ready_o,
    output logic  [  JrnlSeqWidth-1:0] head_o,
    output logic  [  JrnlSeqWidth-1:0] durable_o,
    input  logic                       flush_i,
    output logic                       space_grant_o,

    // Update pipeline hold for checkpoint labels, and the superblock table
    // writes still owed for event records already appended, by source
    output logic                      upd_hold_o,
    input  logic                      upd_idle_i,
    input  logic [NumJrnlSources-1:0] event_owed_i,

    // Superblock table entries and write pointers for the checkpoint
    output logic                                info_req_valid_o,
    output logic      [SbWidth-1:0]             info_req_sb_o,
    input  logic                                info_req_ready_i,
    input  logic                                info_rsp_valid_i,
    input  sb_entry_t                           info_rsp_i,
    input  logic      [        1:0][LbaWidth:0] part_wptr_i,

    // Metadata stream
    output logic                     meta_block_valid_o,
    output logic       [SbWidth-1:0] meta_block_o,
    output logic                     meta_pad_hold_o,
    output meta_wr_t                 meta_wr_o,
    output logic                     meta_wr_valid_o,
    input  logic                     meta_wr_ready_i,
    input  meta_done_t               meta_done_i,
    input  logic                     meta_done_valid_i,

    // DRAM
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Map cache
    output logic      mapc_invalidate_o,
    output mapc_req_t mapc_req_o,
    output logic      mapc_valid_o,
    input  logic      mapc_ready_i,
    input  mapc_rsp_t mapc_rsp_i,
    input  logic      mapc_rsp_valid_i,

    // Superblock table and member masks
    output sb_set_t                  set_o,
    output logic                     set_valid_o,
    input  logic                     set_ready_i,
    output logic                     mask_req_valid_o,
    output logic    [   SbWidth-1:0] mask_req_sb_o,
    input  logic                     mask_req_ready_i,
    input  logic                     mask_rsp_valid_i,
    input  logic    [MaxMembers-1:0] mask_rsp_i,

    // Erases
    output erase_req_t  erase_o,
    output logic        erase_valid_o,
    input  logic        erase_ready_i,
    input  erase_done_t erase_done_i,
    input  logic        erase_done_valid_i,

    // Bad-block table
    output bbt_wr_t bbt_wr_o,
    output logic    bbt_wr_valid_o,
    input  logic    bbt_ready_i,

    // Power-fail flush
    input  logic                             spare_valid_i,
    input  logic      [         SbWidth-1:0] spare_sb_i,
    input  logic      [      MaxMembers-1:0] spare_mask_i,
    input  logic                             meta_ahead_valid_i,
    input  logic      [         SbWidth-1:0] meta_ahead_sb_i,
    input  logic      [   WriteSeqWidth-1:0] write_seq_i,
    output logic                             pf_active_o,
    output die_req_t                         pf_req_o,
    output logic      [         ChWidth-1:0] pf_req_ch_o,
    output logic                             pf_req_valid_o,
    input  logic                             pf_req_ready_i,
    input  logic      [ProgUnitIdxWidth-1:0] pf_unit_index_i,
    output die_unit_t                        pf_unit_o,

    // Mount reads, DRAM and table loads
    input  logic                         tables_ready_i,
    output rd_req_t                      mount_rd_o,
    output logic                         mount_rd_valid_o,
    input  logic                         mount_rd_ready_i,
    input  rd_done_t                     rd_done_i,
    input  logic                         rd_done_valid_i,
    output axi_req_t                     mount_axi_req_o,
    input  axi_rsp_t                     mount_axi_rsp_i,
    output logic                         wptr_valid_o,
    output logic                         wptr_part_o,
    output logic     [       LbaWidth:0] wptr_o,
    output logic                         seq_load_valid_o,
    output logic     [WriteSeqWidth-1:0] seq_load_o,
    output logic                         meta_restart_valid_o,
    output logic     [      SbWidth-1:0] meta_restart_sb_o,

    // Replay
    output logic                     replay_start_o,
    output mount_ctx_t               replay_ctx_o,
    input  logic                     replay_end_valid_i,
    input  mount_end_t               replay_end_i,
    output logic                     replay_live_o,
    input  logic                     replay_done_i,
    input  logic                     replay_error_i,
    input  dir_req_t                 dir_req_i,
    input  logic                     dir_req_valid_i,
    output logic                     dir_req_ready_o,
    output dir_rsp_t                 dir_rsp_o,
    output logic                     dir_rsp_valid_o,
    input  rd_req_t                  replay_rd_i,
    input  logic                     replay_rd_valid_i,
    output logic                     replay_rd_ready_o,
    input  axi_ax_t                  replay_ar_i,
    input  logic                     replay_ar_valid_i,
    output logic                     replay_ar_ready_o,
    output axi_r_t                   replay_r_o,
    output logic                     replay_r_valid_o,
    input  logic                     replay_r_ready_i,
    input  sb_set_t                  replay_set_i,
    input  logic                     replay_set_valid_i,
    output logic                     replay_set_ready_o,
    input  bbt_wr_t                  replay_bbt_i,
    input  logic                     replay_bbt_valid_i,
    output logic                     replay_bbt_ready_o,
    input  logic                     replay_mask_req_valid_i,
    input  logic       [SbWidth-1:0] replay_mask_req_sb_i,
    output logic                     replay_mask_req_ready_o,
    output logic                     replay_mask_rsp_valid_o,
    input  logic                     replay_wptr_valid_i,
    input  logic                     replay_wptr_part_i,
    input  logic       [ LbaWidth:0] replay_wptr_i
);

  `include "mw_assert.svh"

  localparam int unsigned RingUnits = 4;
  localparam int unsigned RingUnitWidth = 2;
  localparam int unsigned RecordsPerUnit = UnitBytes / 16;
  localparam int unsigned MaxUnitsOpen = 3;
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned JournalBurst = 16;
  localparam int unsigned MaxWrites = 16;

  logic [AddrWidth-1:0] ring_base;
  assign ring_base = cfg_i.scratch_base + ScratchJournalOffset;

  axi_req_t                       ring_axi_req;
  axi_rsp_t                       ring_axi_rsp;
  logic                           rec_push;
  logic     [   AxiDataWidth-1:0] rec_data;
  logic                           rec_beat;
  logic                           rec_room;
  logic     [ FifoCountWidth-1:0] rec_level;
  logic     [ FifoCountWidth-1:0] rec_count;
  meta_wr_t                       ring_meta;
  logic                           ring_meta_valid;
  logic                           ring_meta_ready;
  logic                           ring_done_valid;
  logic                           ckpt_quiet;
  logic                           ckpt_pad;
  logic                           log_short;
  logic                           log_quiet;

  // ---------------------------------------------------------------------------
  // Format, mount and ready state
  // ---------------------------------------------------------------------------

  logic                           fmt_busy;
  logic                           fmt_done;
  logic                           fmt_copy;
  logic                           fmt_copy_done;
  logic                           fmt_start;
  logic                           fmt_pending_q;
  logic                           ready_q;
  logic                           journal_idle;
  logic                           zero_idle;
  logic                           mount_busy;
  logic                           mount_done;
  logic                           mount_error;
  logic                           mount_invalidate;
  logic                           mount_restart;
  logic     [   JrnlSeqWidth-1:0] mount_seq;
  logic     [MountEpochWidth-1:0] mount_epoch;
  logic     [        SbWidth-1:0] mount_tail_sb;
  logic                           mount_hold;
  logic                           live_q;
  logic                           accepting;
  logic     [MountEpochWidth-1:0] epoch_q;
  logic                           epoch_pending_q;
  logic     [MountEpochWidth-1:0] epoch_prev_q;
  logic                           epoch_append;
  logic                           engine_idle;

  assign fmt_start = fmt_pending_q && journal_idle && ckpt_quiet && log_quiet && engine_idle && !fmt_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt_pending_q     <= 1'b0;
      ready_q           <= 1'b0;
      format_done_o     <= 1'b0;
      mount_done_o      <= 1'b0;
      mount_error_o     <= 1'b0;
      mapc_invalidate_o <= 1'b0;
      live_q            <= 1'b0;
    end else begin
      format_done_o     <= fmt_done;
      mapc_invalidate_o <= fmt_start || mount_invalidate;
      if (format_start_i && !fmt_busy) begin
        fmt_pending_q <= 1'b1;
      end else if (fmt_start) begin
        fmt_pending_q <= 1'b0;
      end
      if (fmt_start) begin
        ready_q       <= 1'b0;
        mount_error_o <= 1'b0;
      end else if (fmt_done || (mount_done && !mount_error)) begin
        ready_q <= 1'b1;
      end

      mount_done_o <= mount_done;
      if (mount_done) begin
        mount_error_o <= mount_error;
      end

      // Take appends from the journal restart of a mount until it ends
      if (mount_restart) begin
        live_q <= 1'b1;
      end else if (mount_done) begin
        live_q <= 1'b0;
      end
    end
  end

  assign state_ready_o = ready_q;
  assign accepting = ready_q || (live_q && !mount_hold);

  // Mount epoch of the metadata units, and the EPOCH record that opens it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q         <= '0;
      epoch_prev_q    <= '0;
      epoch_pending_q <= 1'b0;
    end else if (fmt_start) begin
      epoch_q         <= '0;
      epoch_pending_q <= 1'b0;
    end else if (mount_restart) begin
      epoch_prev_q    <= epoch_q;
      epoch_q         <= mount_epoch;
      epoch_pending_q <= 1'b1;
    end else if (epoch_append) begin
      epoch_pending_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Appends, ring units, ring writes and power-fail flush
  // ---------------------------------------------------------------------------

  logic [JrnlSeqWidth-1:0] head_q;
  logic [JrnlSeqWidth-1:0] durable_q;
  logic [JrnlSeqWidth-1:0] sealed_q;
  logic [NumJrnlSources-1:0] append_ready;
  logic [NumJrnlSources-1:0] event_gate;
  logic event_hold;
  logic meta_load;
  logic pf_active;
  logic zero_valid;
  logic [AddrWidth-1:0] zero_addr;
  logic [8:0] zero_beats;
  logic [AxiStrbWidth-1:0] zero_first_strb;
  logic [AxiStrbWidth-1:0] zero_last_strb;
  logic zero_take;
  die_req_t pf_req;
  die_unit_t pf_unit;
  logic pf_target_valid;
  logic [SbWidth-1:0] pf_target_sb;
  logic [MaxMembers-1:0] pf_target_mask;

  mw_jrnl_append #(
      .RingUnits     (RingUnits),
      .RingUnitWidth (RingUnitWidth),
      .RecordsPerUnit(RecordsPerUnit),
      .MaxUnitsOpen  (MaxUnitsOpen),
      .FifoDepth     (FifoDepth),
      .JournalBurst  (JournalBurst),
      .MaxWrites     (MaxWrites)
  ) u_append (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .pad_timeout_i    (cfg_i.pad_timeout),
      .ring_base_i      (ring_base),
      .fmt_busy_i       (fmt_busy),
      .restart_i        (fmt_start || mount_restart),
      .restart_seq_i    (fmt_start ? '0 : mount_seq),
      .accepting_i      (accepting),
      .jrec_i           (jrec_i),
      .jrec_valid_i     (jrec_valid_i & ~event_gate),
      .jrec_ready_o     (append_ready),
      .space_grant_o    (space_grant_o),
      .flush_i          (flush_i),
      .ckpt_pad_i       (ckpt_pad),
      .pad_hold_i       (log_short),
      .epoch_pending_i  (epoch_pending_q),
      .epoch_map_idx_i  (MapIdxWidth'({epoch_prev_q, epoch_q})),
      .epoch_append_o   (epoch_append),
      .head_o           (head_q),
      .durable_o        (durable_q),
      .sealed_o         (sealed_q),
      .journal_idle_o   (journal_idle),
      .zero_valid_i     (zero_valid),
      .zero_addr_i      (zero_addr),
      .zero_beats_i     (zero_beats),
      .zero_first_strb_i(zero_first_strb),
      .zero_last_strb_i (zero_last_strb),
      .zero_take_o      (zero_take),
      .zero_idle_o      (zero_idle),
      .meta_load_o      (meta_load),
      .meta_o           (ring_meta),
      .meta_valid_o     (ring_meta_valid),
      .meta_ready_i     (ring_meta_ready),
      .meta_done_valid_i(ring_done_valid),
      .meta_done_i      (meta_done_i),
      .axi_req_o        (ring_axi_req),
      .axi_rsp_i        (ring_axi_rsp),
      .rec_push_o       (rec_push),
      .rec_data_o       (rec_data),
      .rec_beat_o       (rec_beat),
      .rec_room_i       (rec_room),
      .rec_level_i      (rec_level),
      .rec_count_i      (rec_count),
      .pwr_fail_i       (pwr_fail_i),
      .pf_active_o      (pf_active),
      .spare_valid_i    (pf_target_valid),
      .spare_sb_i       (pf_target_sb),
      .spare_mask_i     (pf_target_mask),
      .write_seq_i      (write_seq_i),
      .pf_req_o         (pf_req),
      .pf_req_ch_o      (pf_req_ch_o),
      .pf_req_valid_o   (pf_req_valid_o),
      .pf_req_ready_i   (pf_req_ready_i),
      .pf_unit_index_i  (pf_unit_index_i),
      .pf_unit_o        (pf_unit)
  );

  assign pf_active_o = pf_active;

  // Take no superblock event record while the checkpoint holds events
  assign event_gate = event_hold ? ~(NumJrnlSources'(1) << JrnlSrcUpd) : '0;
  assign jrec_ready_o = append_ready & ~event_gate;

  assign head_o = head_q;
  assign durable_o = durable_q;

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------


  meta_wr_t                 ckpt_meta_wr;
  sb_set_t                  fmt_set;
  logic                     fmt_set_valid;
  sb_set_t                  mount_set;
  logic                     mount_set_valid;
  logic                     mount_mask_req_valid;
  logic     [  SbWidth-1:0] mount_mask_req_sb;
  logic                     mount_mask_req_ready;
  logic                     mount_mask_rsp_valid;
  bbt_wr_t                  mount_bbt;
  logic                     mount_bbt_valid;
  logic     [  SbWidth-1:0] fmt_erase_sb;
  logic                     fmt_erase_mark;
  logic     [          1:0] fmt_erase_ctx;
  logic                     fmt_erase_valid;
  logic                     fmt_done_ready;
  logic     [  SbWidth-1:0] mount_erase_sb;
  logic                     mount_erase_valid;
  logic                     engine_ready;
  logic     [  SbWidth-1:0] engine_done_sb;
  logic     [          1:0] engine_done_ctx;
  logic     [MemberWidth:0] engine_done_members;
  logic                     engine_done_failed;
  logic                     engine_done_valid;
  logic                     engine_done;
  bbt_wr_t                  engine_bbt;
  logic                     engine_bbt_valid;
  logic                     mount_bbt_owns;

  mw_jrnl_fmt u_fmt (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .start_i             (fmt_start),
      .busy_o              (fmt_busy),
      .done_o              (fmt_done),
      .copy_o              (fmt_copy),
      .copy_done_i         (fmt_copy_done),
      .copy_stop_i         (mount_start_i),
      .zero_valid_o        (zero_valid),
      .zero_addr_o         (zero_addr),
      .zero_beats_o        (zero_beats),
      .zero_first_strb_o   (zero_first_strb),
      .zero_last_strb_o    (zero_last_strb),
      .zero_ready_i        (zero_take),
      .zero_idle_i         (zero_idle),
      .erase_sb_o          (fmt_erase_sb),
      .erase_mark_o        (fmt_erase_mark),
      .erase_ctx_o         (fmt_erase_ctx),
      .erase_valid_o       (fmt_erase_valid),
      .erase_ready_i       (engine_ready && fmt_busy),
      .erase_idle_i        (engine_idle),
      .erase_done_sb_i     (engine_done_sb),
      .erase_done_ctx_i    (engine_done_ctx),
      .erase_done_members_i(engine_done_members),
      .erase_done_failed_i (engine_done_failed),
      .erase_done_valid_i  (engine_done_valid && fmt_busy),
      .erase_done_ready_o  (fmt_done_ready),
      .set_o               (fmt_set),
      .set_valid_o         (fmt_set_valid),
      .set_ready_i         (set_ready_i && !mount_busy)
  );

  // ---------------------------------------------------------------------------
  // Checkpoint, metadata log and erase engine
  // ---------------------------------------------------------------------------

  logic               ckpt_enable;
  logic [       23:0] mount_resume;
  logic               mount_group_valid;
  logic [SbWidth-1:0] mount_group_end;
  logic [       23:0] mount_group_count;
  logic               log_room;
  logic [       23:0] round_items;

  // Run the checkpoint and the short state from the restart of a mount. The
  // close and the collection before READY append records like host updates,
  // and without the short state their journal units would go out one program
  // each and eat the room that the hold counted.
  logic               mount_alone;

  assign mount_alone = mount_busy && !mount_hold && !live_q;
  assign ckpt_enable = (ready_q || live_q || mount_hold || fmt_copy) && !fmt_busy && !fmt_pending_q && !pf_active;

  mw_jrnl_meta #(
      .LaneDepth(FifoDepth)
  ) u_meta (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .ckpt_enable_i         (ckpt_enable),
      .restart_i             (fmt_start || mount_restart),
      .restart_tables_i      (fmt_start),
      .restart_skip_i        (mount_resume),
      .tables_i              (fmt_copy),
      .tables_done_o         (fmt_copy_done),
      .clear_i               (fmt_start || (mount_start_i && !ready_q)),
      .tail_load_i           (mount_restart),
      .tail_sb_i             (mount_tail_sb),
      .restart_sb_i          (meta_restart_sb_o),
      .group_push_i          (mount_group_valid),
      .group_end_i           (mount_group_end),
      .group_count_i         (mount_group_count),
      .hold_i                (mount_hold),
      .live_i                (accepting),
      .log_room_o            (log_room),
      .round_items_o         (round_items),
      .fmt_busy_i            (fmt_busy),
      .mount_busy_i          (mount_alone),
      .unit_sent_i           (meta_load),
      .head_i                (head_q),
      .durable_i             (durable_q),
      .sealed_i              (sealed_q),
      .ckpt_quiet_o          (ckpt_quiet),
      .ckpt_pad_o            (ckpt_pad),
      .log_short_o           (log_short),
      .meta_pad_hold_o       (meta_pad_hold_o),
      .log_quiet_o           (log_quiet),
      .upd_hold_o            (upd_hold_o),
      .upd_idle_i            (upd_idle_i),
      .event_hold_o          (event_hold),
      .event_owed_i          (|event_owed_i),
      .pf_active_i           (pf_active),
      .mapc_req_o            (mapc_req_o),
      .mapc_valid_o          (mapc_valid_o),
      .mapc_ready_i          (mapc_ready_i),
      .mapc_rsp_i            (mapc_rsp_i),
      .mapc_rsp_valid_i      (mapc_rsp_valid_i),
      .info_req_valid_o      (info_req_valid_o),
      .info_req_sb_o         (info_req_sb_o),
      .info_req_ready_i      (info_req_ready_i),
      .info_rsp_valid_i      (info_rsp_valid_i),
      .info_rsp_i            (info_rsp_i),
      .part_wptr_i           (part_wptr_i),
      .ring_axi_req_i        (ring_axi_req),
      .ring_axi_rsp_o        (ring_axi_rsp),
      .rec_push_i            (rec_push),
      .rec_data_i            (rec_data),
      .rec_beat_i            (rec_beat),
      .rec_room_o            (rec_room),
      .rec_level_o           (rec_level),
      .rec_count_o           (rec_count),
      .axi_req_o             (axi_req_o),
      .axi_rsp_i             (axi_rsp_i),
      .ring_meta_i           (ring_meta),
      .ring_meta_valid_i     (ring_meta_valid),
      .ring_meta_ready_o     (ring_meta_ready),
      .ring_done_valid_o     (ring_done_valid),
      .meta_wr_o             (ckpt_meta_wr),
      .meta_wr_valid_o       (meta_wr_valid_o),
      .meta_wr_ready_i       (meta_wr_ready_i),
      .meta_done_i           (meta_done_i),
      .meta_done_valid_i     (meta_done_valid_i),
      .meta_block_valid_o    (meta_block_valid_o),
      .meta_block_o          (meta_block_o),
      .spare_valid_i         (spare_valid_i),
      .spare_sb_i            (spare_sb_i),
      .spare_mask_i          (spare_mask_i),
      .ahead_valid_i         (meta_ahead_valid_i),
      .ahead_sb_i            (meta_ahead_sb_i),
      .pf_valid_o            (pf_target_valid),
      .pf_sb_o               (pf_target_sb),
      .pf_mask_o             (pf_target_mask),
      .fmt_erase_sb_i        (fmt_erase_sb),
      .fmt_erase_mark_i      (fmt_erase_mark),
      .fmt_erase_ctx_i       (fmt_erase_ctx),
      .fmt_erase_valid_i     (fmt_erase_valid),
      .fmt_done_ready_i      (fmt_done_ready),
      .mount_erase_sb_i      (mount_erase_sb),
      .mount_erase_valid_i   (mount_erase_valid),
      .engine_ready_o        (engine_ready),
      .engine_idle_o         (engine_idle),
      .done_sb_o             (engine_done_sb),
      .done_ctx_o            (engine_done_ctx),
      .done_members_o        (engine_done_members),
      .done_failed_o         (engine_done_failed),
      .done_valid_o          (engine_done_valid),
      .done_o                (engine_done),
      .mount_mask_req_valid_i(mount_mask_req_valid),
      .mount_mask_req_sb_i   (mount_mask_req_sb),
      .mount_mask_req_ready_o(mount_mask_req_ready),
      .mount_mask_rsp_valid_o(mount_mask_rsp_valid),
      .mask_req_valid_o      (mask_req_valid_o),
      .mask_req_sb_o         (mask_req_sb_o),
      .mask_req_ready_i      (mask_req_ready_i),
      .mask_rsp_valid_i      (mask_rsp_valid_i),
      .mask_rsp_i            (mask_rsp_i),
      .erase_o               (erase_o),
      .erase_valid_o         (erase_valid_o),
      .erase_ready_i         (erase_ready_i),
      .erase_done_i          (erase_done_i),
      .erase_done_valid_i    (erase_done_valid_i),
      .bbt_wr_o              (engine_bbt),
      .bbt_wr_valid_o        (engine_bbt_valid),
      .bbt_ready_i           (bbt_ready_i && !mount_bbt_owns)
  );

  assign mount_bbt_owns = mount_busy && !engine_bbt_valid;
  assign bbt_wr_o = mount_bbt_owns ? mount_bbt : engine_bbt;
  assign bbt_wr_valid_o = mount_bbt_owns ? mount_bbt_valid : engine_bbt_valid;

  assign set_o = mount_busy ? mount_set : fmt_set;
  assign set_valid_o = mount_busy ? mount_set_valid : fmt_set_valid;

  // Stamp the epoch on every metadata unit
  always_comb begin
    meta_wr_o                    = ckpt_meta_wr;
    meta_wr_o.oob.epoch          = epoch_q[7:0];
    meta_wr_o.oob.aux[15:8]      = epoch_q[15:8];
    pf_req_o                     = pf_req;
    pf_req_o.first.oob.epoch     = epoch_q[7:0];
    pf_req_o.first.oob.aux[15:8] = epoch_q[15:8];
    pf_unit_o                    = pf_unit;
    pf_unit_o.oob.epoch          = epoch_q[7:0];
    pf_unit_o.oob.aux[15:8]      = epoch_q[15:8];
  end

  // ---------------------------------------------------------------------------
  // Mount
  // ---------------------------------------------------------------------------

  // Mount reads to the die scheduler
  // A two-entry queue with a registered head sits between the mount and the shared
  // read port, so the port sees the mount's reads and ready from flops and still
  // takes one read a cycle.
  rd_req_t mount_rd;
  rd_req_t mount_rd_head;
  logic    mount_rd_valid;
  logic    mount_rd_empty;
  logic    mount_rd_full;
  logic    mount_rd_push;
  logic    mount_rd_pop;
  logic [1:0] unused_mount_rd_count;

  assign mount_rd_push = mount_rd_valid && !mount_rd_full;
  assign mount_rd_pop = mount_rd_valid_o && mount_rd_ready_i;
  assign mount_rd_o = mount_rd_head;
  assign mount_rd_valid_o = !mount_rd_empty;

  mw_fifo #(
      .T           (rd_req_t),
      .Depth       (2),
      .HeadRegister(1'b1)
  ) u_mount_rd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (mount_rd_push),
      .data_i (mount_rd),
      .pop_i  (mount_rd_pop),
      .data_o (mount_rd_head),
      .empty_o(mount_rd_empty),
      .full_o (mount_rd_full),
      .count_o(unused_mount_rd_count)
  );

  mw_jrnl_mount u_mount (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_i                  (cfg_i),
      .start_i                (mount_start_i),
      .ready_i                (ready_q),
      .tables_ready_i         (tables_ready_i),
      .busy_o                 (mount_busy),
      .done_o                 (mount_done),
      .error_o                (mount_error),
      .mapc_invalidate_o      (mount_invalidate),
      .restart_o              (mount_restart),
      .restart_seq_o          (mount_seq),
      .restart_epoch_o        (mount_epoch),
      .restart_write_seq_o    (seq_load_o),
      .restart_meta_sb_o      (meta_restart_sb_o),
      .restart_tail_sb_o      (mount_tail_sb),
      .restart_resume_o       (mount_resume),
      .group_valid_o          (mount_group_valid),
      .group_end_o            (mount_group_end),
      .group_count_o          (mount_group_count),
      .round_items_i          (round_items),
      .hold_o                 (mount_hold),
      .log_room_i             (log_room),
      .rd_req_o               (mount_rd),
      .rd_valid_o             (mount_rd_valid),
      .rd_ready_i             (!mount_rd_full),
      .rd_done_i              (rd_done_i),
      .rd_done_valid_i        (rd_done_valid_i),
      .axi_req_o              (mount_axi_req_o),
      .axi_rsp_i              (mount_axi_rsp_i),
      .set_o                  (mount_set),
      .set_valid_o            (mount_set_valid),
      .set_ready_i            (set_ready_i && mount_busy),
      .bbt_wr_o               (mount_bbt),
      .bbt_wr_valid_o         (mount_bbt_valid),
      .bbt_ready_i            (bbt_ready_i && mount_bbt_owns),
      .mask_req_valid_o       (mount_mask_req_valid),
      .mask_req_sb_o          (mount_mask_req_sb),
      .mask_req_ready_i       (mount_mask_req_ready),
      .mask_rsp_valid_i       (mount_mask_rsp_valid),
      .erase_sb_o             (mount_erase_sb),
      .erase_valid_o          (mount_erase_valid),
      .erase_ready_i          (engine_ready && mount_busy),
      .erase_done_i           (engine_done && mount_busy && (engine_done_ctx == 2'b01)),
      .wptr_valid_o           (wptr_valid_o),
      .wptr_part_o            (wptr_part_o),
      .wptr_o                 (wptr_o),
      .replay_start_o         (replay_start_o),
      .replay_ctx_o           (replay_ctx_o),
      .replay_end_valid_i     (replay_end_valid_i),
      .replay_end_i           (replay_end_i),
      .replay_live_o          (replay_live_o),
      .replay_done_i          (replay_done_i),
      .replay_error_i         (replay_error_i),
      .dir_req_i              (dir_req_i),
      .dir_req_valid_i        (dir_req_valid_i),
      .dir_req_ready_o        (dir_req_ready_o),
      .dir_rsp_o              (dir_rsp_o),
      .dir_rsp_valid_o        (dir_rsp_valid_o),
      .replay_rd_i            (replay_rd_i),
      .replay_rd_valid_i      (replay_rd_valid_i),
      .replay_rd_ready_o      (replay_rd_ready_o),
      .replay_ar_i            (replay_ar_i),
      .replay_ar_valid_i      (replay_ar_valid_i),
      .replay_ar_ready_o      (replay_ar_ready_o),
      .replay_r_o             (replay_r_o),
      .replay_r_valid_o       (replay_r_valid_o),
      .replay_r_ready_i       (replay_r_ready_i),
      .replay_set_i           (replay_set_i),
      .replay_set_valid_i     (replay_set_valid_i),
      .replay_set_ready_o     (replay_set_ready_o),
      .replay_bbt_i           (replay_bbt_i),
      .replay_bbt_valid_i     (replay_bbt_valid_i),
      .replay_bbt_ready_o     (replay_bbt_ready_o),
      .replay_mask_req_valid_i(replay_mask_req_valid_i),
      .replay_mask_req_sb_i   (replay_mask_req_sb_i),
      .replay_mask_req_ready_o(replay_mask_req_ready_o),
      .replay_mask_rsp_valid_o(replay_mask_rsp_valid_o),
      .replay_wptr_valid_i    (replay_wptr_valid_i),
      .replay_wptr_part_i     (replay_wptr_part_i),
      .replay_wptr_i          (replay_wptr_i)
  );

  assign seq_load_valid_o = mount_restart;
  assign meta_restart_valid_o = mount_restart;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, meta_done_i.ppa, ring_axi_rsp.ar_ready, ring_axi_rsp.r, ring_axi_rsp.r_valid,
                           ring_axi_rsp.b.resp, ring_axi_rsp.b.id[AxiIdWidth-1:RingUnitWidth],
                           meta_done_i.tag[OpTagWidth-1:RingUnitWidth]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // A source withdraws its record when the power-fail state starts, because
  // the journal appends nothing from then on, so the check ends there
  logic jrec_check_on;
  assign jrec_check_on = rst_ni && !pf_active;

  for (genvar s = 0; s < NumJrnlSources; s++) begin : g_src_assert
    `MW_ASSERT_HANDSHAKE(a_jrec_handshake, jrec_valid_i[s], jrec_ready_o[s], jrec_i[s], clk_i,
                         jrec_check_on)
  end

  `MW_ASSERT_HANDSHAKE(a_meta_handshake, ring_meta_valid, ring_meta_ready, ring_meta)
  `MW_ASSERT(a_one_grant, $onehot0(jrec_ready_o))
  `MW_ASSERT(a_epoch_alone, !(epoch_append && (jrec_ready_o != '0)))

endmodule
