// Recovery directory clear

module mw_jrnl_mount_clear
  import mw_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    // Reads the partition ranges and the directory figures only
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t       cfg_i,
    input mount_cfg_t mcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic start_i,
    input  logic journal_i,
    output logic done_o,

    // Write channels of m_axi
    output logic [AddrWidth-1:0] aw_addr_o,
    output logic [          7:0] aw_len_o,
    output logic                 aw_valid_o,
    input  logic                 aw_ready_i,
    output logic                 w_valid_o,
    output logic                 w_last_o,
    input  logic                 w_ready_i,
    input  logic                 b_valid_i
);

  `include "mw_assert.svh"

  localparam int unsigned ZeroBurst = 16;
  localparam int unsigned ZeroOpenMax = 8;
  // Beats of the largest range, the journal slots at a 31-bit key
  localparam int unsigned LeftWidth = JrnlKeyMax;
  localparam int unsigned RangeLast = 6;

  logic                 zeroing_q;
  logic                 journal_q;
  logic [          2:0] range_q;
  logic [AddrWidth-1:0] zero_addr_q;
  logic [LeftWidth-1:0] zero_left_q;
  logic [AddrWidth-1:0] range_addr;
  logic [LeftWidth-1:0] range_beats;
  logic                 zero_ready;
  logic                 zero_idle;
  logic                 zero_issue;
  logic [          7:0] zero_len;

  // Ranges in turn: small slots, bitmap slots of each partition, map slots of
  // each partition, journal slots
  always_comb begin
    range_addr  = mcfg_i.small_base;
    range_beats = '0;
    unique case (range_q)
      3'd0: begin
        range_addr  = mcfg_i.small_base;
        range_beats = LeftWidth'(16);
      end
      3'd1, 3'd2: begin
        if (cfg_i.part[range_q[1]].enable) begin
          range_addr = mcfg_i.bitmap_slot_base + (AddrWidth'(cfg_i.part[range_q[1]].sb_first) << 8);
          range_beats = (LeftWidth'(cfg_i.part[range_q[1]].sb_last) -
                         LeftWidth'(cfg_i.part[range_q[1]].sb_first) + 1'b1) << 4;
        end
      end
      3'd3, 3'd4: begin
        if (mcfg_i.map_on[range_q[0]]) begin
          range_addr = mcfg_i.map_slot_base + (AddrWidth'(mcfg_i.seg_first[range_q[0]]) << 4);
          range_beats = LeftWidth'(mcfg_i.seg_last[range_q[0]]) -
                        LeftWidth'(mcfg_i.seg_first[range_q[0]]) + 1'b1;
        end
      end
      default: begin
        range_addr  = mcfg_i.jrnl_slot_base;
        range_beats = LeftWidth'(mcfg_i.jrnl_mask >> 1) + 1'b1;
      end
    endcase
  end

  // Keep each burst inside its 256-byte block, because map slot ranges start
  // on any slot and a burst must not cross 4 KiB
  logic [4:0] to_boundary;

  assign to_boundary = 5'(ZeroBurst) - {1'b0, zero_addr_q[7:4]};
  assign zero_len = (zero_left_q >= LeftWidth'(to_boundary)) ? 8'(to_boundary - 1'b1) :
                                                               8'(zero_left_q - 1'b1);

  // The first pass ends before the journal slots, the second clears only them
  logic [2:0] range_end;

  assign range_end = journal_q ? 3'(RangeLast) : 3'(RangeLast - 1);
  assign done_o = zeroing_q && (range_q == range_end) && (zero_left_q == '0) && zero_idle;
  assign zero_issue = zeroing_q && !start_i && zero_ready && (zero_left_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroing_q   <= 1'b0;
      journal_q   <= 1'b0;
      range_q     <= '0;
      zero_addr_q <= '0;
      zero_left_q <= '0;
    end else begin
      if (start_i) begin
        zeroing_q   <= 1'b1;
        journal_q   <= journal_i;
        range_q     <= journal_i ? 3'(RangeLast - 1) : '0;
        zero_left_q <= '0;
      end else if (done_o) begin
        zeroing_q <= 1'b0;
      end else if (zeroing_q && zero_ready && (zero_left_q == '0) && (range_q != range_end)) begin
        // Take the next range
        zero_addr_q <= range_addr;
        zero_left_q <= range_beats;
        range_q     <= range_q + 1'b1;
      end

      // Step past the burst just issued
      if (zero_issue) begin
        zero_addr_q <= zero_addr_q + ((AddrWidth'(zero_len) + 1'b1) << 4);
        zero_left_q <= zero_left_q - LeftWidth'(zero_len) - 1'b1;
      end
    end
  end

  mw_jrnl_mount_zero #(
      .OpenMax(ZeroOpenMax)
  ) u_zero (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .issue_i   (zero_issue),
      .addr_i    (zero_addr_q),
      .len_i     (zero_len),
      .ready_o   (zero_ready),
      .idle_o    (zero_idle),
      .aw_addr_o (aw_addr_o),
      .aw_len_o  (aw_len_o),
      .aw_valid_o(aw_valid_o),
      .aw_ready_i(aw_ready_i),
      .w_valid_o (w_valid_o),
      .w_last_o  (w_last_o),
      .w_ready_i (w_ready_i),
      .b_valid_i (b_valid_i)
  );

  `MW_ASSERT(a_start_idle, !(start_i && zeroing_q))

endmodule
