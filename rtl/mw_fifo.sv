// Synchronous flop FIFO

module mw_fifo #(
    parameter int unsigned Width = 8,
    parameter type T = logic [Width-1:0],
    parameter int unsigned Depth = 4,
    parameter bit FillAtReset = 1'b0,
    parameter bit HeadRegister = 1'b0,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  T                      data_i,
    input  logic                  pop_i,
    output T                      data_o,
    output logic                  empty_o,
    output logic                  full_o,
    output logic [CountWidth-1:0] count_o
);

  `include "mw_assert.svh"

  T                      mem_q       [Depth];
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Store entries, optionally preloaded with their own indexes
  if (FillAtReset) begin : g_fill
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < Depth; i++) begin
          mem_q[i] <= T'($bits(T)'(i));
        end
      end else if (push_i) begin
        mem_q[write_ptr_q] <= data_i;
      end
    end
  end else begin : g_plain
    always_ff @(posedge clk_i) begin
      if (push_i) begin
        mem_q[write_ptr_q] <= data_i;
      end
    end
  end

  // Track pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= FillAtReset ? CountWidth'(Depth) : '0;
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

  // Head output
  // A registered head copies mem_q[read_ptr_q] one cycle ahead, which moves the
  // read mux and its wide pointer fanout off the consumer's paths.
  if (HeadRegister) begin : g_head
    logic [PtrWidth-1:0] read_next_q;
    T                    head_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_next_q <= next_ptr('0);
      end else if (pop_i) begin
        read_next_q <= next_ptr(read_next_q);
      end
    end

    if (FillAtReset) begin : g_fill_head
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_q <= T'('0);
        end else if ((count_q == '0) || (pop_i && (count_q == CountWidth'(1)))) begin
          head_q <= data_i;
        end else if (pop_i) begin
          head_q <= mem_q[read_next_q];
        end
      end
    end else begin : g_plain_head
      always_ff @(posedge clk_i) begin
        if ((count_q == '0) || (pop_i && (count_q == CountWidth'(1)))) begin
          head_q <= data_i;
        end else if (pop_i) begin
          head_q <= mem_q[read_next_q];
        end
      end
    end

    assign data_o = head_q;

    `MW_ASSERT(a_head_copy, (count_q != '0) |-> (head_q == mem_q[read_ptr_q]))
    `MW_ASSERT(a_head_next, read_next_q == next_ptr(read_ptr_q))
  end else begin : g_mux_head
    assign data_o = mem_q[read_ptr_q];
  end

  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));
  assign count_o = count_q;

  // A push into a full FIFO is legal only together with a pop
  `MW_ASSERT(a_no_overflow, push_i |-> (!full_o || pop_i))
  `MW_ASSERT(a_no_underflow, pop_i |-> !empty_o)
  `MW_ASSERT(a_count_bound, count_q <= CountWidth'(Depth))

endmodule
