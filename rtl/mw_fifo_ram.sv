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
  localparam int unsigned Places = 3;

  logic [  PtrWidth-1:0] read_ptr_q;
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] stored_q;
  logic [CountWidth-1:0] count_q;
  logic                  fetch_q;
  logic [           1:0] staged_q;
  logic [           1:0] head_q;
  logic [           1:0] tail_q;
  T                      place_q     [Places];
  logic [      Bits-1:0] ram_rdata;
  logic                  staged_room;
  logic                  bypass;
  logic                  ram_write;
  logic                  ram_read;
  logic [           1:0] second_at;

  function automatic logic [1:0] next_place(input logic [1:0] place);
    return (place == 2'(Places - 1)) ? 2'd0 : place + 1'b1;
  endfunction

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Route each push and fetch
  // The head sits in three registers that a RAM read or a push may fill whenever
  // they have room without counting this cycle's pop. The pop then moves only the head
  // pointer, and no wide select waits for it. A push goes straight into the registers
  // while the RAM holds nothing, so it is seen at the head one cycle later, as with mw_fifo.
  assign staged_room = ({1'b0, staged_q} + 3'(fetch_q)) < 3'(Places);
  assign ram_read = (stored_q != '0) && staged_room;
  assign bypass = push_i && (stored_q == '0) && staged_room;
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

  // Append fetched data first, then a bypassed push
  assign second_at = next_place(tail_q);

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Places; p++) begin
      if ((fetch_q || bypass) && (tail_q == 2'(p))) begin
        place_q[p] <= fetch_q ? T'(ram_rdata) : data_i;
      end else if (fetch_q && bypass && (second_at == 2'(p))) begin
        place_q[p] <= data_i;
      end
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
      head_q      <= '0;
      tail_q      <= '0;
    end else begin
      if (ram_write) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (ram_read) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (pop_i) begin
        head_q <= next_place(head_q);
      end
      if (fetch_q && bypass) begin
        tail_q <= next_place(second_at);
      end else if (fetch_q || bypass) begin
        tail_q <= second_at;
      end
      stored_q <= stored_q + CountWidth'(ram_write) - CountWidth'(ram_read);
      count_q  <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
      fetch_q  <= ram_read;
      staged_q <= staged_q + 2'(fetch_q) + 2'(bypass) - 2'(pop_i);
    end
  end

  assign data_o  = place_q[head_q];
  assign empty_o = (staged_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));
  assign count_o = count_q;

  // The tail follows the staged entries
  logic [2:0] head_end;
  assign head_end = 3'(head_q) + 3'(staged_q);

  // A push into a full FIFO is legal only together with a pop
  `MW_ASSERT(a_no_overflow, push_i |-> (!full_o || pop_i))
  `MW_ASSERT(a_no_underflow, pop_i |-> !empty_o)
  `MW_ASSERT(a_count_bound, count_q <= CountWidth'(Depth))
  `MW_ASSERT(a_count_split, count_q == (CountWidth'(staged_q) + CountWidth'(fetch_q) + stored_q))
  `MW_ASSERT(a_place_bound, (head_q < 2'(Places)) && (tail_q < 2'(Places)))
  `MW_ASSERT(a_tail_place,
             {1'b0, tail_q} == ((head_end >= 3'(Places)) ? head_end - 3'(Places) : head_end))
  `MW_ASSERT(a_empty_exact, empty_o == (count_q == '0))
  `MW_ASSERT(a_no_collision, !(ram_write && ram_read && (write_ptr_q == read_ptr_q)))
  `MW_COVER(c_fetch_and_bypass, fetch_q && bypass)
  `MW_COVER(c_places_full, staged_q == 2'(Places))

endmodule
