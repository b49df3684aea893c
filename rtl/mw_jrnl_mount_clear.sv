// Recovery directory clear

module mw_jrnl_mount_clear
  import mw_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    // Reads the scratch base and the partition ranges only
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t       cfg_i,
    input mount_cfg_t mcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic start_i,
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
  localparam int unsigned JournalBeats = (1 << JrnlSlotWidth) / 2;

  logic                 zeroing_q;
  logic [          2:0] range_q;
  logic [AddrWidth-1:0] zero_addr_q;
  logic [         17:0] zero_left_q;
  logic [AddrWidth-1:0] range_addr;
  logic [         17:0] range_beats;
  logic                 zero_aw_valid_q;
  logic [          7:0] zero_len_q;
  logic                 zero_w_active_q;
  logic [          7:0] zero_w_left_q;
  logic [          4:0] zero_open_q;
  logic                 zero_aw_fire;
  logic                 zero_w_fire;

  // Ranges in turn: small slots, bitmap slots of each partition, journal slots, map slots
  always_comb begin
    range_addr  = cfg_i.scratch_base;
    range_beats = '0;
    unique case (range_q)
      3'd0: begin
        range_addr  = cfg_i.scratch_base + DirSmallOffset;
        range_beats = 18'd16;
      end
      3'd1, 3'd2: begin
        if (cfg_i.part[range_q[1]].enable) begin
          range_addr  = cfg_i.scratch_base + DirBitmapOffset +
                        (AddrWidth'(cfg_i.part[range_q[1]].sb_first) << 8);
          range_beats = (18'(cfg_i.part[range_q[1]].sb_last) -
                         18'(cfg_i.part[range_q[1]].sb_first) + 18'd1) << 4;
        end
      end
      3'd3: begin
        range_addr  = cfg_i.scratch_base + DirJournalOffset;
        range_beats = 18'(JournalBeats);
      end
      default: begin
        range_addr  = cfg_i.scratch_base + DirMapOffset;
        range_beats = 18'(mcfg_i.map_slots);
      end
    endcase
  end

  assign zero_aw_fire = zero_aw_valid_q && aw_ready_i;
  assign zero_w_fire = zero_w_active_q && w_ready_i;
  assign done_o = zeroing_q && (range_q == 3'd5) && (zero_left_q == '0) && !zero_aw_valid_q &&
                  !zero_w_active_q && (zero_open_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroing_q       <= 1'b0;
      range_q         <= '0;
      zero_addr_q     <= '0;
      zero_left_q     <= '0;
      zero_aw_valid_q <= 1'b0;
      zero_len_q      <= '0;
      zero_w_active_q <= 1'b0;
      zero_w_left_q   <= '0;
      zero_open_q     <= '0;
    end else begin
      zero_open_q <= zero_open_q + 5'(zero_aw_fire) - 5'(b_valid_i);
      if (start_i) begin
        zeroing_q   <= 1'b1;
        range_q     <= '0;
        zero_left_q <= '0;
      end else if (done_o) begin
        zeroing_q <= 1'b0;
      end else if (zeroing_q && !zero_aw_valid_q && !zero_w_active_q &&
                   (zero_open_q < 5'(ZeroOpenMax))) begin
        // Take the next range, or issue the next burst of this one
        if ((zero_left_q == '0) && (range_q != 3'd5)) begin
          zero_addr_q <= range_addr;
          zero_left_q <= range_beats;
          range_q     <= range_q + 1'b1;
        end else if (zero_left_q != '0) begin
          zero_aw_valid_q <= 1'b1;
          zero_len_q      <= (zero_left_q >= 18'(ZeroBurst)) ? 8'(ZeroBurst - 1) :
                                                                8'(zero_left_q - 1'b1);
        end
      end
      if (zero_aw_fire) begin
        zero_aw_valid_q <= 1'b0;
        zero_w_active_q <= 1'b1;
        zero_w_left_q   <= zero_len_q;
        zero_addr_q     <= zero_addr_q + (AddrWidth'(zero_len_q) + 1'b1) * AddrWidth'(16);
        zero_left_q     <= zero_left_q - 18'(zero_len_q) - 1'b1;
      end
      if (zero_w_fire) begin
        zero_w_left_q <= zero_w_left_q - 1'b1;
        if (zero_w_left_q == '0) begin
          zero_w_active_q <= 1'b0;
        end
      end
    end
  end

  assign aw_addr_o  = zero_addr_q;
  assign aw_len_o   = zero_len_q;
  assign aw_valid_o = zero_aw_valid_q;
  assign w_valid_o  = zero_w_active_q;
  assign w_last_o   = (zero_w_left_q == '0);

  `MW_ASSERT(a_zero_b_expected, !(b_valid_i && (zero_open_q == '0)))
  `MW_ASSERT(a_open_bounded, zero_open_q <= 5'(ZeroOpenMax))

endmodule
