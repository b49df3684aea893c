// FIFO on a two-port RAM

module mw_fifo_ram #(
    parameter int unsigned Width = 8,
    parameter type T = logic [Width-1:0],
    parameter int unsigned Depth = 16,
    localparam int unsigned PtrWidth = $clog2(Depth),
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

  localparam int unsigned Bits = $bits(T);

  logic [  PtrWidth-1:0] read_ptr_q;
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] stored_q;
  logic [CountWidth-1:0] count_q;
  logic                  fetch_q;
  logic [           1:0] staged_q;
  T                      head_q;
  T                      second_q;
  logic [      Bits-1:0] ram_rdata;
  logic [           1:0] kept;
  logic                  bypass;
  logic                  ram_write;
  logic                  ram_read;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Route each push and fetch
  // The head and the entry behind it sit in registers, and a RAM read is started
  // whenever they will have room for its data. An entry goes straight into the
  // registers while the RAM holds nothing, so a push is seen at the head one
  // cycle later, as with mw_fifo.
  assign kept = staged_q - 2'(pop_i);
  assign ram_read = (stored_q != '0) && ((kept + 2'(fetch_q)) < 2'd2);
  assign bypass = push_i && (stored_q == '0) && ((kept + 2'(fetch_q)) < 2'd2);
  assign ram_write = push_i && !bypass;

  mw_ram_1r1w #(
      .Depth(Depth),
      .Width(Bits)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(write_ptr_q),
      .wdata_i(data_i),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata)
  );

  // Fill the output registers in order: kept entries, fetched data, bypassed push
  always_ff @(posedge clk_i) begin
    if (kept == 2'd0) begin
      head_q   <= fetch_q ? T'(ram_rdata) : data_i;
      second_q <= data_i;
    end else if (kept == 2'd1) begin
      if (pop_i) begin
        head_q <= second_q;
      end
      second_q <= fetch_q ? T'(ram_rdata) : data_i;
    end
  end

  // Track pointers and fill levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      stored_q    <= '0;
      count_q     <= '0;
      fetch_q     <= 1'b0;
      staged_q    <= '0;
    end else begin
      if (ram_write) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (ram_read) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      stored_q <= stored_q + CountWidth'(ram_write) - CountWidth'(ram_read);
      count_q  <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
      fetch_q  <= ram_read;
      staged_q <= kept + 2'(fetch_q) + 2'(bypass);
    end
  end

  assign data_o  = head_q;
  assign empty_o = (staged_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));
  assign count_o = count_q;

  // A push into a full FIFO is legal only together with a pop
  `MW_ASSERT(a_no_overflow, push_i |-> (!full_o || pop_i))
  `MW_ASSERT(a_no_underflow, pop_i |-> !empty_o)
  `MW_ASSERT(a_count_bound, count_q <= CountWidth'(Depth))
  `MW_ASSERT(a_count_split, count_q == (CountWidth'(staged_q) + CountWidth'(fetch_q) + stored_q))
  `MW_ASSERT(a_staged_bound, staged_q <= 2'd2)
  `MW_ASSERT(a_empty_exact, empty_o == (count_q == '0))
  `MW_ASSERT(a_no_collision, !(ram_write && ram_read && (write_ptr_q == read_ptr_q)))

endmodule
