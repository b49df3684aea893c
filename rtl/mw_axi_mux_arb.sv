// Round-robin arbiter with grant hold

module mw_axi_mux_arb #(
    parameter  int unsigned NumClients  = 4,
    localparam int unsigned ClientWidth = $clog2(NumClients)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [ NumClients-1:0] request_i,
    input  logic                   enable_i,
    input  logic                   fire_i,
    output logic [ClientWidth-1:0] grant_o,
    output logic                   grant_valid_o
);

  `include "mw_assert.svh"

  logic [ClientWidth-1:0] last_q;
  logic [ClientWidth-1:0] held_q;
  logic                   holding_q;
  logic [ClientWidth-1:0] pick;
  logic                   pick_valid;

  // Pick the first requester after the last winner
  always_comb begin
    pick = last_q;
    pick_valid = 1'b0;
    for (int offset = NumClients; offset >= 1; offset--) begin
      logic [ClientWidth-1:0] candidate;
      candidate = ClientWidth'(int'(last_q) + offset);
      if (request_i[candidate]) begin
        pick = candidate;
        pick_valid = 1'b1;
      end
    end
  end

  // Keep a presented request on the bus until it is accepted, as AXI requires
  assign grant_o = holding_q ? held_q : pick;
  assign grant_valid_o = holding_q || (pick_valid && enable_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= ClientWidth'(NumClients - 1);
      held_q <= '0;
      holding_q <= 1'b0;
    end else begin
      if (grant_valid_o && fire_i) begin
        last_q <= grant_o;
        holding_q <= 1'b0;
      end else if (grant_valid_o) begin
        held_q <= grant_o;
        holding_q <= 1'b1;
      end
    end
  end

  `MW_ASSERT(a_held_requests, holding_q |-> request_i[held_q])

endmodule
