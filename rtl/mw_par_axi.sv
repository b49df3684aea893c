// Parity master sharing

module mw_par_axi
  import mw_pkg::*;
#(
    parameter logic [ParIdWidth-1:0] RebuildReadId  = '0,
    parameter logic [ParIdWidth-1:0] RebuildWriteId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Accumulator engine and reconstruction
    input  par_req_t acc_req_i,
    output par_rsp_t acc_rsp_o,
    input  par_req_t rebuild_req_i,
    output par_rsp_t rebuild_rsp_o,
    input  logic     rebuild_write_i,

    // Parity master
    output par_req_t axi_req_o,
    input  par_rsp_t axi_rsp_i
);

  `include "mw_assert.svh"

  localparam int unsigned RDepth = 2;
  localparam int unsigned RCountWidth = $clog2(RDepth + 1);

  logic                     ar_hold_q;
  logic                     ar_owner_q;
  logic                     ar_rebuild;
  logic                     r_rebuild;
  logic                     b_rebuild;
  logic                     live_q;
  logic                     r_push;
  logic                     r_pop;
  logic                     r_empty;
  logic                     r_full;
  logic   [RCountWidth-1:0] r_count;
  par_r_t                   r_head;

  // Hold the read-address owner until its burst is accepted
  assign ar_rebuild = ar_hold_q ? ar_owner_q : rebuild_req_i.ar_valid;
  assign b_rebuild = (axi_rsp_i.b.id == RebuildWriteId);

  // Buffer read data in a two-beat slice
  // The slice lets the port's r_ready come from the slice's own count, which
  // keeps it low in reset and off the path from the returned ID.
  assign r_push = axi_rsp_i.r_valid && axi_req_o.r_ready;
  assign r_rebuild = (r_head.id == RebuildReadId);
  assign r_pop = !r_empty && (r_rebuild ? rebuild_req_i.r_ready : acc_req_i.r_ready);

  mw_fifo #(
      .T    (par_r_t),
      .Depth(RDepth)
  ) u_r (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r_push),
      .data_i (axi_rsp_i.r),
      .pop_i  (r_pop),
      .data_o (r_head),
      .empty_o(r_empty),
      .full_o (r_full),
      .count_o(r_count)
  );

  // Hold the response readies low until the first cycle after reset
  // Both writers always take their write responses.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Route reads by ID, and writes to the holder of the write channels
  always_comb begin
    axi_req_o          = acc_req_i;
    axi_req_o.ar       = ar_rebuild ? rebuild_req_i.ar : acc_req_i.ar;
    axi_req_o.ar_valid = ar_rebuild ? rebuild_req_i.ar_valid : acc_req_i.ar_valid;
    axi_req_o.r_ready  = live_q && !r_full;
    axi_req_o.b_ready  = live_q;
    if (rebuild_write_i) begin
      axi_req_o.aw       = rebuild_req_i.aw;
      axi_req_o.aw_valid = rebuild_req_i.aw_valid;
      axi_req_o.w        = rebuild_req_i.w;
      axi_req_o.w_valid  = rebuild_req_i.w_valid;
    end
  end

  always_comb begin
    acc_rsp_o              = axi_rsp_i;
    acc_rsp_o.ar_ready     = axi_rsp_i.ar_ready && !ar_rebuild;
    acc_rsp_o.r            = r_head;
    acc_rsp_o.r_valid      = !r_empty && !r_rebuild;
    acc_rsp_o.aw_ready     = axi_rsp_i.aw_ready && !rebuild_write_i;
    acc_rsp_o.w_ready      = axi_rsp_i.w_ready && !rebuild_write_i;
    acc_rsp_o.b_valid      = axi_rsp_i.b_valid && live_q && !b_rebuild;
    rebuild_rsp_o          = axi_rsp_i;
    rebuild_rsp_o.ar_ready = axi_rsp_i.ar_ready && ar_rebuild;
    rebuild_rsp_o.r        = r_head;
    rebuild_rsp_o.r_valid  = !r_empty && r_rebuild;
    rebuild_rsp_o.aw_ready = axi_rsp_i.aw_ready && rebuild_write_i;
    rebuild_rsp_o.w_ready  = axi_rsp_i.w_ready && rebuild_write_i;
    rebuild_rsp_o.b_valid  = axi_rsp_i.b_valid && live_q && b_rebuild;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q  <= 1'b0;
      ar_owner_q <= 1'b0;
    end else begin
      ar_hold_q  <= axi_req_o.ar_valid && !axi_rsp_i.ar_ready;
      ar_owner_q <= ar_rebuild;
    end
  end

  `MW_ASSERT_HANDSHAKE(a_axi_ar_hs, axi_req_o.ar_valid, axi_rsp_i.ar_ready, axi_req_o.ar)
  `MW_ASSERT(a_b_taken, acc_req_i.b_ready && rebuild_req_i.b_ready)
  `MW_ASSERT(a_r_room, r_push |-> !r_full || r_pop)
  `MW_COVER(c_ar_both, acc_req_i.ar_valid && rebuild_req_i.ar_valid)
  `MW_COVER(c_r_slice_full, r_count == RCountWidth'(RDepth))

endmodule
