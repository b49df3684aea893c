// Superblock erase engine

module mw_jrnl_erase
  import mw_pkg::*;
#(
    localparam int unsigned CtxWidth = 2,
    localparam int unsigned MemberCountWidth = MemberWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Superblocks to erase
    input  logic [ SbWidth-1:0] req_sb_i,
    input  logic                req_mark_i,
    input  logic [CtxWidth-1:0] req_ctx_i,
    input  logic                req_valid_i,
    output logic                req_ready_o,

    // Finished superblocks with their good members after the erase
    output logic [         SbWidth-1:0] done_sb_o,
    output logic [        CtxWidth-1:0] done_ctx_o,
    output logic [MemberCountWidth-1:0] done_members_o,
    output logic [      MaxMembers-1:0] done_mask_o,
    output logic                        done_failed_o,
    output logic                        done_valid_o,
    input  logic                        done_ready_i,
    output logic                        idle_o,

    // Mask lookups of another unit, served between our own
    input  logic               ext_mask_req_valid_i,
    input  logic [SbWidth-1:0] ext_mask_req_sb_i,
    output logic               ext_mask_req_ready_o,
    output logic               ext_mask_rsp_valid_o,

    // Member masks, erases and the bad-block table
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

  localparam int unsigned Window = 4;
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned OutWidth = DieIdWidth + 1;

  typedef enum logic [1:0] {
    IssueIdle,
    IssueMask,
    IssueDies
  } issue_step_e;

  typedef enum logic [2:0] {
    MaskIdle,
    MaskOwnReq,
    MaskOwnWait,
    MaskExtReq,
    MaskExtWait
  } mask_step_e;

  issue_step_e                  issue_q;
  mask_step_e                   mask_step_q;
  logic        [ SlotWidth-1:0] issue_slot_q;
  logic        [MaxMembers-1:0] issue_mask_q;
  logic        [  DieIdWidth:0] die_index_q;
  logic        [ MaxPlanes-1:0] die_planes;
  logic                         die_step;
  logic                         last_die;
  logic                         erase_fire;
  logic                         req_fire;

  logic        [    Window-1:0] slot_valid_q;
  logic        [    Window-1:0] slot_issued_q;
  logic        [    Window-1:0] slot_mark_q;
  logic        [   SbWidth-1:0] slot_sb_q     [Window];
  logic        [  CtxWidth-1:0] slot_ctx_q    [Window];
  logic        [MaxMembers-1:0] slot_mask_q   [Window];
  logic        [MaxMembers-1:0] slot_fail_q   [Window];
  logic        [  OutWidth-1:0] slot_out_q    [Window];

  logic                         free_any;
  logic        [ SlotWidth-1:0] free_slot;
  logic        [ SlotWidth-1:0] answer_slot;
  logic        [DieIdWidth-1:0] answer_die;
  logic        [ MaxPlanes-1:0] answer_planes;

  // Lowest free slot
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int w = Window - 1; w >= 0; w--) begin
      if (!slot_valid_q[w]) begin
        free_any  = 1'b1;
        free_slot = SlotWidth'(w);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: mask lookup, then one erase per die with good members
  // ---------------------------------------------------------------------------

  assign req_ready_o = (issue_q == IssueIdle) && free_any;
  assign req_fire = req_valid_i && req_ready_o;

  assign die_planes = issue_mask_q[{die_index_q[DieIdWidth-1:0], 1'b0}+:MaxPlanes];
  assign erase_valid_o = (issue_q == IssueDies) && (die_planes != '0);
  assign erase_fire = erase_valid_o && erase_ready_i;
  assign die_step = (issue_q == IssueDies) && (erase_fire || (die_planes == '0));
  assign last_die = (die_index_q == (DieIdWidth + 1)'(MaxDies - 1));

  always_comb begin
    erase_o            = '0;
    erase_o.tag        = {1'b0, issue_slot_q, die_index_q[DieIdWidth-1:0]};
    erase_o.ch         = die_index_q[DieIdWidth-1:DieWidth];
    erase_o.die        = die_index_q[DieWidth-1:0];
    erase_o.plane_mask = die_planes;
    erase_o.block      = BlockWidth'(slot_sb_q[issue_slot_q]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= IssueIdle;
      issue_slot_q <= '0;
      issue_mask_q <= '0;
      die_index_q  <= '0;
    end else begin
      unique case (issue_q)
        IssueIdle: begin
          if (req_fire) begin
            issue_slot_q <= free_slot;
            issue_q      <= IssueMask;
          end
        end
        IssueMask: begin
          if ((mask_step_q == MaskOwnWait) && mask_rsp_valid_i) begin
            issue_mask_q <= mask_rsp_i;
            die_index_q  <= '0;
            issue_q      <= IssueDies;
          end
        end
        default: begin
          if (die_step) begin
            die_index_q <= die_index_q + 1'b1;
            if (last_die) begin
              issue_q <= IssueIdle;
            end
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Mask port: our own lookup first, then the other unit's
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_step_q <= MaskIdle;
    end else begin
      unique case (mask_step_q)
        MaskIdle: begin
          if (issue_q == IssueMask) begin
            mask_step_q <= MaskOwnReq;
          end else if (ext_mask_req_valid_i) begin
            mask_step_q <= MaskExtReq;
          end
        end
        MaskOwnReq: begin
          if (mask_req_ready_i) begin
            mask_step_q <= MaskOwnWait;
          end
        end
        MaskExtReq: begin
          if (mask_req_ready_i) begin
            mask_step_q <= MaskExtWait;
          end
        end
        default: begin
          if (mask_rsp_valid_i) begin
            mask_step_q <= MaskIdle;
          end
        end
      endcase
    end
  end

  assign mask_req_valid_o = (mask_step_q == MaskOwnReq) || (mask_step_q == MaskExtReq);
  assign mask_req_sb_o = (mask_step_q == MaskOwnReq) ? slot_sb_q[issue_slot_q] : ext_mask_req_sb_i;
  assign ext_mask_req_ready_o = (mask_step_q == MaskExtReq) && mask_req_ready_i;
  assign ext_mask_rsp_valid_o = (mask_step_q == MaskExtWait) && mask_rsp_valid_i;

  // ---------------------------------------------------------------------------
  // Slots: erases in flight and failed members
  // ---------------------------------------------------------------------------

  // A failure without a plane mask fails every plane the erase carried
  assign answer_slot = erase_done_i.tag[DieIdWidth+:SlotWidth];
  assign answer_die = erase_done_i.tag[DieIdWidth-1:0];
  assign answer_planes = (erase_done_i.fail_mask != '0) ? erase_done_i.fail_mask : '1;

  logic                 finish_q;
  logic [SlotWidth-1:0] finish_slot_q;
  logic                 done_fire;

  assign done_fire = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_issued_q <= '0;
      slot_mark_q   <= '0;
      for (int w = 0; w < Window; w++) begin
        slot_sb_q[w]   <= '0;
        slot_ctx_q[w]  <= '0;
        slot_mask_q[w] <= '0;
        slot_fail_q[w] <= '0;
        slot_out_q[w]  <= '0;
      end
    end else begin
      // Open a slot with the request
      if (req_fire) begin
        slot_valid_q[free_slot]  <= 1'b1;
        slot_issued_q[free_slot] <= 1'b0;
        slot_mark_q[free_slot]   <= req_mark_i;
        slot_sb_q[free_slot]     <= req_sb_i;
        slot_ctx_q[free_slot]    <= req_ctx_i;
        slot_fail_q[free_slot]   <= '0;
      end
      if ((issue_q == IssueMask) && (mask_step_q == MaskOwnWait) && mask_rsp_valid_i) begin
        slot_mask_q[issue_slot_q] <= mask_rsp_i;
      end
      if (die_step && last_die) begin
        slot_issued_q[issue_slot_q] <= 1'b1;
      end

      // Count erases in flight
      for (int w = 0; w < Window; w++) begin
        slot_out_q[w] <= slot_out_q[w] + OutWidth'(erase_fire && (issue_slot_q == SlotWidth'(w))) -
                         OutWidth'(erase_done_valid_i && (answer_slot == SlotWidth'(w)));
      end

      // Collect failed members
      if (erase_done_valid_i && (erase_done_i.status != DieOk)) begin
        slot_fail_q[answer_slot][{
          answer_die, 1'b0
        }+:MaxPlanes] <= slot_fail_q[answer_slot][{answer_die, 1'b0}+:MaxPlanes] |
            (answer_planes & slot_mask_q[answer_slot][{answer_die, 1'b0}+:MaxPlanes]);
      end

      if (done_fire) begin
        slot_valid_q[finish_slot_q] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Finish: mark failed members bad, then answer
  // ---------------------------------------------------------------------------

  logic [          Window-1:0] slot_complete;
  logic                        complete_any;
  logic [       SlotWidth-1:0] complete_slot;
  logic [      MaxMembers-1:0] mark_left_q;
  logic [     MemberWidth-1:0] mark_member;
  logic                        bbt_fire;

  // Load the answer into registers when the finish starts. A decode of the
  // finishing slot drove every consumer of the answer and failed timing.
  logic [         SbWidth-1:0] done_sb_q;
  logic [        CtxWidth-1:0] done_ctx_q;
  logic [      MaxMembers-1:0] done_mask_q;
  logic [MemberCountWidth-1:0] done_members_q;
  logic                        done_failed_q;
  logic [      MaxMembers-1:0] complete_mask;
  logic [MemberCountWidth-1:0] complete_members;

  for (genvar w = 0; w < Window; w++) begin : g_complete
    assign slot_complete[w] = slot_valid_q[w] && slot_issued_q[w] && (slot_out_q[w] == '0) &&
                              !(finish_q && (finish_slot_q == SlotWidth'(w)));
  end

  always_comb begin
    complete_any  = 1'b0;
    complete_slot = '0;
    for (int w = Window - 1; w >= 0; w--) begin
      if (slot_complete[w]) begin
        complete_any  = 1'b1;
        complete_slot = SlotWidth'(w);
      end
    end
  end

  // Lowest member still to be marked
  always_comb begin
    mark_member = '0;
    for (int m = MaxMembers - 1; m >= 0; m--) begin
      if (mark_left_q[m]) begin
        mark_member = MemberWidth'(m);
      end
    end
  end

  assign bbt_wr_o = '{block: BlockWidth'(done_sb_q), member: mark_member, bad: 1'b1};
  assign bbt_wr_valid_o = finish_q && (mark_left_q != '0);
  assign bbt_fire = bbt_wr_valid_o && bbt_ready_i;

  // Count the members left good
  assign complete_mask = slot_mask_q[complete_slot] & ~slot_fail_q[complete_slot];

  always_comb begin
    complete_members = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      complete_members = complete_members + MemberCountWidth'(complete_mask[m]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q       <= 1'b0;
      finish_slot_q  <= '0;
      mark_left_q    <= '0;
      done_sb_q      <= '0;
      done_ctx_q     <= '0;
      done_mask_q    <= '0;
      done_members_q <= '0;
      done_failed_q  <= 1'b0;
    end else begin
      if (done_fire) begin
        finish_q <= 1'b0;
      end else if (!finish_q && complete_any) begin
        finish_q       <= 1'b1;
        finish_slot_q  <= complete_slot;
        mark_left_q    <= slot_mark_q[complete_slot] ? slot_fail_q[complete_slot] : '0;
        done_sb_q      <= slot_sb_q[complete_slot];
        done_ctx_q     <= slot_ctx_q[complete_slot];
        done_mask_q    <= complete_mask;
        done_members_q <= complete_members;
        done_failed_q  <= (slot_fail_q[complete_slot] != '0);
      end
      if (bbt_fire) begin
        mark_left_q[mark_member] <= 1'b0;
      end
    end
  end

  assign done_valid_o = finish_q && (mark_left_q == '0);
  assign done_sb_o = done_sb_q;
  assign done_ctx_o = done_ctx_q;
  assign done_mask_o = done_mask_q;
  assign done_members_o = done_members_q;
  assign done_failed_o = done_failed_q;

  assign idle_o = (slot_valid_q == '0) && (issue_q == IssueIdle) && (mask_step_q == MaskIdle);

  logic unused_tag;
  assign unused_tag = erase_done_i.tag[OpTagWidth-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_erase_handshake, erase_valid_o, erase_ready_i, erase_o)
  `MW_ASSERT_HANDSHAKE(a_bbt_handshake, bbt_wr_valid_o, bbt_ready_i, bbt_wr_o)
  `MW_ASSERT_HANDSHAKE(a_mask_handshake, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT_HANDSHAKE(a_done_handshake, done_valid_o, done_ready_i, {
                       done_sb_o, done_ctx_o, done_members_o, done_failed_o})
  `MW_ASSERT(a_answer_expected,
             erase_done_valid_i |-> slot_valid_q[answer_slot] && (slot_out_q[answer_slot] != '0))
  `MW_ASSERT(a_answer_own_tag, erase_done_valid_i |-> !erase_done_i.tag[EraseTagGcBit])
  `MW_ASSERT(a_out_bound, slot_out_q[issue_slot_q] <= OutWidth'(MaxDies))
  `MW_ASSERT(a_rsp_expected, mask_rsp_valid_i |-> (mask_step_q inside {MaskOwnWait, MaskExtWait}))
  `MW_ASSERT_PAST(a_ext_rsp_once, $past(ext_mask_rsp_valid_o) |-> !ext_mask_rsp_valid_o)
  `MW_COVER(c_window_full, slot_valid_q == '1)
  `MW_COVER(c_mark_failed, bbt_fire)
  `MW_COVER(c_fail_unmarked, done_fire && done_failed_o && !slot_mark_q[finish_slot_q])

endmodule
