// Journal ring writes

module mw_jrnl_ring
  import mw_pkg::*;
#(
    parameter int unsigned RecordsPerUnit = 256,
    parameter int unsigned RingUnitWidth = 2,
    parameter int unsigned FifoDepth = 16,
    parameter int unsigned JournalBurst = 16,
    parameter int unsigned MaxWrites = 16,
    localparam int unsigned FillWidth = $clog2(RecordsPerUnit + 1),
    localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [AddrWidth-1:0] ring_base_i,
    input logic                 fmt_busy_i,
    input logic                 restart_i,

    // Records and pads waiting in the beat buffer
    input logic [FifoCountWidth-1:0] level_i,

    // Format zeroing
    input  logic                    zero_valid_i,
    input  logic [   AddrWidth-1:0] zero_addr_i,
    input  logic [             8:0] zero_beats_i,
    input  logic [AxiStrbWidth-1:0] zero_first_strb_i,
    input  logic [AxiStrbWidth-1:0] zero_last_strb_i,
    output logic                    zero_take_o,
    output logic                    zero_idle_o,

    // Progress of the writes for the unit bookkeeping
    output logic                     engine_free_o,
    output logic                     writes_idle_o,
    output logic                     aw_fire_o,
    output logic                     aw_journal_o,
    output logic [RingUnitWidth-1:0] aw_unit_o,
    output logic                     w_fire_o,
    output logic                     w_journal_o,
    output logic [RingUnitWidth-1:0] w_unit_o,
    output logic                     b_fire_o,
    output logic [RingUnitWidth-1:0] b_unit_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i
);

  `include "mw_assert.svh"

  localparam int unsigned PosWidth = RingUnitWidth + FillWidth - 1;
  localparam int unsigned WritesOpenWidth = $clog2(MaxWrites + 1);
  localparam int unsigned BurstCountWidth = 9;

  // ---------------------------------------------------------------------------
  // Write engine: one burst at a time, W beats after the AW handshake
  // ---------------------------------------------------------------------------

  logic journal_take;
  logic [8:0] journal_beats;
  logic [PosWidth-1:0] write_pos_q;
  logic [FillWidth-1:0] beats_to_unit_end;

  logic aw_valid_q;
  axi_ax_t aw_q;
  logic w_active_q;
  logic [8:0] w_left_q;
  logic w_first_q;
  logic [AxiStrbWidth-1:0] w_first_strb_q;
  logic [AxiStrbWidth-1:0] w_last_strb_q;
  logic [8:0] aw_beats_q;
  logic [AxiStrbWidth-1:0] aw_first_strb_q;
  logic [AxiStrbWidth-1:0] aw_last_strb_q;
  logic [BurstCountWidth-1:0] zero_bursts_q;
  logic w_last;
  logic [AxiStrbWidth-1:0] w_strb;
  logic alive_q;
  logic [WritesOpenWidth-1:0] writes_open_q;

  // Hold the response channels closed while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Keep at most MaxWrites bursts open on m_axi, as the interface allows a client
  assign engine_free_o = !aw_valid_q && !w_active_q && (writes_open_q < WritesOpenWidth'(MaxWrites));
  assign beats_to_unit_end = FillWidth'(RecordsPerUnit) - FillWidth'(write_pos_q[FillWidth-2:0]);

  always_comb begin
    journal_beats = 9'(level_i);
    if (journal_beats > 9'(JournalBurst)) begin
      journal_beats = 9'(JournalBurst);
    end
    if (journal_beats > 9'(beats_to_unit_end)) begin
      journal_beats = 9'(beats_to_unit_end);
    end
  end

  assign zero_take_o = engine_free_o && fmt_busy_i && zero_valid_i;
  assign journal_take = engine_free_o && !fmt_busy_i && (level_i != '0);
  assign aw_fire_o = aw_valid_q && axi_rsp_i.aw_ready;
  assign aw_unit_o = aw_q.id[RingUnitWidth-1:0];
  assign w_last = (w_left_q == 9'd1);
  assign w_strb = (w_first_q ? w_first_strb_q : '1) & (w_last ? w_last_strb_q : '1);
  assign w_fire_o = w_active_q && axi_rsp_i.w_ready;
  assign b_fire_o = axi_rsp_i.b_valid && alive_q;
  assign b_unit_o = axi_rsp_i.b.id[RingUnitWidth-1:0];
  assign zero_idle_o = engine_free_o && (zero_bursts_q == '0);

  always_ff @(posedge clk_i) begin
    if (zero_take_o) begin
      aw_q.id         <= '0;
      aw_q.addr       <= zero_addr_i;
      aw_q.len        <= 8'(zero_beats_i - 1'b1);
      aw_beats_q      <= zero_beats_i;
      aw_first_strb_q <= zero_first_strb_i;
      aw_last_strb_q  <= zero_last_strb_i;
    end else if (journal_take) begin
      aw_q.id         <= AxiIdWidth'(write_pos_q[PosWidth-1:FillWidth-1]);
      aw_q.addr       <= ring_base_i + (AddrWidth'(write_pos_q) << 4);
      aw_q.len        <= 8'(journal_beats - 1'b1);
      aw_beats_q      <= journal_beats;
      aw_first_strb_q <= '1;
      aw_last_strb_q  <= '1;
    end
    aw_q.size  <= 3'd4;
    aw_q.burst <= AxiBurstIncr;
    if (aw_fire_o) begin
      w_unit_o       <= aw_unit_o;
      w_first_strb_q <= aw_first_strb_q;
      w_last_strb_q  <= aw_last_strb_q;
    end
  end

  // Count open write bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open_q <= '0;
    end else begin
      writes_open_q <= writes_open_q + WritesOpenWidth'(aw_fire_o) - WritesOpenWidth'(b_fire_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q    <= 1'b0;
      aw_journal_o  <= 1'b0;
      w_active_q    <= 1'b0;
      w_journal_o   <= 1'b0;
      w_left_q      <= '0;
      w_first_q     <= 1'b0;
      write_pos_q   <= '0;
      zero_bursts_q <= '0;
    end else begin
      if (zero_take_o || journal_take) begin
        aw_valid_q   <= 1'b1;
        aw_journal_o <= journal_take;
      end else if (aw_fire_o) begin
        aw_valid_q <= 1'b0;
      end
      if (journal_take) begin
        write_pos_q <= write_pos_q + PosWidth'(journal_beats);
      end else if (restart_i) begin
        write_pos_q <= '0;
      end
      if (aw_fire_o) begin
        w_active_q  <= 1'b1;
        w_journal_o <= aw_journal_o;
        w_left_q    <= aw_beats_q;
        w_first_q   <= 1'b1;
      end else if (w_fire_o) begin
        w_left_q  <= w_left_q - 1'b1;
        w_first_q <= 1'b0;
        if (w_last) begin
          w_active_q <= 1'b0;
        end
      end
      zero_bursts_q <= zero_bursts_q + BurstCountWidth'(aw_fire_o && !aw_journal_o) -
                       BurstCountWidth'(b_fire_o && fmt_busy_i);
    end
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w.strb   = w_strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.w_valid  = w_active_q;
    axi_req_o.b_ready  = alive_q;
    axi_req_o.r_ready  = alive_q;
  end

  assign writes_idle_o = !aw_valid_q && !w_active_q && (writes_open_q == '0);

  // Read and write-response channels carry nothing but the IDs of the bursts
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.ar_ready, axi_rsp_i.r, axi_rsp_i.r_valid, axi_rsp_i.b.resp,
                        axi_rsp_i.b.id[AxiIdWidth-1:RingUnitWidth]};

  `MW_ASSERT_HANDSHAKE(a_aw_handshake, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `MW_ASSERT_HANDSHAKE(a_w_handshake, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)
  `MW_ASSERT(a_writes_open_bound, writes_open_q <= WritesOpenWidth'(MaxWrites))
  `MW_ASSERT(a_no_stray_b, !(b_fire_o && writes_open_q == '0))
  `MW_ASSERT(
      a_burst_in_page,
      !axi_req_o.aw_valid || ({1'b0, axi_req_o.aw.addr[11:4]} + {1'b0, axi_req_o.aw.len} < 9'd256))
  `MW_ASSERT(a_b_expected, !(b_fire_o && fmt_busy_i && (zero_bursts_q == '0)))

endmodule
