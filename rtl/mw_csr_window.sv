// Superblock window and bad-block load

module mw_csr_window
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic [AxilAddrWidth-1:0] wr_addr_i,
    input  logic [AxilDataWidth-1:0] wr_data_i,
    input  logic                     wr_apply_i,
    output logic                     wr_known_o,
    output logic                     wr_refused_o,
    output logic                     wr_hold_o,
    output logic                     wr_done_o,

    input  logic [AxilAddrWidth-1:0] rd_addr_i,
    output logic                     rd_known_o,
    output logic [AxilDataWidth-1:0] rd_data_o,

    output logic                    info_req_valid_o,
    output logic      [SbWidth-1:0] info_req_sb_o,
    input  logic                    info_rsp_valid_i,
    input  sb_entry_t               info_rsp_i,

    output logic                  mask_req_valid_o,
    output logic [   SbWidth-1:0] mask_req_sb_o,
    input  logic                  mask_req_ready_i,
    input  logic                  mask_rsp_valid_i,
    input  logic [MaxMembers-1:0] mask_rsp_i,

    output bbt_wr_t bbt_wr_o,
    output logic    bbt_wr_valid_o,
    input  logic    bbt_ready_i
);

  `include "mw_assert.svh"

  localparam logic [AxilAddrWidth-1:0] RegSbInfoSel = 12'h180;
  localparam logic [AxilAddrWidth-1:0] RegSbInfoCount = 12'h184;
  localparam logic [AxilAddrWidth-1:0] RegSbInfoCap = 12'h188;
  localparam logic [AxilAddrWidth-1:0] RegSbInfoState = 12'h18C;
  localparam logic [AxilAddrWidth-1:0] RegSbInfoErase = 12'h190;
  localparam logic [AxilAddrWidth-1:0] RegSbInfoMaskLo = 12'h194;
  localparam logic [AxilAddrWidth-1:0] RegSbInfoMaskHi = 12'h198;
  localparam logic [AxilAddrWidth-1:0] RegBbtEntry = 12'h1A0;

  logic      [   SbWidth-1:0] info_sel_q;
  sb_entry_t                  info_q;
  logic      [MaxMembers-1:0] mask_q;
  logic                       info_busy_q;
  logic                       info_req_q;
  logic                       mask_req_q;
  logic                       info_got_q;
  logic                       mask_got_q;
  bbt_wr_t                    bbt_q;
  logic                       bbt_valid_q;

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------

  logic                       start_info;
  logic                       start_bbt;
  logic                       info_done;
  logic                       bbt_done;

  always_comb begin
    wr_known_o   = 1'b1;
    wr_refused_o = 1'b0;
    unique case (wr_addr_i)
      RegSbInfoSel: ;
      RegBbtEntry: wr_refused_o = enable_i;
      RegSbInfoCount, RegSbInfoCap, RegSbInfoState, RegSbInfoErase, RegSbInfoMaskLo,
      RegSbInfoMaskHi:
      wr_refused_o = 1'b1;
      default: wr_known_o = 1'b0;
    endcase
  end

  assign start_info = wr_apply_i && (wr_addr_i == RegSbInfoSel);
  assign start_bbt  = wr_apply_i && (wr_addr_i == RegBbtEntry);
  assign info_done  = info_busy_q && info_got_q && mask_got_q;
  assign bbt_done   = bbt_valid_q && bbt_ready_i;
  assign wr_hold_o  = start_info || start_bbt;
  assign wr_done_o  = info_done || bbt_done;

  // ---------------------------------------------------------------------------
  // Lookups and the bad-block entry
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_sel_q  <= '0;
      info_q      <= '0;
      mask_q      <= '0;
      info_busy_q <= 1'b0;
      info_req_q  <= 1'b0;
      mask_req_q  <= 1'b0;
      info_got_q  <= 1'b0;
      mask_got_q  <= 1'b0;
      bbt_q       <= '0;
      bbt_valid_q <= 1'b0;
    end else begin
      info_req_q <= 1'b0;

      // Launch both lookups
      if (start_info) begin
        info_sel_q  <= wr_data_i[SbWidth-1:0];
        info_busy_q <= 1'b1;
        info_req_q  <= 1'b1;
        mask_req_q  <= 1'b1;
        info_got_q  <= 1'b0;
        mask_got_q  <= 1'b0;
      end else if (info_done) begin
        info_busy_q <= 1'b0;
      end
      if (mask_req_q && mask_req_ready_i) begin
        mask_req_q <= 1'b0;
      end

      // Latch the answers
      if (info_busy_q && info_rsp_valid_i) begin
        info_q     <= info_rsp_i;
        info_got_q <= 1'b1;
      end
      if (info_busy_q && mask_rsp_valid_i) begin
        mask_q     <= mask_rsp_i;
        mask_got_q <= 1'b1;
      end

      // Offer one bad-block entry
      if (start_bbt) begin
        bbt_q.block  <= wr_data_i[BlockWidth-1:0];
        bbt_q.member <= wr_data_i[16+:MemberWidth];
        bbt_q.bad    <= wr_data_i[31];
        bbt_valid_q  <= 1'b1;
      end else if (bbt_done) begin
        bbt_valid_q <= 1'b0;
      end
    end
  end

  assign info_req_valid_o = info_req_q;
  assign info_req_sb_o    = info_sel_q;
  assign mask_req_valid_o = mask_req_q;
  assign mask_req_sb_o    = info_sel_q;
  assign bbt_wr_o         = bbt_q;
  // Offer the entry only while the table is ready, because the table takes
  // every valid beat outside its clearing sweep.
  assign bbt_wr_valid_o   = bbt_valid_q && bbt_ready_i;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  always_comb begin
    rd_data_o  = '0;
    rd_known_o = 1'b1;
    unique case (rd_addr_i)
      RegSbInfoSel:    rd_data_o[SbWidth-1:0] = info_sel_q;
      RegSbInfoCount:  rd_data_o[ValidCountWidth-1:0] = info_q.count;
      RegSbInfoCap:    rd_data_o[ValidCountWidth-1:0] = info_q.capacity;
      RegSbInfoState: begin
        rd_data_o[2:0]  = info_q.state;
        rd_data_o[4]    = info_q.part;
        rd_data_o[10:8] = info_q.owner;
      end
      RegSbInfoErase:  rd_data_o[EraseCountWidth-1:0] = info_q.erase_count;
      RegSbInfoMaskLo: rd_data_o = mask_q[31:0];
      RegSbInfoMaskHi: rd_data_o = mask_q[63:32];
      RegBbtEntry: begin
        rd_data_o[BlockWidth-1:0]  = bbt_q.block;
        rd_data_o[16+:MemberWidth] = bbt_q.member;
        rd_data_o[31]              = bbt_q.bad;
      end
      default:         rd_known_o = 1'b0;
    endcase
  end

  // The close sequence and a victim's RETIRING mark are not shown, and the gaps of BBT_ENTRY are ignored
  logic unused_bits;
  assign unused_bits = ^{
    info_q.was_retiring, info_q.close_seq, wr_data_i[30:16+MemberWidth], wr_data_i[15:BlockWidth]
  };

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_mask_hold, mask_req_q, mask_req_ready_i, info_sel_q)
  `MW_ASSERT_HANDSHAKE(a_bbt_hold, bbt_valid_q, bbt_ready_i, bbt_q)
  `MW_ASSERT(a_bbt_only_ready, bbt_wr_valid_o |-> bbt_ready_i)
  `MW_ASSERT_PAST(a_info_pulse, $past(info_req_q) |-> !info_req_q)
  `MW_ASSERT(a_one_wait, !(info_busy_q && bbt_valid_q))
  `MW_ASSERT(a_start_quiet, (start_info || start_bbt) |-> !(info_busy_q || bbt_valid_q))

  `MW_ASSERT_KNOWN(a_known_starts, {info_req_q, mask_req_q, bbt_valid_q})

endmodule
