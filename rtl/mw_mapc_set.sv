// Map cache set state

module mw_mapc_set
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic invalidate_i,

    // Read in stage 0, state seen in stage 1
    input  logic                               read_i,
    input  logic            [MapcSetWidth-1:0] read_set_i,
    input  logic            [MapcSetWidth-1:0] set_i,
    output mapc_set_state_t                    state_o,

    // Stage 1 update
    input  logic                               update_i,
    input  logic                               evict_i,
    input  logic            [MapcWayWidth-1:0] victim_way_i,
    input  logic                               exec_i,
    input  logic            [MapcWayWidth-1:0] exec_way_i,
    input  logic                               fill_done_i,
    input  logic            [MapcWayWidth-1:0] fill_way_i,
    input  logic                               clean_write_i,
    input  logic            [MapcWayWidth-1:0] hit_way_i,
    output mapc_set_state_t                    state_new_o,

    // Dirty mark of a stage 2 write, on the state stage 1 left for it
    input logic                               mark_i,
    input logic            [MapcSetWidth-1:0] mark_set_i,
    input logic            [MapcWayWidth-1:0] mark_way_i,
    input mapc_set_state_t                    mark_state_i,

    output logic sweep_o
);

  `include "mw_assert.svh"

  // Tree pseudo-LRU. Bit 0 points at the older half, bits 1 and 2 at the older way of each half.
  function automatic logic [2:0] plru_touch(input logic [2:0] bits, input logic [1:0] way);
    logic [2:0] result;
    result = bits;
    result[0] = !way[1];
    if (way[1]) begin
      result[2] = !way[0];
    end else begin
      result[1] = !way[0];
    end
    return result;
  endfunction

  mapc_set_state_t state_rdata;
  mapc_set_state_t state_wdata;
  mapc_set_state_t forward_state_q;
  logic state_we;
  logic [MapcSetWidth-1:0] state_waddr;
  logic forward_valid_q;
  logic [MapcSetWidth-1:0] forward_set_q;
  logic sweep_q;
  logic [MapcSetWidth-1:0] sweep_index_q;

  mw_ram_1r1w #(
      .Depth(MapcSets),
      .Width($bits(mapc_set_state_t))
  ) u_state (
      .clk_i  (clk_i),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (read_i),
      .raddr_i(read_set_i),
      .rdata_o(state_rdata)
  );

  // The RAM leaves a read of the set written in the same cycle undefined, so that
  // set comes from the forwarding register
  assign state_o = (forward_valid_q && (forward_set_q == set_i)) ? forward_state_q : state_rdata;

  // Apply the stage 1 decision
  always_comb begin
    state_new_o = state_o;
    if (evict_i) begin
      state_new_o.valid[victim_way_i] = 1'b0;
      state_new_o.dirty[victim_way_i] = 1'b0;
      state_new_o.plru = plru_touch(state_o.plru, victim_way_i);
    end
    if (exec_i) begin
      state_new_o.plru = plru_touch(state_o.plru, exec_way_i);
    end
    if (fill_done_i) begin
      state_new_o.valid[fill_way_i] = 1'b1;
    end
    if (clean_write_i) begin
      state_new_o.dirty[hit_way_i] = 1'b0;
    end
  end

  // Write one set per cycle, the sweep first, then a stage 2 dirty mark, then a stage 1 update
  always_comb begin
    state_we = 1'b1;
    state_waddr = set_i;
    state_wdata = state_new_o;
    if (sweep_q) begin
      state_waddr = sweep_index_q;
      state_wdata = '0;
    end else if (mark_i) begin
      state_waddr = mark_set_i;
      state_wdata = mark_state_i;
      state_wdata.dirty[mark_way_i] = 1'b1;
    end else begin
      state_we = update_i;
    end
  end

  // Clear every set after reset and on invalidate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (invalidate_i) begin
      sweep_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweep_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == MapcSetWidth'(MapcSets - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
      forward_set_q   <= '0;
      forward_state_q <= '0;
    end else begin
      forward_valid_q <= state_we;
      forward_set_q   <= state_waddr;
      forward_state_q <= state_wdata;
    end
  end

  assign sweep_o = sweep_q;

  `MW_ASSERT(a_state_port, !(mark_i && update_i))

endmodule
