// Command front end FIFO

module mw_cmd_fifo #(
    parameter int unsigned Depth = 8,
    parameter int unsigned Width = 8,
    parameter bit FillAtReset = 1'b0,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    input  logic                  pop_i,
    output logic [     Width-1:0] data_o,
    output logic                  empty_o,
    output logic                  full_o,
    output logic [CountWidth-1:0] count_o
);

  `include "mw_assert.svh"

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;

  // Storage, optionally filled with its own indexes at reset
  if (FillAtReset) begin : g_fill
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < Depth; i++) begin
          mem_q[i] <= Width'(i);
        end
      end else if (push_i) begin
        mem_q[wr_ptr_q] <= data_i;
      end
    end
  end else begin : g_plain
    always_ff @(posedge clk_i) begin
      if (push_i) begin
        mem_q[wr_ptr_q] <= data_i;
      end
    end
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= FillAtReset ? CountWidth'(Depth) : '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= (wr_ptr_q == PtrWidth'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= (rd_ptr_q == PtrWidth'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));
  assign count_o = count_q;

  `MW_ASSERT(FifoNoOverflow, push_i |-> (!full_o || pop_i))
  `MW_ASSERT(FifoNoUnderflow, pop_i |-> !empty_o)
  `MW_ASSERT(FifoCountBound, count_q <= CountWidth'(Depth))

endmodule
