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

  logic ar_hold_q;
  logic ar_owner_q;
  logic ar_rebuild;
  logic r_rebuild;
  logic b_rebuild;

  // Hold the read-address owner until its burst is accepted
  assign ar_rebuild = ar_hold_q ? ar_owner_q : rebuild_req_i.ar_valid;
  assign r_rebuild  = (axi_rsp_i.r.id == RebuildReadId);
  assign b_rebuild  = (axi_rsp_i.b.id == RebuildWriteId);

  // Route reads by ID, and writes to the holder of the write channels
  always_comb begin
    axi_req_o          = acc_req_i;
    axi_req_o.ar       = ar_rebuild ? rebuild_req_i.ar : acc_req_i.ar;
    axi_req_o.ar_valid = ar_rebuild ? rebuild_req_i.ar_valid : acc_req_i.ar_valid;
    axi_req_o.r_ready  = r_rebuild ? rebuild_req_i.r_ready : acc_req_i.r_ready;
    if (rebuild_write_i) begin
      axi_req_o.aw       = rebuild_req_i.aw;
      axi_req_o.aw_valid = rebuild_req_i.aw_valid;
      axi_req_o.w        = rebuild_req_i.w;
      axi_req_o.w_valid  = rebuild_req_i.w_valid;
      axi_req_o.b_ready  = rebuild_req_i.b_ready;
    end
  end

  always_comb begin
    acc_rsp_o              = axi_rsp_i;
    acc_rsp_o.ar_ready     = axi_rsp_i.ar_ready && !ar_rebuild;
    acc_rsp_o.r_valid      = axi_rsp_i.r_valid && !r_rebuild;
    acc_rsp_o.aw_ready     = axi_rsp_i.aw_ready && !rebuild_write_i;
    acc_rsp_o.w_ready      = axi_rsp_i.w_ready && !rebuild_write_i;
    acc_rsp_o.b_valid      = axi_rsp_i.b_valid && !b_rebuild;
    rebuild_rsp_o          = axi_rsp_i;
    rebuild_rsp_o.ar_ready = axi_rsp_i.ar_ready && ar_rebuild;
    rebuild_rsp_o.r_valid  = axi_rsp_i.r_valid && r_rebuild;
    rebuild_rsp_o.aw_ready = axi_rsp_i.aw_ready && rebuild_write_i;
    rebuild_rsp_o.w_ready  = axi_rsp_i.w_ready && rebuild_write_i;
    rebuild_rsp_o.b_valid  = axi_rsp_i.b_valid && b_rebuild;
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
  `MW_COVER(c_ar_both, acc_req_i.ar_valid && rebuild_req_i.ar_valid)

endmodule
