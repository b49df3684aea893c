// AXI4 register slice

module mw_axi_slice
  import mw_pkg::*;
#(
    parameter int unsigned WaitDepth = 16
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t in_req_i,
    output axi_rsp_t in_rsp_o,
    output axi_req_t out_req_o,
    input  axi_rsp_t out_rsp_i
);

  `include "mw_assert.svh"

  localparam int unsigned SliceDepth = 2;
  localparam int unsigned SliceCountWidth = $clog2(SliceDepth + 1);
  localparam int unsigned WaitWidth = $clog2(WaitDepth + 1);

  logic ar_empty;
  logic ar_full;
  logic aw_empty;
  logic aw_full;
  logic w_empty;
  logic w_full;
  logic r_empty;
  logic r_full;
  logic b_empty;
  logic b_full;
  axi_ax_t ar_out;
  axi_ax_t aw_out;
  axi_w_t w_out;
  axi_r_t r_out;
  axi_b_t b_out;
  logic live_q;
  logic [WaitWidth-1:0] w_owed_q;
  logic out_aw_fire;
  logic out_w_last_fire;
  // Only empty and full are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SliceCountWidth-1:0] ar_count;
  logic [SliceCountWidth-1:0] aw_count;
  logic [SliceCountWidth-1:0] w_count;
  logic [SliceCountWidth-1:0] r_count;
  logic [SliceCountWidth-1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold the ready outputs low until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Register the request channels
  mw_fifo #(
      .T    (axi_ax_t),
      .Depth(SliceDepth)
  ) u_ar (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (in_req_i.ar_valid && in_rsp_o.ar_ready),
      .data_i (in_req_i.ar),
      .pop_i  (out_req_o.ar_valid && out_rsp_i.ar_ready),
      .data_o (ar_out),
      .empty_o(ar_empty),
      .full_o (ar_full),
      .count_o(ar_count)
  );

  mw_fifo #(
      .T    (axi_ax_t),
      .Depth(SliceDepth)
  ) u_aw (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (in_req_i.aw_valid && in_rsp_o.aw_ready),
      .data_i (in_req_i.aw),
      .pop_i  (out_aw_fire),
      .data_o (aw_out),
      .empty_o(aw_empty),
      .full_o (aw_full),
      .count_o(aw_count)
  );

  mw_fifo #(
      .T    (axi_w_t),
      .Depth(SliceDepth)
  ) u_w (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (in_req_i.w_valid && in_rsp_o.w_ready),
      .data_i (in_req_i.w),
      .pop_i  (out_req_o.w_valid && out_rsp_i.w_ready),
      .data_o (w_out),
      .empty_o(w_empty),
      .full_o (w_full),
      .count_o(w_count)
  );

  // Register the response channels
  mw_fifo #(
      .T    (axi_r_t),
      .Depth(SliceDepth)
  ) u_r (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (out_rsp_i.r_valid && out_req_o.r_ready),
      .data_i (out_rsp_i.r),
      .pop_i  (in_rsp_o.r_valid && in_req_i.r_ready),
      .data_o (r_out),
      .empty_o(r_empty),
      .full_o (r_full),
      .count_o(r_count)
  );

  mw_fifo #(
      .T    (axi_b_t),
      .Depth(SliceDepth)
  ) u_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (out_rsp_i.b_valid && out_req_o.b_ready),
      .data_i (out_rsp_i.b),
      .pop_i  (in_rsp_o.b_valid && in_req_i.b_ready),
      .data_o (b_out),
      .empty_o(b_empty),
      .full_o (b_full),
      .count_o(b_count)
  );

  // Count bursts whose AW has left but whose W beats have not
  // The W slice can hold beats of a burst whose AW still waits in the AW slice, and the
  // port must not show W before its AW handshake.
  assign out_aw_fire = out_req_o.aw_valid && out_rsp_i.aw_ready;
  assign out_w_last_fire = out_req_o.w_valid && out_rsp_i.w_ready && w_out.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q <= '0;
    end else begin
      w_owed_q <= w_owed_q + WaitWidth'(out_aw_fire) - WaitWidth'(out_w_last_fire);
    end
  end

  // Drive both sides
  always_comb begin
    out_req_o          = '0;
    out_req_o.ar       = ar_out;
    out_req_o.ar_valid = !ar_empty;
    out_req_o.aw       = aw_out;
    out_req_o.aw_valid = !aw_empty;
    out_req_o.w        = w_out;
    out_req_o.w_valid  = !w_empty && (w_owed_q != '0);
    out_req_o.r_ready  = live_q && !r_full;
    out_req_o.b_ready  = live_q && !b_full;

    in_rsp_o           = '0;
    in_rsp_o.ar_ready  = live_q && !ar_full;
    in_rsp_o.aw_ready  = live_q && !aw_full;
    in_rsp_o.w_ready   = live_q && !w_full;
    in_rsp_o.r         = r_out;
    in_rsp_o.r_valid   = !r_empty;
    in_rsp_o.b         = b_out;
    in_rsp_o.b_valid   = !b_empty;
  end

  `MW_ASSERT(a_w_owed_bound, w_owed_q < WaitWidth'(WaitDepth) || !out_aw_fire)
  `MW_ASSERT_HANDSHAKE(a_ar_stable, out_req_o.ar_valid, out_rsp_i.ar_ready, out_req_o.ar)
  `MW_ASSERT_HANDSHAKE(a_aw_stable, out_req_o.aw_valid, out_rsp_i.aw_ready, out_req_o.aw)
  `MW_ASSERT_HANDSHAKE(a_w_stable, out_req_o.w_valid, out_rsp_i.w_ready, out_req_o.w)
  `MW_ASSERT_HANDSHAKE(a_r_stable, in_rsp_o.r_valid, in_req_i.r_ready, in_rsp_o.r)
  `MW_ASSERT_HANDSHAKE(a_b_stable, in_rsp_o.b_valid, in_req_i.b_ready, in_rsp_o.b)

endmodule
