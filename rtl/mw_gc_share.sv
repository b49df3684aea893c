// GC port share

module mw_gc_share #(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Requester served first
    input  T     first_i,
    input  logic first_valid_i,
    output logic first_ready_o,

    // Requester served when the first is idle
    input  T     second_i,
    input  logic second_valid_i,
    output logic second_ready_o,

    output T     req_o,
    output logic valid_o,
    input  logic ready_i
);

  `include "mw_assert.svh"

  logic lock_q;
  logic first_q;
  logic first;

  // Hold a grant until its handshake
  assign first          = lock_q ? first_q : first_valid_i;
  assign req_o          = first ? first_i : second_i;
  assign valid_o        = first ? first_valid_i : second_valid_i;
  assign first_ready_o  = first && ready_i;
  assign second_ready_o = !first && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q  <= 1'b0;
      first_q <= 1'b0;
    end else begin
      lock_q  <= valid_o && !ready_i;
      first_q <= first;
    end
  end

  `MW_ASSERT(a_lock_valid, !lock_q || valid_o)

endmodule
