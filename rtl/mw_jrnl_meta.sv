// Checkpoint, metadata log and metadata erases

module mw_jrnl_meta
  import mw_pkg::*;
#(
    parameter int unsigned LaneDepth = 32,
    localparam int unsigned RecCountWidth = $clog2(LaneDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Control from the journal
    input  logic                    ckpt_enable_i,
    input  logic                    restart_i,
    input  logic                    restart_tables_i,
    input  logic [            23:0] restart_skip_i,
    input  logic                    tables_i,
    output logic                    tables_done_o,
    input  logic                    clear_i,
    input  logic                    tail_load_i,
    input  logic [     SbWidth-1:0] tail_sb_i,
    input  logic [     SbWidth-1:0] restart_sb_i,
    input  logic                    group_push_i,
    input  logic [     SbWidth-1:0] group_end_i,
    input  logic [            23:0] group_count_i,
    input  logic                    hold_i,
    input  logic                    live_i,
    output logic                    log_room_o,
    output logic [            23:0] round_items_o,
    input  logic                    fmt_busy_i,
    input  logic                    mount_busy_i,
    input  logic                    unit_sent_i,
    input  logic [JrnlSeqWidth-1:0] head_i,
    input  logic [JrnlSeqWidth-1:0] durable_i,
    input  logic [JrnlSeqWidth-1:0] sealed_i,
    output logic                    ckpt_quiet_o,
    output logic                    ckpt_pad_o,
    output logic                    meta_pad_hold_o,
    output logic                    log_short_o,
    output logic                    log_quiet_o,

    // Update pipeline and superblock event holds for checkpoint labels
    output logic upd_hold_o,
    input  logic upd_idle_i,
    output logic event_hold_o,
    input  logic event_owed_i,
    input  logic pf_active_i,

    // Map cache
    output mapc_req_t mapc_req_o,
    output logic      mapc_valid_o,
    input  logic      mapc_ready_i,
    input  mapc_rsp_t mapc_rsp_i,
    input  logic      mapc_rsp_valid_i,

    // Superblock table entries and write pointers
    output logic                                info_req_valid_o,
    output logic      [SbWidth-1:0]             info_req_sb_o,
    input  logic                                info_req_ready_i,
    input  logic                                info_rsp_valid_i,
    input  sb_entry_t                           info_rsp_i,
    input  logic      [        1:0][LbaWidth:0] part_wptr_i,

    // DRAM, with the ring writes passing through and their records kept in the beat buffer
    input  axi_req_t                     ring_axi_req_i,
    output axi_rsp_t                     ring_axi_rsp_o,
    input  logic                         rec_push_i,
    input  logic     [ AxiDataWidth-1:0] rec_data_i,
    input  logic                         rec_beat_i,
    output logic                         rec_room_o,
    output logic     [RecCountWidth-1:0] rec_level_o,
    output logic     [RecCountWidth-1:0] rec_count_o,
    output axi_req_t                     axi_req_o,
    input  axi_rsp_t                     axi_rsp_i,

    // Metadata stream
    input  meta_wr_t                 ring_meta_i,
    input  logic                     ring_meta_valid_i,
    output logic                     ring_meta_ready_o,
    output logic                     ring_done_valid_o,
    output meta_wr_t                 meta_wr_o,
    output logic                     meta_wr_valid_o,
    input  logic                     meta_wr_ready_i,
    input  meta_done_t               meta_done_i,
    input  logic                     meta_done_valid_i,
    output logic                     meta_block_valid_o,
    output logic       [SbWidth-1:0] meta_block_o,

    // Power-fail program target
    input  logic                  spare_valid_i,
    input  logic [   SbWidth-1:0] spare_sb_i,
    input  logic                  ahead_valid_i,
    input  logic [   SbWidth-1:0] ahead_sb_i,
    input  logic [MaxMembers-1:0] spare_mask_i,
    output logic                  pf_valid_o,
    output logic [   SbWidth-1:0] pf_sb_o,
    output logic [MaxMembers-1:0] pf_mask_o,

    // Erase requests of format and mount, and their results
    input  logic [  SbWidth-1:0] fmt_erase_sb_i,
    input  logic                 fmt_erase_mark_i,
    input  logic [          1:0] fmt_erase_ctx_i,
    input  logic                 fmt_erase_valid_i,
    input  logic                 fmt_done_ready_i,
    input  logic [  SbWidth-1:0] mount_erase_sb_i,
    input  logic                 mount_erase_valid_i,
    output logic                 engine_ready_o,
    output logic                 engine_idle_o,
    output logic [  SbWidth-1:0] done_sb_o,
    output logic [          1:0] done_ctx_o,
    output logic [MemberWidth:0] done_members_o,
    output logic                 done_failed_o,
    output logic                 done_valid_o,
    output logic                 done_o,

    // Member masks, lent to the mount while it runs
    input  logic                  mount_mask_req_valid_i,
    input  logic [   SbWidth-1:0] mount_mask_req_sb_i,
    output logic                  mount_mask_req_ready_o,
    output logic                  mount_mask_rsp_valid_o,
    output logic                  mask_req_valid_o,
    output logic [   SbWidth-1:0] mask_req_sb_o,
    input  logic                  mask_req_ready_i,
    input  logic                  mask_rsp_valid_i,
    input  logic [MaxMembers-1:0] mask_rsp_i,

    // Erases and bad-block marks
    output erase_req_t  erase_o,
    output logic        erase_valid_o,
    input  logic        erase_ready_i,
    input  erase_done_t erase_done_i,
    input  logic        erase_done_valid_i,
    output bbt_wr_t     bbt_wr_o,
    output logic        bbt_wr_valid_o,
    input  logic        bbt_ready_i
);

  `include "mw_assert.svh"

  logic [          23:0] items_started;
  logic [          23:0] items_done;
  logic [          23:0] round_items;
  logic                  log_eager;
  logic                  log_short;
  logic                  ckpt_fill;
  logic                  ckpt_mask_req_valid;
  logic [   SbWidth-1:0] ckpt_mask_req_sb;
  logic                  ckpt_mask_req_ready;
  logic                  ckpt_mask_rsp_valid;
  logic [   SbWidth-1:0] log_erase_sb;
  logic                  log_erase_valid;
  logic                  engine_ready;
  logic [MaxMembers-1:0] done_mask;
  logic                  ext_erase_start;
  logic [   SbWidth-1:0] engine_sb;
  logic                  engine_mark;
  logic [           1:0] engine_ctx;
  logic                  engine_valid;

  mw_jrnl_ckpt #(
      .LaneDepth(LaneDepth)
  ) u_ckpt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .enable_i         (ckpt_enable_i),
      .restart_i        (restart_i),
      .restart_tables_i (restart_tables_i),
      .restart_skip_i   (restart_skip_i),
      .tables_i         (tables_i),
      .tables_done_o    (tables_done_o),
      .unit_sent_i      (unit_sent_i),
      .eager_i          (log_eager),
      .short_i          (log_short),
      .head_i           (head_i),
      .durable_i        (durable_i),
      .sealed_i         (sealed_i),
      .quiet_o          (ckpt_quiet_o),
      .pad_o            (ckpt_pad_o),
      .fill_o           (ckpt_fill),
      .items_started_o  (items_started),
      .items_done_o     (items_done),
      .round_items_o    (round_items),
      .upd_hold_o       (upd_hold_o),
      .upd_idle_i       (upd_idle_i),
      .event_hold_o     (event_hold_o),
      .event_owed_i     (event_owed_i),
      .pf_active_i      (pf_active_i),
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
      .ring_axi_req_i   (ring_axi_req_i),
      .ring_axi_rsp_o   (ring_axi_rsp_o),
      .rec_push_i       (rec_push_i),
      .rec_data_i       (rec_data_i),
      .rec_beat_i       (rec_beat_i),
      .rec_room_o       (rec_room_o),
      .rec_level_o      (rec_level_o),
      .rec_count_o      (rec_count_o),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .ring_meta_i      (ring_meta_i),
      .ring_meta_valid_i(ring_meta_valid_i),
      .ring_meta_ready_o(ring_meta_ready_o),
      .ring_done_valid_o(ring_done_valid_o),
      .meta_wr_o        (meta_wr_o),
      .meta_wr_valid_o  (meta_wr_valid_o),
      .meta_wr_ready_i  (meta_wr_ready_i),
      .meta_done_i      (meta_done_i),
      .meta_done_valid_i(meta_done_valid_i)
  );

  assign round_items_o = round_items;

  // Keep the metadata stream from padding its die program while the log is
  // short or a mount holds and another copy is on its way, so that copies fill
  // the program instead of pad units. The format pads as usual. The journal
  // leaves its early pads to the checkpoint only while the checkpoint runs.
  logic pad_hold_q;
  logic short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_hold_q <= 1'b0;
      short_q    <= 1'b0;
    end else begin
      pad_hold_q <= (log_short || hold_i) && ckpt_fill && !fmt_busy_i;
      short_q    <= log_short && ckpt_enable_i && !fmt_busy_i;
    end
  end

  assign meta_pad_hold_o = pad_hold_q;
  assign log_short_o = short_q;

  mw_jrnl_log u_log (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .restart_i           (restart_i),
      .clear_i             (clear_i),
      .tail_load_i         (tail_load_i),
      .tail_sb_i           (tail_sb_i),
      .restart_sb_i        (restart_sb_i),
      .group_push_i        (group_push_i),
      .group_end_i         (group_end_i),
      .group_count_i       (group_count_i),
      .hold_i              (hold_i),
      .live_i              (live_i),
      .room_o              (log_room_o),
      .fmt_busy_i          (fmt_busy_i || mount_busy_i),
      .meta_fire_i         (meta_wr_valid_o && meta_wr_ready_i),
      .meta_tag_i          (meta_wr_o.tag),
      .meta_done_i         (meta_done_i),
      .meta_done_valid_i   (meta_done_valid_i),
      .items_started_i     (items_started),
      .items_done_i        (items_done),
      .round_items_i       (round_items),
      .eager_o             (log_eager),
      .short_o             (log_short),
      .quiet_o             (log_quiet_o),
      .meta_block_valid_o  (meta_block_valid_o),
      .meta_block_o        (meta_block_o),
      .spare_valid_i       (spare_valid_i),
      .spare_sb_i          (spare_sb_i),
      .ahead_valid_i       (ahead_valid_i),
      .ahead_sb_i          (ahead_sb_i),
      .spare_mask_i        (spare_mask_i),
      .pf_valid_o          (pf_valid_o),
      .pf_sb_o             (pf_sb_o),
      .pf_mask_o           (pf_mask_o),
      .erase_sb_o          (log_erase_sb),
      .erase_valid_o       (log_erase_valid),
      .erase_ready_i       (engine_ready && !fmt_busy_i && !mount_busy_i),
      .erase_done_sb_i     (done_sb_o),
      .erase_start_i       (ext_erase_start),
      .erase_start_sb_i    (engine_sb),
      .erase_done_meta_i   (!done_ctx_o[1]),
      .erase_done_members_i(done_members_o),
      .erase_done_mask_i   (done_mask),
      .erase_done_i        (done_o)
  );

  // ---------------------------------------------------------------------------
  // Erase engine shared by format, mount and log
  // ---------------------------------------------------------------------------

  logic               engine_done_ready;
  logic               ext_mask_req_valid;
  logic [SbWidth-1:0] ext_mask_req_sb;
  logic               ext_mask_req_ready;
  logic               ext_mask_rsp_valid;

  // Format and mount run alone up to the restart, and the log waits for both
  always_comb begin
    engine_sb    = log_erase_sb;
    engine_mark  = 1'b1;
    engine_ctx   = 2'b00;
    engine_valid = log_erase_valid && !fmt_busy_i && !mount_busy_i;
    if (fmt_busy_i) begin
      engine_sb    = fmt_erase_sb_i;
      engine_mark  = fmt_erase_mark_i;
      engine_ctx   = fmt_erase_ctx_i;
      engine_valid = fmt_erase_valid_i;
    end else if (mount_busy_i) begin
      engine_sb    = mount_erase_sb_i;
      engine_ctx   = 2'b01;
      engine_valid = mount_erase_valid_i;
    end
  end

  assign engine_done_ready = !fmt_busy_i || fmt_done_ready_i;
  assign ext_erase_start = engine_valid && engine_ready && (fmt_busy_i || mount_busy_i) && !engine_ctx[1];
  assign done_o = done_valid_o && engine_done_ready;

  // Share the mask port after the restart of a mount, whose close still looks
  // up masks while the checkpoint runs. The owner of a lookup keeps the port
  // until its answer.
  logic mask_lock_q;
  logic mask_mount_q;
  logic mask_mount;

  assign mask_mount = mask_lock_q ? mask_mount_q : (mount_busy_i || mount_mask_req_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_lock_q  <= 1'b0;
      mask_mount_q <= 1'b0;
    end else if (ext_mask_rsp_valid) begin
      mask_lock_q <= 1'b0;
    end else if (ext_mask_req_valid && !mask_lock_q) begin
      mask_lock_q  <= 1'b1;
      mask_mount_q <= mask_mount;
    end
  end

  assign ext_mask_req_valid = mask_mount ? mount_mask_req_valid_i : ckpt_mask_req_valid;
  assign ext_mask_req_sb = mask_mount ? mount_mask_req_sb_i : ckpt_mask_req_sb;
  assign mount_mask_req_ready_o = mask_mount && ext_mask_req_ready;
  assign mount_mask_rsp_valid_o = mask_mount && ext_mask_rsp_valid;
  assign ckpt_mask_req_ready = !mask_mount && ext_mask_req_ready;
  assign ckpt_mask_rsp_valid = !mask_mount && ext_mask_rsp_valid;

  mw_jrnl_erase u_erase (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_sb_i            (engine_sb),
      .req_mark_i          (engine_mark),
      .req_ctx_i           (engine_ctx),
      .req_valid_i         (engine_valid),
      .req_ready_o         (engine_ready),
      .done_sb_o           (done_sb_o),
      .done_ctx_o          (done_ctx_o),
      .done_members_o      (done_members_o),
      .done_mask_o         (done_mask),
      .done_failed_o       (done_failed_o),
      .done_valid_o        (done_valid_o),
      .done_ready_i        (engine_done_ready),
      .idle_o              (engine_idle_o),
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
      .bbt_wr_o            (bbt_wr_o),
      .bbt_wr_valid_o      (bbt_wr_valid_o),
      .bbt_ready_i         (bbt_ready_i)
  );

  assign engine_ready_o = engine_ready;

  `MW_ASSERT_HANDSHAKE(a_meta_handshake, meta_wr_valid_o, meta_wr_ready_i, meta_wr_o)
  `MW_ASSERT(a_one_owner, !(fmt_busy_i && mount_busy_i))
  `MW_ASSERT(a_mask_answer_owed, !(ext_mask_rsp_valid && !mask_lock_q))

endmodule
