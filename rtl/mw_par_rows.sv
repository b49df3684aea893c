// Open rows of the parity accumulators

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

    // Accumulator emptied by its row close
    input logic                clear_i,
    input logic [AccWidth-1:0] clear_acc_i,

    // Row lookup
    input  logic [BlockWidth-1:0] find_block_i,
    input  logic [ PageWidth-1:0] find_page_i,
    output logic                  found_o,
    output logic [  AccWidth-1:0] found_acc_o,
    output logic [MaxMembers-1:0] found_members_o
);

  `include "mw_assert.svh"

  logic [NumAccumulators-1:0]                 valid_q;
  logic [NumAccumulators-1:0][BlockWidth-1:0] block_q;
  logic [NumAccumulators-1:0][ PageWidth-1:0] page_q;
  logic [NumAccumulators-1:0][MaxMembers-1:0] members_q;
  logic [NumAccumulators-1:0]                 hit;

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
    found_members_o = members_q[found_acc_o];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      block_q   <= '0;
      page_q    <= '0;
      members_q <= '0;
    end else begin
      if (clear_i) begin
        valid_q[clear_acc_i]   <= 1'b0;
        members_q[clear_acc_i] <= '0;
      end

      // A close and the first source of the next row never meet on one accumulator
      if (add_i) begin
        valid_q[add_acc_i] <= 1'b1;
        block_q[add_acc_i] <= add_block_i;
        page_q[add_acc_i] <= add_page_i;
        members_q[add_acc_i][add_member_i] <= 1'b1;
      end
    end
  end

  `MW_ASSERT(
      a_one_row_per_acc,
      (add_i && valid_q[add_acc_i]) |-> ((block_q[add_acc_i] == add_block_i) && (page_q[add_acc_i] == add_page_i)))
  `MW_ASSERT(a_add_not_cleared, !(add_i && clear_i && (add_acc_i == clear_acc_i)))
  `MW_ASSERT(a_row_unique, $onehot0(hit))
  `MW_ASSERT_KNOWN(a_found_known, found_o)

endmodule
