// Round-robin arbiter

module mw_die_rr #(
    parameter int unsigned Count = 4,
    localparam int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Count-1:0] request_i,
    input  logic                  advance_i,
    output logic                  any_o,
    output logic [IndexWidth-1:0] pick_o
);

  `include "mw_assert.svh"

  // Check the size, because the winner index wraps by truncation
  if (Count != 2 ** IndexWidth) begin : g_bad_count
    $error("mw_die_rr: Count must be a power of two");
  end

  logic [IndexWidth-1:0] last_q;
  logic [Count-1:0] after_last;
  logic [2*Count-1:0] doubled;
  logic [2*Count-1:0] lower_set;
  logic [2*Count-1:0] first;
  logic [IndexWidth:0] first_index;

  // Mark the requests above the last winner
  always_comb begin
    for (int i = 0; i < Count; i++) begin
      after_last[i] = (IndexWidth'(i) > last_q);
    end
  end

  assign doubled = {request_i, request_i & after_last};

  // Prefix OR in log depth, so the lowest set bit is found by a tree
  always_comb begin
    logic [2*Count-1:0] prefix;
    prefix = doubled;
    for (int shift = 1; shift < 2 * Count; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    lower_set = prefix << 1;
  end

  assign first = doubled & ~lower_set;

  // Encode the one-hot winner
  always_comb begin
    first_index = '0;
    for (int i = 0; i < 2 * Count; i++) begin
      if (first[i]) begin
        first_index = first_index | (IndexWidth + 1)'(i);
      end
    end
  end

  assign any_o  = (request_i != '0);
  assign pick_o = IndexWidth'(first_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (advance_i) begin
      last_q <= pick_o;
    end
  end

  `MW_ASSERT(a_pick_requested, any_o |-> request_i[pick_o])
  `MW_ASSERT(a_first_onehot, $onehot0(first))
  `MW_ASSERT(a_advance_requested, advance_i |-> any_o)

endmodule
