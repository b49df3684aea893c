// Rows held by the parity accumulators

module mw_par_rows
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Source that starts merging into an accumulator
    input logic                   add_i,
    input logic [   AccWidth-1:0] add_acc_i,
    input logic [ BlockWidth-1:0] add_block_i,
    input logic [  PageWidth-1:0] add_page_i,
    input logic [MemberWidth-1:0] add_member_i,
    input logic [  UnitWidth-1:0] add_position_i,

    // Row close finished: the accumulator keeps the row until a new one starts in it
    input logic                close_i,
    input logic [AccWidth-1:0] close_acc_i,

    // Row lookup
    input  logic [       BlockWidth-1:0] find_block_i,
    input  logic [        PageWidth-1:0] find_page_i,
    output logic                         found_o,
    output logic [         AccWidth-1:0] found_acc_o,
    output logic [       MaxMembers-1:0] found_members_o,
    output logic [UnitsPerPlanePage-1:0] found_positions_o
);

  `include "mw_assert.svh"

  logic [NumAccumulators-1:0]                        valid_q;
  logic [NumAccumulators-1:0]                        closed_q;
  logic [NumAccumulators-1:0][       BlockWidth-1:0] block_q;
  logic [NumAccumulators-1:0][        PageWidth-1:0] page_q;
  logic [NumAccumulators-1:0][       MaxMembers-1:0] members_q;
  logic [NumAccumulators-1:0][UnitsPerPlanePage-1:0] positions_q;
  logic [NumAccumulators-1:0]                        hit;
  logic                                              fresh;

  // Match the row against every accumulator that holds one
  always_comb begin
    found_o = 1'b0;
    found_acc_o = '0;
    for (int a = 0; a < NumAccumulators; a++) begin
      hit[a] = valid_q[a] && (block_q[a] == find_block_i) && (page_q[a] == find_page_i);
      if (hit[a]) begin
        found_o = 1'b1;
        found_acc_o = AccWidth'(a);
      end
    end
    found_members_o   = members_q[found_acc_o];
    found_positions_o = positions_q[found_acc_o];
  end

  // The first source after a close starts the accumulator's next row
  assign fresh = !valid_q[add_acc_i] || closed_q[add_acc_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      closed_q    <= '0;
      block_q     <= '0;
      page_q      <= '0;
      members_q   <= '0;
      positions_q <= '0;
    end else begin
      if (close_i) begin
        closed_q[close_acc_i] <= 1'b1;
      end

      // A row written again after an erase drops the stale copy that another
      // accumulator may still keep
      for (int a = 0; a < NumAccumulators; a++) begin
        if (add_i && fresh && (AccWidth'(a) != add_acc_i) && (block_q[a] == add_block_i) &&
            (page_q[a] == add_page_i)) begin
          valid_q[a] <= 1'b0;
        end
      end

      // A close and the first source of the next row never meet on one accumulator
      if (add_i) begin
        valid_q[add_acc_i]  <= 1'b1;
        closed_q[add_acc_i] <= 1'b0;
        block_q[add_acc_i]  <= add_block_i;
        page_q[add_acc_i]   <= add_page_i;
        if (fresh) begin
          members_q[add_acc_i]   <= MaxMembers'(1) << add_member_i;
          positions_q[add_acc_i] <= UnitsPerPlanePage'(1) << add_position_i;
        end else begin
          members_q[add_acc_i][add_member_i]     <= 1'b1;
          positions_q[add_acc_i][add_position_i] <= 1'b1;
        end
      end
    end
  end

  `MW_ASSERT(
      a_one_row_per_acc,
      (add_i && !fresh) |-> ((block_q[add_acc_i] == add_block_i) && (page_q[add_acc_i] == add_page_i)))
  `MW_ASSERT(a_add_not_closed, !(add_i && close_i && (add_acc_i == close_acc_i)))
  `MW_ASSERT(a_row_unique, $onehot0(hit))
  `MW_ASSERT_KNOWN(a_found_known, found_o)

endmodule
