// Small flop FIFO

module mw_upd_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 4,
  localparam int unsigned IdxWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  push_i,
  input  T                      data_i,
  input  logic                  pop_i,
  output T                      head_o,
  output logic                  empty_o,
  output logic                  full_o,
  output logic [CountWidth-1:0] count_o
);

  `include "mw_assert.svh"

  T                      mem_q   [Depth];
  logic [  IdxWidth-1:0] wptr_q;
  logic [  IdxWidth-1:0] rptr_q;
  logic [CountWidth-1:0] count_q;

  assign head_o  = mem_q[rptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));
  assign count_o = count_q;

  // Advance pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        wptr_q <= (wptr_q == IdxWidth'(Depth - 1)) ? '0 : wptr_q + 1'b1;
      end
      if (pop_i) begin
        rptr_q <= (rptr_q == IdxWidth'(Depth - 1)) ? '0 : rptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  // Store entry
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wptr_q] <= data_i;
    end
  end

  `MW_ASSERT(a_no_overflow, push_i |-> (!full_o || pop_i))
  `MW_ASSERT(a_no_underflow, pop_i |-> !empty_o)
  `MW_ASSERT(a_count_bound, count_q <= CountWidth'(Depth))

endmodule
