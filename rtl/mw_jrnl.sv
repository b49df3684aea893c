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

    // Update pipeline hold for checkpoint labels
    output logic upd_hold_o,
    input  logic upd_idle_i,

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
  localparam int unsigned FillWidth = $clog2(RecordsPerUnit + 1);
  localparam int unsigned MaxUnitsOpen = 3;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned JournalBurst = 16;
  localparam int unsigned MaxWrites = 16;

  logic [AddrWidth-1:0] ring_base;
  assign ring_base = cfg_i.scratch_base + ScratchJournalOffset;

  axi_req_t                       ring_axi_req;
  axi_rsp_t                       ring_axi_rsp;
  meta_wr_t                       ring_meta;
  logic                           ring_meta_valid;
  logic                           ring_meta_ready;
  logic                           ring_done_valid;
  logic                           ckpt_quiet;
  logic                           ckpt_pad;
  logic                           log_quiet;

  // ---------------------------------------------------------------------------
  // Format, mount and ready state
  // ---------------------------------------------------------------------------

  logic                           fmt_busy;
  logic                           fmt_done;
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
  assign accepting = ready_q || live_q;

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
  // Appends, ring units and ring writes
  // ---------------------------------------------------------------------------

  logic [JrnlSeqWidth-1:0] head_q;
  logic [JrnlSeqWidth-1:0] durable_q;
  logic open_valid_q;
  logic [FillWidth-1:0] fill_q;
  logic padding_q;
  logic [1:0] grant;
  logic append;
  logic [2:0] used_units;
  logic [RingUnitWidth-1:0] tail_q;
  logic [JrnlSeqWidth-1:0] unit_first_q[RingUnits];
  logic meta_load;
  logic ring_idle;
  logic pf_active;
  logic space_pad_ok;
  logic [NumJrnlSources-1:0] source_valid;
  logic zero_valid;
  logic [AddrWidth-1:0] zero_addr;
  logic [8:0] zero_beats;
  logic [AxiStrbWidth-1:0] zero_first_strb;
  logic [AxiStrbWidth-1:0] zero_last_strb;
  logic zero_take;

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
      .pad_timeout_i    (cfg_i.pad_timeout),
      .ring_base_i      (ring_base),
      .fmt_busy_i       (fmt_busy),
      .restart_i        (fmt_start || mount_restart),
      .restart_seq_i    (fmt_start ? '0 : mount_seq),
      .accepting_i      (accepting),
      .pf_active_i      (pf_active),
      .jrec_i           (jrec_i),
      .source_valid_i   (source_valid),
      .jrec_ready_o     (jrec_ready_o),
      .flush_i          (flush_i),
      .ckpt_pad_i       (ckpt_pad),
      .space_pad_ok_i   (space_pad_ok),
      .epoch_pending_i  (epoch_pending_q),
      .epoch_map_idx_i  (MapIdxWidth'({epoch_prev_q, epoch_q})),
      .epoch_append_o   (epoch_append),
      .head_o           (head_q),
      .durable_o        (durable_q),
      .append_o         (append),
      .grant_o          (grant),
      .open_valid_o     (open_valid_q),
      .padding_o        (padding_q),
      .fill_o           (fill_q),
      .used_units_o     (used_units),
      .tail_o           (tail_q),
      .unit_first_o     (unit_first_q),
      .journal_idle_o   (journal_idle),
      .ring_idle_o      (ring_idle),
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
      .axi_rsp_i        (ring_axi_rsp)
  );

  assign head_o = head_q;
  assign durable_o = durable_q;

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------


  meta_wr_t                  ckpt_meta_wr;
  die_req_t                  pf_req;
  die_unit_t                 pf_unit;
  sb_set_t                   fmt_set;
  logic                      fmt_set_valid;
  sb_set_t                   mount_set;
  logic                      mount_set_valid;
  logic                      mount_mask_req_valid;
  logic      [  SbWidth-1:0] mount_mask_req_sb;
  logic                      mount_mask_req_ready;
  logic                      mount_mask_rsp_valid;
  bbt_wr_t                   mount_bbt;
  logic                      mount_bbt_valid;
  logic                      ckpt_mask_req_valid;
  logic      [  SbWidth-1:0] ckpt_mask_req_sb;
  logic                      ckpt_mask_req_ready;
  logic                      ckpt_mask_rsp_valid;
  logic      [  SbWidth-1:0] fmt_erase_sb;
  logic                      fmt_erase_mark;
  logic      [          1:0] fmt_erase_ctx;
  logic                      fmt_erase_valid;
  logic                      fmt_done_ready;
  logic      [  SbWidth-1:0] mount_erase_sb;
  logic                      mount_erase_valid;
  logic      [  SbWidth-1:0] log_erase_sb;
  logic                      log_erase_valid;
  logic      [  SbWidth-1:0] engine_sb;
  logic                      engine_mark;
  logic      [          1:0] engine_ctx;
  logic                      engine_valid;
  logic                      engine_ready;
  logic      [  SbWidth-1:0] engine_done_sb;
  logic      [          1:0] engine_done_ctx;
  logic      [MemberWidth:0] engine_done_members;
  logic                      engine_done_failed;
  logic                      engine_done_valid;
  logic                      engine_done_ready;
  logic                      engine_done;
  logic                      ext_mask_req_valid;
  logic      [  SbWidth-1:0] ext_mask_req_sb;
  logic                      ext_mask_req_ready;
  logic                      ext_mask_rsp_valid;
  bbt_wr_t                   engine_bbt;
  logic                      engine_bbt_valid;
  logic                      mount_bbt_owns;

  mw_jrnl_fmt u_fmt (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .start_i             (fmt_start),
      .busy_o              (fmt_busy),
      .done_o              (fmt_done),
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
  // Journal space and power-fail flush
  // ---------------------------------------------------------------------------

  mw_jrnl_space #(
      .RecordsPerUnit(RecordsPerUnit),
      .MaxUnitsOpen  (MaxUnitsOpen)
  ) u_space (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .accept_i    (accepting && !fmt_busy && !pf_active),
      .open_valid_i(open_valid_q),
      .padding_i   (padding_q),
      .fill_i      (fill_q),
      .used_units_i(used_units),
      .valid_i     (jrec_valid_i),
      .valid_o     (source_valid),
      .upd_append_i(append && !epoch_pending_q && (grant == 2'(JrnlSrcUpd))),
      .pad_ok_o    (space_pad_ok),
      .grant_o     (space_grant_o)
  );

  logic [2:0] ring_units;
  logic unused_pf_done;

  assign ring_units = used_units - 3'(open_valid_q);

  mw_jrnl_pf #(
      .RingUnits(RingUnits)
  ) u_pf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .pwr_fail_i   (pwr_fail_i),
      .active_o     (pf_active),
      .done_o       (unused_pf_done),
      .ring_base_i  (ring_base),
      .ring_idle_i  (ring_idle),
      .ring_tail_i  (tail_q),
      .ring_units_i (ring_units),
      .unit_first_i (unit_first_q),
      .spare_valid_i(spare_valid_i),
      .spare_sb_i   (spare_sb_i),
      .spare_mask_i (spare_mask_i),
      .write_seq_i  (write_seq_i),
      .req_o        (pf_req),
      .req_ch_o     (pf_req_ch_o),
      .req_valid_o  (pf_req_valid_o),
      .req_ready_i  (pf_req_ready_i),
      .unit_index_i (pf_unit_index_i),
      .unit_o       (pf_unit)
  );

  assign pf_active_o = pf_active;

  // ---------------------------------------------------------------------------
  // Checkpoint and metadata log
  // ---------------------------------------------------------------------------

  logic [23:0] items_started;
  logic [23:0] items_done;
  logic [23:0] round_items;
  logic        log_eager;
  logic        log_short;

  mw_jrnl_ckpt u_ckpt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .enable_i         (ready_q && !fmt_busy && !fmt_pending_q && !pf_active),
      .restart_i        (fmt_start || mount_restart),
      .unit_sent_i      (meta_load),
      .eager_i          (log_eager),
      .short_i          (log_short),
      .head_i           (head_q),
      .durable_i        (durable_q),
      .quiet_o          (ckpt_quiet),
      .pad_o            (ckpt_pad),
      .items_started_o  (items_started),
      .items_done_o     (items_done),
      .round_items_o    (round_items),
      .upd_hold_o       (upd_hold_o),
      .upd_idle_i       (upd_idle_i),
      .mapc_req_o       (mapc_req_o),
      .mapc_valid_o     (mapc_valid_o),
      .mapc_ready_i     (mapc_ready_i),
      .mapc_rsp_i       (mapc_rsp_i),
      .mapc_rsp_valid_i (mapc_rsp_valid_i),
      .info_req_valid_o (info_req_valid_o),
      .info_req_sb_o    (info_req_sb_o),
      .info_req_ready_i (info_req_ready_i),
      .info_rsp_valid_i (info_rsp_valid_i),
      .info_rsp_i       (info_rsp_i),
      .part_wptr_i      (part_wptr_i),
      .mask_req_valid_o (ckpt_mask_req_valid),
      .mask_req_sb_o    (ckpt_mask_req_sb),
      .mask_req_ready_i (ckpt_mask_req_ready),
      .mask_rsp_valid_i (ckpt_mask_rsp_valid),
      .mask_rsp_i       (mask_rsp_i),
      .ring_axi_req_i   (ring_axi_req),
      .ring_axi_rsp_o   (ring_axi_rsp),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .ring_meta_i      (ring_meta),
      .ring_meta_valid_i(ring_meta_valid),
      .ring_meta_ready_o(ring_meta_ready),
      .ring_done_valid_o(ring_done_valid),
      .meta_wr_o        (ckpt_meta_wr),
      .meta_wr_valid_o  (meta_wr_valid_o),
      .meta_wr_ready_i  (meta_wr_ready_i),
      .meta_done_i      (meta_done_i),
      .meta_done_valid_i(meta_done_valid_i)
  );

  mw_jrnl_log u_log (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .restart_i           (fmt_start || mount_restart),
      .clear_i             (fmt_start || (mount_start_i && !ready_q)),
      .tail_load_i         (mount_restart),
      .tail_sb_i           (mount_tail_sb),
      .restart_sb_i        (meta_restart_sb_o),
      .fmt_busy_i          (fmt_busy || mount_busy),
      .meta_fire_i         (meta_wr_valid_o && meta_wr_ready_i),
      .meta_tag_i          (meta_wr_o.tag),
      .meta_done_i         (meta_done_i),
      .meta_done_valid_i   (meta_done_valid_i),
      .items_started_i     (items_started),
      .items_done_i        (items_done),
      .round_items_i       (round_items),
      .eager_o             (log_eager),
      .short_o             (log_short),
      .quiet_o             (log_quiet),
      .meta_block_valid_o  (meta_block_valid_o),
      .meta_block_o        (meta_block_o),
      .erase_sb_o          (log_erase_sb),
      .erase_valid_o       (log_erase_valid),
      .erase_ready_i       (engine_ready && !fmt_busy && !mount_busy),
      .erase_done_sb_i     (engine_done_sb),
      .erase_done_meta_i   (!engine_done_ctx[1]),
      .erase_done_members_i(engine_done_members),
      .erase_done_i        (engine_done)
  );

  // ---------------------------------------------------------------------------
  // Erase engine shared by format, mount and log
  // ---------------------------------------------------------------------------

  // Format and mount run alone, and the log waits for both. The mask port
  // serves the mount's replay lookups during a mount and the checkpoint's
  // otherwise.
  always_comb begin
    engine_sb    = log_erase_sb;
    engine_mark  = 1'b1;
    engine_ctx   = 2'b00;
    engine_valid = log_erase_valid && !fmt_busy && !mount_busy;
    if (fmt_busy) begin
      engine_sb    = fmt_erase_sb;
      engine_mark  = fmt_erase_mark;
      engine_ctx   = fmt_erase_ctx;
      engine_valid = fmt_erase_valid;
    end else if (mount_busy) begin
      engine_sb    = mount_erase_sb;
      engine_ctx   = 2'b01;
      engine_valid = mount_erase_valid;
    end
  end

  assign engine_done_ready = !fmt_busy || fmt_done_ready;
  assign engine_done = engine_done_valid && engine_done_ready;

  assign ext_mask_req_valid = mount_busy ? mount_mask_req_valid : ckpt_mask_req_valid;
  assign ext_mask_req_sb = mount_busy ? mount_mask_req_sb : ckpt_mask_req_sb;
  assign mount_mask_req_ready = mount_busy && ext_mask_req_ready;
  assign mount_mask_rsp_valid = mount_busy && ext_mask_rsp_valid;
  assign ckpt_mask_req_ready = !mount_busy && ext_mask_req_ready;
  assign ckpt_mask_rsp_valid = !mount_busy && ext_mask_rsp_valid;

  mw_jrnl_erase u_erase (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_sb_i            (engine_sb),
      .req_mark_i          (engine_mark),
      .req_ctx_i           (engine_ctx),
      .req_valid_i         (engine_valid),
      .req_ready_o         (engine_ready),
      .done_sb_o           (engine_done_sb),
      .done_ctx_o          (engine_done_ctx),
      .done_members_o      (engine_done_members),
      .done_failed_o       (engine_done_failed),
      .done_valid_o        (engine_done_valid),
      .done_ready_i        (engine_done_ready),
      .idle_o              (engine_idle),
      .ext_mask_req_valid_i(ext_mask_req_valid),
      .ext_mask_req_sb_i   (ext_mask_req_sb),
      .ext_mask_req_ready_o(ext_mask_req_ready),
      .ext_mask_rsp_valid_o(ext_mask_rsp_valid),
      .mask_req_valid_o    (mask_req_valid_o),
      .mask_req_sb_o       (mask_req_sb_o),
      .mask_req_ready_i    (mask_req_ready_i),
      .mask_rsp_valid_i    (mask_rsp_valid_i),
      .mask_rsp_i          (mask_rsp_i),
      .erase_o             (erase_o),
      .erase_valid_o       (erase_valid_o),
      .erase_ready_i       (erase_ready_i),
      .erase_done_i        (erase_done_i),
      .erase_done_valid_i  (erase_done_valid_i),
      .bbt_wr_o            (engine_bbt),
      .bbt_wr_valid_o      (engine_bbt_valid),
      .bbt_ready_i         (bbt_ready_i && !mount_bbt_owns)
  );

  assign mount_bbt_owns = mount_busy && !engine_bbt_valid;
  assign bbt_wr_o = mount_bbt_owns ? mount_bbt : engine_bbt;
  assign bbt_wr_valid_o = mount_bbt_owns ? mount_bbt_valid : engine_bbt_valid;

  assign set_o = mount_busy ? mount_set : fmt_set;
  assign set_valid_o = mount_busy ? mount_set_valid : fmt_set_valid;

  // Stamp the epoch on every metadata unit
  always_comb begin
    meta_wr_o                = ckpt_meta_wr;
    meta_wr_o.oob.epoch      = epoch_q;
    pf_req_o                 = pf_req;
    pf_req_o.first.oob.epoch = epoch_q;
    pf_unit_o                = pf_unit;
    pf_unit_o.oob.epoch      = epoch_q;
  end

  // ---------------------------------------------------------------------------
  // Mount
  // ---------------------------------------------------------------------------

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
      .rd_req_o               (mount_rd_o),
      .rd_valid_o             (mount_rd_valid_o),
      .rd_ready_i             (mount_rd_ready_i),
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
  assign unused_inputs = ^{unused_pf_done, cfg_i, meta_done_i.ppa, ring_axi_rsp.ar_ready, ring_axi_rsp.r, ring_axi_rsp.r_valid,
                           ring_axi_rsp.b.resp, ring_axi_rsp.b.id[AxiIdWidth-1:RingUnitWidth],
                           meta_done_i.tag[OpTagWidth-1:RingUnitWidth]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar s = 0; s < NumJrnlSources; s++) begin : g_src_assert
    `MW_ASSERT_HANDSHAKE(a_jrec_handshake, jrec_valid_i[s], jrec_ready_o[s], jrec_i[s])
  end

  `MW_ASSERT_HANDSHAKE(a_meta_handshake, ring_meta_valid, ring_meta_ready, ring_meta)
  `MW_ASSERT(a_one_grant, $onehot0(jrec_ready_o))
  `MW_ASSERT(a_epoch_alone, !(epoch_append && (jrec_ready_o != '0)))

endmodule
