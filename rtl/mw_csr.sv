// Register block

module mw_csr
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  axil_req_t s_axil_req_i,
    output axil_rsp_t s_axil_rsp_o,

    output cfg_t      cfg_o,
    output doorbell_t doorbell_o,
    output logic      format_start_o,
    output logic      mount_start_o,
    input  logic      format_done_i,
    input  logic      mount_done_i,
    input  logic      mount_error_i,
    input  logic      state_ready_i,
    input  logic      pwr_fail_i,

    input logic      [RingIdxWidth-1:0]             sq_head_i,
    input logic      [RingIdxWidth-1:0]             cq_tail_i,
    input logic      [JrnlSeqWidth-1:0]             jrnl_head_i,
    input logic      [JrnlSeqWidth-1:0]             jrnl_durable_i,
    input logic      [             1:0][LbaWidth:0] part_wptr_i,
    input logic      [             1:0][ SbWidth:0] free_count_i,
    input logic      [             1:0][ SbWidth:0] usable_count_i,
    input logic      [      NumIrq-1:0]             irq_event_i,
    input stat_evt_t                                stat_evt_i,

    output logic                    info_req_valid_o,
    output logic      [SbWidth-1:0] info_req_sb_o,
    input  logic                    info_rsp_valid_i,
    input  sb_entry_t               info_rsp_i,

    output logic                  mask_req_valid_o,
    output logic [   SbWidth-1:0] mask_req_sb_o,
    input  logic                  mask_req_ready_i,
    input  logic                  mask_rsp_valid_i,
    input  logic [MaxMembers-1:0] mask_rsp_i,

    output bbt_wr_t bbt_wr_o,
    output logic    bbt_wr_valid_o,
    input  logic    bbt_ready_i,

    output logic irq_o
);

  `include "mw_assert.svh"

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------

  logic [AxilAddrWidth-1:0] wr_addr;
  logic [AxilDataWidth-1:0] wr_data;
  logic                     wr_apply;
  logic                     wr_known;
  logic                     wr_refused;
  logic                     wr_hold;
  logic                     wr_done;
  logic                     wr_fail;
  logic                     rd_fire;
  logic [AxilAddrWidth-1:0] rd_addr;
  logic                     rd_known;
  logic [AxilDataWidth-1:0] rd_data;

  mw_csr_axil u_axil (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s_axil_req_i(s_axil_req_i),
      .s_axil_rsp_o(s_axil_rsp_o),
      .wr_addr_o   (wr_addr),
      .wr_data_o   (wr_data),
      .wr_apply_o  (wr_apply),
      .wr_known_i  (wr_known),
      .wr_refused_i(wr_refused),
      .wr_hold_i   (wr_hold),
      .wr_done_i   (wr_done),
      .wr_fail_i   (wr_fail),
      .rd_fire_o   (rd_fire),
      .rd_addr_o   (rd_addr),
      .rd_known_i  (rd_known),
      .rd_data_i   (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Control and configuration
  // ---------------------------------------------------------------------------

  logic                     regs_wr_known;
  logic                     regs_wr_refused;
  logic                     regs_wr_hold;
  logic                     regs_wr_done;
  logic                     regs_rd_known;
  logic [AxilDataWidth-1:0] regs_rd_data;
  logic [       NumIrq-1:0] irq_event;
  logic                     stat_limit;

  always_comb begin
    irq_event = irq_event_i;
    irq_event[IrqStatLimit] = irq_event_i[IrqStatLimit] || stat_limit;
  end

  mw_csr_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_addr_i     (wr_addr),
      .wr_data_i     (wr_data),
      .wr_apply_i    (wr_apply),
      .wr_known_o    (regs_wr_known),
      .wr_refused_o  (regs_wr_refused),
      .wr_hold_o     (regs_wr_hold),
      .wr_done_o     (regs_wr_done),
      .wr_fail_o     (wr_fail),
      .rd_addr_i     (rd_addr),
      .rd_known_o    (regs_rd_known),
      .rd_data_o     (regs_rd_data),
      .cfg_o         (cfg_o),
      .doorbell_o    (doorbell_o),
      .format_start_o(format_start_o),
      .mount_start_o (mount_start_o),
      .format_done_i (format_done_i),
      .mount_done_i  (mount_done_i),
      .mount_error_i (mount_error_i),
      .state_ready_i (state_ready_i),
      .pwr_fail_i    (pwr_fail_i),
      .bbt_ready_i   (bbt_ready_i),
      .sq_head_i     (sq_head_i),
      .cq_tail_i     (cq_tail_i),
      .jrnl_head_i   (jrnl_head_i),
      .jrnl_durable_i(jrnl_durable_i),
      .part_wptr_i   (part_wptr_i),
      .free_count_i  (free_count_i),
      .usable_count_i(usable_count_i),
      .irq_event_i   (irq_event),
      .irq_o         (irq_o)
  );

  // ---------------------------------------------------------------------------
  // Superblock window and bad-block load
  // ---------------------------------------------------------------------------

  logic                     window_wr_known;
  logic                     window_wr_refused;
  logic                     window_wr_hold;
  logic                     window_wr_done;
  logic                     window_rd_known;
  logic [AxilDataWidth-1:0] window_rd_data;

  mw_csr_window u_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_o.enable),
      .wr_addr_i       (wr_addr),
      .wr_data_i       (wr_data),
      .wr_apply_i      (wr_apply),
      .wr_known_o      (window_wr_known),
      .wr_refused_o    (window_wr_refused),
      .wr_hold_o       (window_wr_hold),
      .wr_done_o       (window_wr_done),
      .rd_addr_i       (rd_addr),
      .rd_known_o      (window_rd_known),
      .rd_data_o       (window_rd_data),
      .info_req_valid_o(info_req_valid_o),
      .info_req_sb_o   (info_req_sb_o),
      .info_rsp_valid_i(info_rsp_valid_i),
      .info_rsp_i      (info_rsp_i),
      .mask_req_valid_o(mask_req_valid_o),
      .mask_req_sb_o   (mask_req_sb_o),
      .mask_req_ready_i(mask_req_ready_i),
      .mask_rsp_valid_i(mask_rsp_valid_i),
      .mask_rsp_i      (mask_rsp_i),
      .bbt_wr_o        (bbt_wr_o),
      .bbt_wr_valid_o  (bbt_wr_valid_o),
      .bbt_ready_i     (bbt_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  logic                     stats_wr_known;
  logic                     stats_wr_refused;
  logic                     stats_rd_known;
  logic [AxilDataWidth-1:0] stats_rd_data;

  mw_csr_stats u_stats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .evt_i       (stat_evt_i),
      .wr_addr_i   (wr_addr),
      .wr_data_i   (wr_data),
      .wr_apply_i  (wr_apply),
      .wr_known_o  (stats_wr_known),
      .wr_refused_o(stats_wr_refused),
      .rd_fire_i   (rd_fire),
      .rd_addr_i   (rd_addr),
      .rd_known_o  (stats_rd_known),
      .rd_data_o   (stats_rd_data),
      .limit_o     (stat_limit)
  );

  // ---------------------------------------------------------------------------
  // Merge the decodes
  // ---------------------------------------------------------------------------

  // Each address belongs to one block, so the read data is a plain OR
  assign wr_known = regs_wr_known || window_wr_known || stats_wr_known;
  assign wr_refused = (regs_wr_known && regs_wr_refused) || (window_wr_known && window_wr_refused)
                      || (stats_wr_known && stats_wr_refused);
  assign wr_hold = regs_wr_hold || window_wr_hold;
  assign wr_done = regs_wr_done || window_wr_done;
  assign rd_known = regs_rd_known || window_rd_known || stats_rd_known;
  assign rd_data = regs_rd_data | window_rd_data | stats_rd_data;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_one_write_owner, $onehot0({regs_wr_known, window_wr_known, stats_wr_known}))
  `MW_ASSERT(a_one_read_owner, $onehot0({regs_rd_known, window_rd_known, stats_rd_known}))
  `MW_ASSERT(a_one_done, $onehot0({regs_wr_done, window_wr_done}))
  `MW_ASSERT(a_refused_known, wr_refused |-> wr_known)

endmodule
