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

  logic [PtrWidth-1:0] tail_q;
  logic [PtrWidth-1:0] aw_ptr_q;
  logic [PtrWidth-1:0] w_ptr_q;
  logic [PtrWidth-1:0] head_q;
  logic w_beat_q;

  logic [MapcWbWidth-1:0] aw_index;
  logic [MapcWbWidth-1:0] head_index;
  logic aw_fire;
  logic w_fire;
  logic w_last_fire;
  logic b_fire;

  assign aw_index = aw_ptr_q[MapcWbWidth-1:0];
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
  // Each half-line RAM fetches its halves in W order into its own read register,
  // which drives W and holds until that beat is sent. The lower RAM refills while
  // W sends an upper half and the other way round, so a read depends on registers
  // alone and never on w_ready_i. The read addresses have their own registers to
  // keep the read mux fanout off the fetch decision.
  logic                   lower_full_q;
  logic                   upper_full_q;
  logic [   PtrWidth-1:0] lower_ptr_q;
  logic [   PtrWidth-1:0] upper_ptr_q;
  logic [MapcWbWidth-1:0] lower_index_q;
  logic [MapcWbWidth-1:0] upper_index_q;
  logic                   lower_fetch;
  logic                   upper_fetch;
  logic [   HalfBits-1:0] lower_rdata;
  logic [   HalfBits-1:0] upper_rdata;

  assign lower_fetch = !lower_full_q && (lower_ptr_q != tail_q)
                       && ready_q[lower_ptr_q[MapcWbWidth-1:0]];
  assign upper_fetch = !upper_full_q && (upper_ptr_q != tail_q)
                       && ready_q[upper_ptr_q[MapcWbWidth-1:0]];

  mw_ram_1r1w #(
      .Depth(MapcWbEntries),
      .Width(HalfBits)
  ) u_lower (
      .clk_i  (clk_i),
      .we_i   (capture_i),
      .waddr_i(capture_index_i),
      .wdata_i(capture_data_i[HalfBits-1:0]),
      .re_i   (lower_fetch),
      .raddr_i(lower_index_q),
      .rdata_o(lower_rdata)
  );

  mw_ram_1r1w #(
      .Depth(MapcWbEntries),
      .Width(HalfBits)
  ) u_upper (
      .clk_i  (clk_i),
      .we_i   (capture_i),
      .waddr_i(capture_index_i),
      .wdata_i(capture_data_i[MapcLineBits-1:HalfBits]),
      .re_i   (upper_fetch),
      .raddr_i(upper_index_q),
      .rdata_o(upper_rdata)
  );

  assign w_valid_o = (w_beat_q ? upper_full_q : lower_full_q) && (w_ptr_q != aw_ptr_q);

  always_comb begin
    w_o = '0;
    w_o.data = w_beat_q ? upper_rdata : lower_rdata;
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

  // Hold line address
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[alloc_index_o] <= alloc_line_i;
    end
  end

  // Track entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      ready_q       <= '0;
      tail_q        <= '0;
      aw_ptr_q      <= '0;
      w_ptr_q       <= '0;
      head_q        <= '0;
      w_beat_q      <= 1'b0;
      lower_full_q  <= 1'b0;
      upper_full_q  <= 1'b0;
      lower_ptr_q   <= '0;
      upper_ptr_q   <= '0;
      lower_index_q <= '0;
      upper_index_q <= '0;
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
        w_ptr_q <= w_ptr_q + 1'b1;
      end

      // Fetch each half once its register is free
      if (lower_fetch) begin
        lower_full_q  <= 1'b1;
        lower_ptr_q   <= lower_ptr_q + 1'b1;
        lower_index_q <= lower_index_q + 1'b1;
      end else if (w_fire && !w_beat_q) begin
        lower_full_q <= 1'b0;
      end
      if (upper_fetch) begin
        upper_full_q  <= 1'b1;
        upper_ptr_q   <= upper_ptr_q + 1'b1;
        upper_index_q <= upper_index_q + 1'b1;
      end else if (w_last_fire) begin
        upper_full_q <= 1'b0;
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
  `MW_ASSERT(a_lower_order,
             lower_ptr_q == (w_ptr_q + PtrWidth'(lower_full_q) + PtrWidth'(w_beat_q)))
  `MW_ASSERT(a_upper_order, upper_ptr_q == (w_ptr_q + PtrWidth'(upper_full_q)))
  `MW_ASSERT(
      a_read_index,
      (lower_index_q == lower_ptr_q[MapcWbWidth-1:0]) && (upper_index_q == upper_ptr_q[MapcWbWidth-1:0]))
  `MW_ASSERT_HANDSHAKE(a_aw_stable, aw_valid_o, aw_ready_i, aw_o)
  `MW_ASSERT_HANDSHAKE(a_w_stable, w_valid_o, w_ready_i, w_o)
  `MW_ASSERT(
      a_pointer_order,
      ((tail_q - aw_ptr_q) <= PtrWidth'(MapcWbEntries)) && ((aw_ptr_q - w_ptr_q) <= PtrWidth'(MapcWbEntries)) && ((w_ptr_q - head_q) <= PtrWidth'(MapcWbEntries)))

endmodule
