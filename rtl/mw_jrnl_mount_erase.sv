// Mount erase of unused metadata superblocks

module mw_jrnl_mount_erase
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Reads the metadata range only
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Erase count superblocks from first_sb on, in ring order
    input  logic               start_i,
    input  logic [SbWidth-1:0] first_sb_i,
    input  logic [SbWidth-1:0] count_i,
    output logic               busy_o,
    output logic               done_o,

    // Member masks, erases and bad blocks
    output logic                         mask_req_valid_o,
    output logic        [   SbWidth-1:0] mask_req_sb_o,
    input  logic                         mask_req_ready_i,
    input  logic                         mask_rsp_valid_i,
    input  logic        [MaxMembers-1:0] mask_rsp_i,
    output erase_req_t                   erase_o,
    output logic                         erase_valid_o,
    input  logic                         erase_ready_i,
    input  erase_done_t                  erase_done_i,
    input  logic                         erase_done_valid_i,
    output bbt_wr_t                      bbt_wr_o,
    output logic                         bbt_wr_valid_o,
    input  logic                         bbt_ready_i
);

  `include "mw_assert.svh"

  localparam int unsigned DieCount = MaxChannels * MaxDiesPerCh;

  typedef enum logic [2:0] {
    ErIdle,
    ErMask,
    ErMaskWait,
    ErIssue,
    ErWait,
    ErBad
  } erase_step_e;

  erase_step_e                   step_q;
  logic        [    SbWidth-1:0] sb_q;
  logic        [    SbWidth-1:0] left_q;
  logic        [ MaxMembers-1:0] mask_q;
  logic        [ MaxMembers-1:0] failed_q;
  logic        [   DieIdWidth:0] die_index_q;
  logic        [            5:0] open_q;
  logic        [  MaxPlanes-1:0] die_planes;
  logic                          erase_fire;
  logic        [MemberWidth-1:0] bad_member;
  logic                          bbt_fire;
  logic                          last_die;

  assign die_planes = mask_q[{die_index_q[DieIdWidth-1:0], 1'b0}+:MaxPlanes];
  assign erase_fire = erase_valid_o && erase_ready_i;
  assign bbt_fire   = bbt_wr_valid_o && bbt_ready_i;
  assign last_die   = (die_index_q == (DieIdWidth + 1)'(DieCount - 1));

  always_comb begin
    bad_member = '0;
    for (int m = MaxMembers - 1; m >= 0; m--) begin
      if (failed_q[m]) begin
        bad_member = MemberWidth'(m);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= ErIdle;
      sb_q        <= '0;
      left_q      <= '0;
      mask_q      <= '0;
      failed_q    <= '0;
      die_index_q <= '0;
      open_q      <= '0;
      done_o      <= 1'b0;
    end else begin
      done_o <= 1'b0;
      open_q <= open_q + 6'(erase_fire) - 6'(erase_done_valid_i);
      if (erase_done_valid_i && (erase_done_i.status != DieOk)) begin
        failed_q[{
          erase_done_i.tag[DieIdWidth-1:0], 1'b0
        }+:MaxPlanes] <= failed_q[{erase_done_i.tag[DieIdWidth-1:0], 1'b0}+:MaxPlanes] |
            erase_done_i.fail_mask;
      end

      unique case (step_q)
        ErIdle: begin
          if (start_i) begin
            sb_q   <= first_sb_i;
            left_q <= count_i;
            if (count_i == '0) begin
              done_o <= 1'b1;
            end else begin
              step_q <= ErMask;
            end
          end
        end
        ErMask: begin
          failed_q <= '0;
          if (mask_req_ready_i) begin
            step_q <= ErMaskWait;
          end
        end
        ErMaskWait: begin
          if (mask_rsp_valid_i) begin
            mask_q      <= mask_rsp_i;
            die_index_q <= '0;
            step_q      <= ErIssue;
          end
        end
        ErIssue: begin
          if (erase_fire || (die_planes == '0)) begin
            die_index_q <= die_index_q + 1'b1;
            if (last_die) begin
              step_q <= ErWait;
            end
          end
        end
        ErWait: begin
          if ((open_q == '0) && !erase_done_valid_i) begin
            step_q <= ErBad;
          end
        end
        default: begin
          // Mark the failed members, then go on with the next superblock
          if (bbt_fire) begin
            failed_q[bad_member] <= 1'b0;
          end
          if (failed_q == '0) begin
            sb_q   <= (sb_q == cfg_i.meta_sb_last) ? cfg_i.meta_sb_first : sb_q + 1'b1;
            left_q <= left_q - 1'b1;
            if (left_q == SbWidth'(1)) begin
              step_q <= ErIdle;
              done_o <= 1'b1;
            end else begin
              step_q <= ErMask;
            end
          end
        end
      endcase
    end
  end

  assign mask_req_valid_o = (step_q == ErMask);
  assign mask_req_sb_o = sb_q;

  always_comb begin
    erase_o            = '0;
    erase_o.tag        = OpTagWidth'(die_index_q[DieIdWidth-1:0]);
    erase_o.ch         = die_index_q[DieIdWidth-1:DieWidth];
    erase_o.die        = die_index_q[DieWidth-1:0];
    erase_o.plane_mask = die_planes;
    erase_o.block      = sb_q;
  end

  assign erase_valid_o = (step_q == ErIssue) && (die_planes != '0);
  assign bbt_wr_o = '{block: sb_q, member: bad_member, bad: 1'b1};
  assign bbt_wr_valid_o = (step_q == ErBad) && (failed_q != '0);
  assign busy_o = (step_q != ErIdle);

  logic unused_tag;
  assign unused_tag = ^erase_done_i.tag[OpTagWidth-1:DieIdWidth];

  `MW_ASSERT_HANDSHAKE(a_erase_handshake, erase_valid_o, erase_ready_i, erase_o)
  `MW_ASSERT_HANDSHAKE(a_bbt_handshake, bbt_wr_valid_o, bbt_ready_i, bbt_wr_o)
  `MW_ASSERT_HANDSHAKE(a_mask_handshake, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT(a_erase_open_bound, open_q <= 6'(DieCount))
  `MW_ASSERT(a_done_expected, !(erase_done_valid_i && (open_q == '0)))
  `MW_ASSERT(
      a_erase_in_range,
      !erase_valid_o || ((erase_o.block >= cfg_i.meta_sb_first) && (erase_o.block <= cfg_i.meta_sb_last)))

endmodule
