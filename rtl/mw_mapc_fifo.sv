// Small flop FIFO of the map cache

module mw_mapc_fifo #(
  parameter int unsigned Width = 8,
  parameter int unsigned Depth = 4,
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_i,
  input  logic [Width-1:0] data_i,
  input  logic             pop_i,
  output logic [Width-1:0] data_o,
  output logic             valid_o,
  output logic             full_o
);

  `include "mw_assert.svh"

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Store entries
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  // Move pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  assign data_o  = mem_q[read_ptr_q];
  assign valid_o = (count_q != '0);
  assign full_o  = (count_q == CountWidth'(Depth));

  `MW_ASSERT(a_no_overflow, !(push_i && full_o))
  `MW_ASSERT(a_no_underflow, !(pop_i && !valid_o))
  `MW_ASSERT(a_count_bound, count_q <= CountWidth'(Depth))

endmodule
