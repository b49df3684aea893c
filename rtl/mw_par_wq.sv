// Parity write-data queue

module mw_par_wq
  import mw_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Buffer read issued in this cycle, with its data in the next
    input  logic                    read_i,
    input  logic                    read_last_i,
    input  logic                    read_zero_i,
    input  logic [ParDataWidth-1:0] rdata_i,
    output logic                    room_o,

    // Head beat; the owner decides when it may go out
    output par_w_t w_o,
    output logic   w_valid_o,
    input  logic   w_pop_i
);

  `include "mw_assert.svh"

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned LevelWidth = PtrWidth + 1;

  par_w_t [     Depth-1:0] mem_q;
  logic   [  PtrWidth-1:0] wr_q;
  logic   [  PtrWidth-1:0] rd_q;
  logic   [LevelWidth-1:0] level_q;
  logic                    inflight_q;
  logic                    inflight_last_q;
  logic                    inflight_zero_q;

  // Count the read in flight, so a beat always finds a free entry
  assign room_o = (level_q + LevelWidth'(inflight_q)) < LevelWidth'(Depth);
  assign w_o = mem_q[rd_q];
  assign w_valid_o = (level_q != '0);

  always_ff @(posedge clk_i) begin
    if (inflight_q) begin
      mem_q[wr_q].data <= inflight_zero_q ? '0 : rdata_i;
      mem_q[wr_q].strb <= '1;
      mem_q[wr_q].last <= inflight_last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q            <= '0;
      rd_q            <= '0;
      level_q         <= '0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
      inflight_zero_q <= 1'b0;
    end else begin
      inflight_q <= read_i;
      if (read_i) begin
        inflight_last_q <= read_last_i;
        inflight_zero_q <= read_zero_i;
      end
      if (inflight_q) begin
        wr_q <= wr_q + 1'b1;
      end
      if (w_pop_i) begin
        rd_q <= rd_q + 1'b1;
      end
      level_q <= level_q + LevelWidth'(inflight_q) - LevelWidth'(w_pop_i);
    end
  end

  `MW_ASSERT(a_read_has_room, read_i |-> room_o)
  `MW_ASSERT(a_pop_has_beat, w_pop_i |-> w_valid_o)
  `MW_ASSERT(a_level_bound, level_q <= LevelWidth'(Depth))
  `MW_COVER(c_queue_full, level_q == LevelWidth'(Depth))

endmodule
