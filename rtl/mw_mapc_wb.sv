// Map cache write-back buffer

module mw_mapc_wb
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup
    input  logic [MapcLineWidth-1:0] lookup_line_i,
    output logic [MapcWbEntries-1:0] lookup_match_o,
    output logic                     full_o,

    // Allocation
    input  logic                     alloc_i,
    input  logic [MapcLineWidth-1:0] alloc_line_i,
    output logic [  MapcWbWidth-1:0] alloc_index_o,

    // Line data, one cycle after allocation
    input logic                    capture_i,
    input logic [ MapcWbWidth-1:0] capture_index_i,
    input logic [MapcLineBits-1:0] capture_data_i,

    // Write responses
    output logic [MapcWbEntries-1:0] done_o,

    // AXI write channels
    output axi_ax_t aw_o,
    output logic    aw_valid_o,
    input  logic    aw_ready_i,
    output axi_w_t  w_o,
    output logic    w_valid_o,
    input  logic    w_ready_i,
    input  axi_b_t  b_i,
    input  logic    b_valid_i,
    output logic    b_ready_o
);

  `include "mw_assert.svh"

  localparam int unsigned PtrWidth = MapcWbWidth + 1;
  localparam int unsigned HalfBits = MapcLineBits / 2;

  logic [MapcWbEntries-1:0] valid_q;
  logic [MapcWbEntries-1:0] ready_q;
  logic [MapcLineWidth-1:0] line_q[MapcWbEntries];
  logic [MapcLineBits-1:0] data_q[MapcWbEntries];

  logic [PtrWidth-1:0] tail_q;
  logic [PtrWidth-1:0] aw_ptr_q;
  logic [PtrWidth-1:0] w_ptr_q;
  logic [PtrWidth-1:0] head_q;
  logic w_beat_q;

  logic [MapcWbWidth-1:0] aw_index;
  logic [MapcWbWidth-1:0] w_index;
  logic [MapcWbWidth-1:0] head_index;
  logic aw_fire;
  logic w_fire;
  logic w_last_fire;
  logic b_fire;

  assign aw_index = aw_ptr_q[MapcWbWidth-1:0];
  assign w_index = w_ptr_q[MapcWbWidth-1:0];
  assign head_index = head_q[MapcWbWidth-1:0];
  assign alloc_index_o = tail_q[MapcWbWidth-1:0];
  assign full_o = (tail_q - head_q) == PtrWidth'(MapcWbEntries);

  // Compare the line with every pending write-back
  always_comb begin
    for (int e = 0; e < MapcWbEntries; e++) begin
      lookup_match_o[e] = valid_q[e] && (line_q[e] == lookup_line_i);
    end
  end

  // Address channel follows allocation order
  assign aw_valid_o = (aw_ptr_q != tail_q) && ready_q[aw_index];
  always_comb begin
    aw_o = '0;
    aw_o.addr = {line_q[aw_index], MapcOffsetWidth'(0)};
    aw_o.len = 8'd1;
    aw_o.size = 3'd4;
    aw_o.burst = AxiBurstIncr;
  end

  // Data beats follow accepted addresses
  // The beat is registered. Each cycle it is reloaded with the half that W shows
  // next, picked by one-hot copies of the entry pointer, so neither the wide data
  // mux nor the pointer's fanout sits on m_axi or on the pointer's own increment.
  logic [MapcWbEntries-1:0] w_sel_q;
  logic [MapcWbEntries-1:0] w_sel_next_q;
  logic [     HalfBits-1:0] w_data_q;
  logic [     HalfBits-1:0] cur_lower;
  logic [     HalfBits-1:0] cur_upper;
  logic [     HalfBits-1:0] next_lower;

  assign w_valid_o = (w_ptr_q != aw_ptr_q);

  always_comb begin
    cur_lower  = '0;
    cur_upper  = '0;
    next_lower = '0;
    for (int e = 0; e < MapcWbEntries; e++) begin
      cur_lower  = cur_lower | ({HalfBits{w_sel_q[e]}} & data_q[e][HalfBits-1:0]);
      cur_upper  = cur_upper | ({HalfBits{w_sel_q[e]}} & data_q[e][MapcLineBits-1:HalfBits]);
      next_lower = next_lower | ({HalfBits{w_sel_next_q[e]}} & data_q[e][HalfBits-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      w_data_q <= w_beat_q ? next_lower : cur_upper;
    end else begin
      w_data_q <= w_beat_q ? cur_upper : cur_lower;
    end
  end

  always_comb begin
    w_o = '0;
    w_o.data = w_data_q;
    w_o.strb = '1;
    w_o.last = w_beat_q;
  end

  // Every write uses ID 0, so responses return in allocation order
  assign b_ready_o = 1'b1;

  assign aw_fire = aw_valid_o && aw_ready_i;
  assign w_fire = w_valid_o && w_ready_i;
  assign w_last_fire = w_fire && w_beat_q;
  assign b_fire = b_valid_i;

  always_comb begin
    done_o = '0;
    if (b_fire) begin
      done_o[head_index] = 1'b1;
    end
  end

  // Hold line address and data
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[alloc_index_o] <= alloc_line_i;
    end
    if (capture_i) begin
      data_q[capture_index_i] <= capture_data_i;
    end
  end

  // Track entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      ready_q      <= '0;
      tail_q       <= '0;
      aw_ptr_q     <= '0;
      w_ptr_q      <= '0;
      head_q       <= '0;
      w_beat_q     <= 1'b0;
      w_sel_q      <= MapcWbEntries'(1);
      w_sel_next_q <= MapcWbEntries'(2);
    end else begin
      if (alloc_i) begin
        valid_q[alloc_index_o] <= 1'b1;
        ready_q[alloc_index_o] <= 1'b0;
        tail_q <= tail_q + 1'b1;
      end
      if (capture_i) begin
        ready_q[capture_index_i] <= 1'b1;
      end
      if (aw_fire) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
      end
      if (w_last_fire) begin
        w_ptr_q      <= w_ptr_q + 1'b1;
        w_sel_q      <= w_sel_next_q;
        w_sel_next_q <= {w_sel_next_q[MapcWbEntries-2:0], w_sel_next_q[MapcWbEntries-1]};
      end
      if (b_fire) begin
        valid_q[head_index] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  logic unused_b;
  assign unused_b = ^b_i;

  `MW_ASSERT(a_alloc_not_full, !(alloc_i && full_o))
  `MW_ASSERT(a_capture_pending,
             !(capture_i && (!valid_q[capture_index_i] || ready_q[capture_index_i])))
  `MW_ASSERT(a_b_after_w, !(b_valid_i && (head_q == w_ptr_q)))
  `MW_ASSERT(a_b_id, !(b_valid_i && (b_i.id[AxiIdWidth-AxiClientIdWidth-1:0] != '0)))
  `MW_ASSERT(a_w_select, w_sel_q == (MapcWbEntries'(1) << w_index))
  `MW_ASSERT(
      a_w_beat_data,
      w_valid_o |-> (w_data_q == (w_beat_q ? data_q[w_index][MapcLineBits-1:HalfBits] : data_q[w_index][HalfBits-1:0])))
  `MW_ASSERT_HANDSHAKE(a_aw_stable, aw_valid_o, aw_ready_i, aw_o)
  `MW_ASSERT_HANDSHAKE(a_w_stable, w_valid_o, w_ready_i, w_o)
  `MW_ASSERT(
      a_pointer_order,
      ((tail_q - aw_ptr_q) <= PtrWidth'(MapcWbEntries)) && ((aw_ptr_q - w_ptr_q) <= PtrWidth'(MapcWbEntries)) && ((w_ptr_q - head_q) <= PtrWidth'(MapcWbEntries)))

endmodule
