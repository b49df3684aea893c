// Program and erase queue keys of one die

module mw_die_peq
  import mw_pkg::*;
#(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                push_i,
    input  T                    data_i,
    input  logic                cancel_i,
    input  logic                pop_i,
    output logic                erase_o,
    output logic                cancel_o,
    output logic                empty_o,
    output logic                full_o,
    output logic [PtrWidth-1:0] read_ptr_o,
    output logic [PtrWidth-1:0] write_ptr_o,
    output T     [   Depth-1:0] keys_o,

    // Program failure of this die and the entries of its block
    input logic fail_i,
    input logic [Depth-1:0] fail_match_i
);

  `include "mw_assert.svh"

  // The keys of the entries are kept here, in flops, because a failure
  // compares every one of them in one cycle. The channel makes that compare
  // for the die that failed. The whole entry sits in the program queue RAM at
  // the same index, where the staging reads it. The key type carries an erase
  // field.
  T mem_q[Depth];
  logic [Depth-1:0] used_q;
  logic [Depth-1:0] cancel_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [Depth-1:0] hit;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Mark the queued programs of the failed block
  assign hit = fail_match_i & used_q & {Depth{fail_i}};

  for (genvar i = 0; i < Depth; i++) begin : g_keys
    assign keys_o[i] = mem_q[i];
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      cancel_q    <= '0;
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
    end else begin
      cancel_q <= cancel_q | hit;
      if (push_i) begin
        used_q[write_ptr_q]   <= 1'b1;
        cancel_q[write_ptr_q] <= cancel_i;
        write_ptr_q           <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        used_q[read_ptr_q] <= 1'b0;
        read_ptr_q         <= next_ptr(read_ptr_q);
      end
    end
  end

  assign erase_o = mem_q[read_ptr_q].erase;
  assign cancel_o = cancel_q[read_ptr_q] || hit[read_ptr_q];
  assign empty_o = !used_q[read_ptr_q];
  assign full_o = used_q[write_ptr_q];
  assign read_ptr_o = read_ptr_q;
  assign write_ptr_o = write_ptr_q;

  `MW_ASSERT(a_push_room, !(push_i && full_o))
  `MW_ASSERT(a_pop_valid, !(pop_i && empty_o))
  `MW_ASSERT(a_cancel_program, !(push_i && cancel_i && data_i.erase))

endmodule
