// Metadata circular log

module mw_jrnl_log
  import mw_pkg::*;
#(
    localparam int unsigned ItemCountWidth = 24
) (
    input logic clk_i,
    input logic rst_ni,
    // Reads the metadata range only
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic restart_i,
    input logic fmt_busy_i,

    // Oldest superblock in use after a mount
    input logic               tail_load_i,
    input logic [SbWidth-1:0] tail_sb_i,

    // Metadata units in flight
    input logic                        meta_fire_i,
    input logic       [OpTagWidth-1:0] meta_tag_i,
    input meta_done_t                  meta_done_i,
    input logic                        meta_done_valid_i,

    // Checkpoint progress
    input  logic [ItemCountWidth-1:0] items_started_i,
    input  logic [ItemCountWidth-1:0] items_done_i,
    input  logic [ItemCountWidth-1:0] round_items_i,
    output logic                      eager_o,
    output logic                      short_o,
    output logic                      quiet_o,

    // Oldest metadata superblock still in use
    output logic               meta_block_valid_o,
    output logic [SbWidth-1:0] meta_block_o,

    // Format and checkpoint share these ports
    input  erase_req_t               fmt_erase_i,
    input  logic                     fmt_erase_valid_i,
    output logic                     fmt_erase_ready_o,
    output logic                     fmt_erase_done_valid_o,
    input  logic                     fmt_mask_req_valid_i,
    input  logic       [SbWidth-1:0] fmt_mask_req_sb_i,
    output logic                     fmt_mask_req_ready_o,
    output logic                     fmt_mask_rsp_valid_o,
    input  bbt_wr_t                  fmt_bbt_i,
    input  logic                     fmt_bbt_valid_i,
    output logic                     fmt_bbt_ready_o,
    input  logic                     ckpt_mask_req_valid_i,
    input  logic       [SbWidth-1:0] ckpt_mask_req_sb_i,
    output logic                     ckpt_mask_req_ready_o,
    output logic                     ckpt_mask_rsp_valid_o,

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

  localparam int unsigned TagSlots = 8;
  localparam int unsigned SealDepth = 4;
  localparam int unsigned SealPtrWidth = 2;
  localparam int unsigned GroupDepth = 4;
  localparam int unsigned GroupPtrWidth = 2;
  localparam int unsigned DieCount = MaxChannels * MaxDiesPerCh;

  typedef enum logic [2:0] {
    MaskIdle,
    MaskLogReq,
    MaskLogWait,
    MaskCkptReq,
    MaskCkptWait
  } mask_step_e;

  typedef enum logic [2:0] {
    ErIdle,
    ErMask,
    ErMaskWait,
    ErIssue,
    ErWait,
    ErBad
  } erase_step_e;

  function automatic logic [SbWidth-1:0] ring_next(input logic [SbWidth-1:0] sb,
                                                   input logic [SbWidth-1:0] first,
                                                   input logic [SbWidth-1:0] last);
    return (sb == last) ? first : sb + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Metadata tags in flight
  // ---------------------------------------------------------------------------

  logic [TagSlots-1:0] open_q;
  logic [TagSlots-1:0] done_bit;
  logic [TagSlots-1:0] fire_bit;

  always_comb begin
    done_bit = '0;
    fire_bit = '0;
    if (meta_done_valid_i) begin
      done_bit[meta_done_i.tag[2:0]] = 1'b1;
    end
    if (meta_fire_i) begin
      fire_bit[meta_tag_i[2:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= (open_q & ~done_bit) | fire_bit;
    end
  end

  // ---------------------------------------------------------------------------
  // Current superblock and seal queue
  // ---------------------------------------------------------------------------

  // A superblock is sealed once every unit issued before the first unit of
  // the next superblock came back, because units are placed in issue order.
  logic                    cur_valid_q;
  logic [     SbWidth-1:0] cur_sb_q;
  logic                    tail_valid_q;
  logic [     SbWidth-1:0] tail_sb_q;

  logic [     SbWidth-1:0] seal_sb_q    [SealDepth];
  logic [    TagSlots-1:0] seal_mask_q  [SealDepth];
  logic [SealPtrWidth-1:0] seal_rd_q;
  logic [SealPtrWidth-1:0] seal_wr_q;
  logic [  SealPtrWidth:0] seal_count_q;
  logic [    TagSlots-1:0] seal_union;
  logic                    late_done;
  logic                    switch_block;
  logic                    seal_push;
  logic                    seal_pop;
  logic                    seal_full;
  logic                    group_full;

  // Popped and unused entries hold empty masks
  always_comb begin
    seal_union = '0;
    for (int e = 0; e < SealDepth; e++) begin
      seal_union = seal_union | seal_mask_q[e];
    end
  end

  // Only a unit that reached flash tells where the stream writes
  logic placed;
  assign placed = meta_done_valid_i && meta_done_i.ok;

  assign late_done = placed && |(seal_union & done_bit);
  assign switch_block = placed && !late_done && cur_valid_q && (meta_done_i.ppa.block != cur_sb_q);
  assign seal_full = (seal_count_q == (SealPtrWidth + 1)'(SealDepth));
  assign seal_push = switch_block && !seal_full;
  assign seal_pop = (seal_count_q != '0) && ((seal_mask_q[seal_rd_q] & ~done_bit) == '0) && !group_full;

  // ---------------------------------------------------------------------------
  // Sealed groups waiting for a full checkpoint round
  // ---------------------------------------------------------------------------

  logic [       SbWidth-1:0] group_end_q   [GroupDepth];
  logic [ItemCountWidth-1:0] group_item_q  [GroupDepth];
  logic [ GroupPtrWidth-1:0] group_rd_q;
  logic [ GroupPtrWidth-1:0] group_wr_q;
  logic [   GroupPtrWidth:0] group_count_q;
  logic [ GroupPtrWidth-1:0] group_last;
  logic                      group_ripe;
  logic [ItemCountWidth-1:0] ripe_age;
  logic                      reclaim_go;
  logic                      group_pop;
  logic [       SbWidth-1:0] sealed_next;

  assign group_full = (group_count_q == (GroupPtrWidth + 1)'(GroupDepth));
  assign group_last = group_wr_q - 1'b1;
  assign sealed_next = ring_next(seal_sb_q[seal_rd_q], cfg_i.meta_sb_first, cfg_i.meta_sb_last);

  // Every item has a newer copy once a whole round of items started after the
  // seal is on flash
  assign ripe_age = items_done_i - group_item_q[group_rd_q];
  assign group_ripe = (group_count_q != '0) && !ripe_age[ItemCountWidth-1] && (ripe_age >= round_items_i);

  erase_step_e erase_step_q;
  assign group_pop  = group_ripe && (erase_step_q == ErIdle) && (tail_sb_q == group_end_q[group_rd_q]);
  assign reclaim_go = group_ripe && (erase_step_q == ErIdle) && (tail_sb_q != group_end_q[group_rd_q]) &&
                      !fmt_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_sb_q      <= '0;
      seal_rd_q     <= '0;
      seal_wr_q     <= '0;
      seal_count_q  <= '0;
      group_rd_q    <= '0;
      group_wr_q    <= '0;
      group_count_q <= '0;
      for (int e = 0; e < SealDepth; e++) begin
        seal_sb_q[e]   <= '0;
        seal_mask_q[e] <= '0;
      end
      for (int g = 0; g < GroupDepth; g++) begin
        group_end_q[g]  <= '0;
        group_item_q[g] <= '0;
      end
    end else if (restart_i) begin
      cur_valid_q <= 1'b0;
      for (int e = 0; e < SealDepth; e++) begin
        seal_mask_q[e] <= '0;
      end
      seal_rd_q     <= '0;
      seal_wr_q     <= '0;
      seal_count_q  <= '0;
      group_rd_q    <= '0;
      group_wr_q    <= '0;
      group_count_q <= '0;
    end else begin
      // Follow the superblock the metadata stream writes
      if (placed && !late_done && (!cur_valid_q || seal_push || !switch_block)) begin
        cur_valid_q <= 1'b1;
        cur_sb_q    <= meta_done_i.ppa.block;
      end

      // Clear answered tags from every snapshot
      for (int e = 0; e < SealDepth; e++) begin
        seal_mask_q[e] <= seal_mask_q[e] & ~done_bit;
      end
      if (seal_push) begin
        seal_sb_q[seal_wr_q]   <= cur_sb_q;
        seal_mask_q[seal_wr_q] <= open_q & ~done_bit;
        seal_wr_q              <= seal_wr_q + 1'b1;
      end
      if (seal_pop) begin
        seal_rd_q <= seal_rd_q + 1'b1;
      end
      seal_count_q <= seal_count_q + (SealPtrWidth + 1)'(seal_push) - (SealPtrWidth + 1)'(seal_pop);

      // Extend the newest group when no item has started since its seal
      if (seal_pop) begin
        if ((group_count_q != '0) && (group_item_q[group_last] == items_started_i)) begin
          group_end_q[group_last] <= sealed_next;
        end else begin
          group_end_q[group_wr_q]  <= sealed_next;
          group_item_q[group_wr_q] <= items_started_i;
          group_wr_q               <= group_wr_q + 1'b1;
        end
      end
      if (group_pop) begin
        group_rd_q <= group_rd_q + 1'b1;
      end
      group_count_q <= group_count_q + (GroupPtrWidth + 1)'(seal_pop && !((group_count_q != '0) &&
                       (group_item_q[group_last] == items_started_i))) - (GroupPtrWidth + 1)'(group_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Erase of the oldest superblock
  // ---------------------------------------------------------------------------

  logic       [ MaxMembers-1:0] erase_mask_q;
  logic       [ MaxMembers-1:0] failed_q;
  logic       [   DieIdWidth:0] die_index_q;
  logic       [            5:0] erase_open_q;
  logic       [  MaxPlanes-1:0] die_planes;
  logic                         erase_fire;
  mask_step_e                   mask_step_q;
  logic       [MemberWidth-1:0] bad_member;
  logic                         bbt_fire;
  logic                         log_erase_done;

  assign die_planes = erase_mask_q[{die_index_q[DieIdWidth-1:0], 1'b0}+:MaxPlanes];
  assign erase_fire = !fmt_busy_i && (erase_step_q == ErIssue) && (die_planes != '0) && erase_ready_i;
  assign log_erase_done = erase_done_valid_i && !fmt_busy_i;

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
      erase_step_q <= ErIdle;
      erase_mask_q <= '0;
      failed_q     <= '0;
      die_index_q  <= '0;
      erase_open_q <= '0;
      tail_valid_q <= 1'b0;
      tail_sb_q    <= '0;
    end else if (restart_i) begin
      erase_step_q <= ErIdle;
      tail_valid_q <= tail_load_i;
      tail_sb_q    <= tail_load_i ? tail_sb_i : tail_sb_q;
    end else begin
      // The first superblock written is the oldest in use
      if (placed && !tail_valid_q) begin
        tail_valid_q <= 1'b1;
        tail_sb_q    <= meta_done_i.ppa.block;
      end

      erase_open_q <= erase_open_q + 6'(erase_fire) - 6'(log_erase_done);
      if (log_erase_done && (erase_done_i.status != DieOk)) begin
        failed_q[{
          erase_done_i.tag[DieIdWidth-1:0], 1'b0
        }+:MaxPlanes] <= failed_q[{erase_done_i.tag[DieIdWidth-1:0], 1'b0}+:MaxPlanes] |
            erase_done_i.fail_mask;
      end

      unique case (erase_step_q)
        ErIdle: begin
          if (reclaim_go) begin
            erase_step_q <= ErMask;
            failed_q     <= '0;
          end
        end
        ErMask: begin
          if (mask_req_ready_i && (mask_step_q == MaskLogReq)) begin
            erase_step_q <= ErMaskWait;
          end
        end
        ErMaskWait: begin
          if (mask_rsp_valid_i && (mask_step_q == MaskLogWait)) begin
            erase_mask_q <= mask_rsp_i;
            die_index_q  <= '0;
            erase_step_q <= ErIssue;
          end
        end
        ErIssue: begin
          if (erase_fire || (die_planes == '0)) begin
            die_index_q <= die_index_q + 1'b1;
            if (die_index_q == (DieIdWidth + 1)'(DieCount - 1)) begin
              erase_step_q <= ErWait;
            end
          end
        end
        ErWait: begin
          if ((erase_open_q == '0) && !log_erase_done) begin
            erase_step_q <= ErBad;
          end
        end
        default: begin
          // Retire the failed members, then hand the superblock back
          if (bbt_fire) begin
            failed_q[bad_member] <= 1'b0;
          end
          if (failed_q == '0) begin
            erase_step_q <= ErIdle;
            tail_sb_q    <= ring_next(tail_sb_q, cfg_i.meta_sb_first, cfg_i.meta_sb_last);
          end
        end
      endcase
    end
  end

  always_comb begin
    erase_o            = '0;
    erase_o.tag        = {1'b0, 2'b00, die_index_q[DieIdWidth-1:0]};
    erase_o.ch         = die_index_q[DieIdWidth-1:DieWidth];
    erase_o.die        = die_index_q[DieWidth-1:0];
    erase_o.plane_mask = die_planes;
    erase_o.block      = tail_sb_q;
    if (fmt_busy_i) begin
      erase_o = fmt_erase_i;
    end
  end

  assign erase_valid_o = fmt_busy_i ? fmt_erase_valid_i : ((erase_step_q == ErIssue) && (die_planes != '0));
  assign fmt_erase_ready_o = fmt_busy_i && erase_ready_i;
  assign fmt_erase_done_valid_o = erase_done_valid_i && fmt_busy_i;

  // ---------------------------------------------------------------------------
  // Bad-block writes
  // ---------------------------------------------------------------------------

  always_comb begin
    bbt_wr_o        = '0;
    bbt_wr_o.block  = BlockWidth'(tail_sb_q);
    bbt_wr_o.member = bad_member;
    bbt_wr_o.bad    = 1'b1;
    if (fmt_busy_i) begin
      bbt_wr_o = fmt_bbt_i;
    end
  end

  assign bbt_wr_valid_o  = fmt_busy_i ? fmt_bbt_valid_i : ((erase_step_q == ErBad) && (failed_q != '0));
  assign bbt_fire = !fmt_busy_i && bbt_wr_valid_o && bbt_ready_i;
  assign fmt_bbt_ready_o = fmt_busy_i && bbt_ready_i;

  // ---------------------------------------------------------------------------
  // Member mask port, one request at a time
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_step_q <= MaskIdle;
    end else begin
      unique case (mask_step_q)
        MaskIdle: begin
          if (!fmt_busy_i && (erase_step_q == ErMask)) begin
            mask_step_q <= MaskLogReq;
          end else if (!fmt_busy_i && ckpt_mask_req_valid_i) begin
            mask_step_q <= MaskCkptReq;
          end
        end
        MaskLogReq: begin
          if (mask_req_ready_i) begin
            mask_step_q <= MaskLogWait;
          end
        end
        MaskCkptReq: begin
          if (mask_req_ready_i) begin
            mask_step_q <= MaskCkptWait;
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

  always_comb begin
    mask_req_valid_o = 1'b0;
    mask_req_sb_o    = '0;
    if (fmt_busy_i) begin
      mask_req_valid_o = fmt_mask_req_valid_i;
      mask_req_sb_o    = fmt_mask_req_sb_i;
    end else if (mask_step_q == MaskLogReq) begin
      mask_req_valid_o = 1'b1;
      mask_req_sb_o    = tail_sb_q;
    end else if (mask_step_q == MaskCkptReq) begin
      mask_req_valid_o = 1'b1;
      mask_req_sb_o    = ckpt_mask_req_sb_i;
    end
  end

  assign fmt_mask_req_ready_o  = fmt_busy_i && mask_req_ready_i;
  assign fmt_mask_rsp_valid_o  = fmt_busy_i && mask_rsp_valid_i;
  assign ckpt_mask_req_ready_o = (mask_step_q == MaskCkptReq) && mask_req_ready_i;
  assign ckpt_mask_rsp_valid_o = (mask_step_q == MaskCkptWait) && mask_rsp_valid_i;

  // ---------------------------------------------------------------------------
  // Space left ahead of the metadata stream
  // ---------------------------------------------------------------------------

  logic [SbWidth:0] free_ahead;

  always_comb begin
    if (!tail_valid_q || !cur_valid_q) begin
      free_ahead = '1;
    end else if (tail_sb_q > cur_sb_q) begin
      free_ahead = {1'b0, tail_sb_q} - {1'b0, cur_sb_q} - 1'b1;
    end else begin
      free_ahead = ({1'b0, cfg_i.meta_sb_last} - {1'b0, cur_sb_q}) +
                   ({1'b0, tail_sb_q} - {1'b0, cfg_i.meta_sb_first});
    end
  end

  // Run the checkpoint without credit once half the other superblocks are in
  // use, and hold the updates as well when one is left. A two-superblock range
  // holds the updates only when none is left, because one is all it ever has.
  logic [SbWidth:0] range_span;
  logic [SbWidth:0] short_limit;
  logic [SbWidth:0] eager_limit;

  assign range_span = {1'b0, cfg_i.meta_sb_last} - {1'b0, cfg_i.meta_sb_first};
  assign short_limit = (range_span >= (SbWidth + 1)'(2)) ? (SbWidth + 1)'(1) : '0;
  assign eager_limit = (((range_span + 1'b1) >> 1) > short_limit) ? ((range_span + 1'b1) >> 1) : short_limit;
  assign eager_o = (free_ahead <= eager_limit);
  assign short_o = (free_ahead <= short_limit);

  assign meta_block_valid_o = tail_valid_q;
  assign meta_block_o = tail_sb_q;
  assign quiet_o = (erase_step_q == ErIdle) && (erase_open_q == '0) && (mask_step_q == MaskIdle);

  logic unused_inputs;
  assign unused_inputs = ^{meta_tag_i[OpTagWidth-1:3], meta_done_i.tag[OpTagWidth-1:3],
                           erase_done_i.tag[OpTagWidth-1:DieIdWidth], meta_done_i.ppa};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_erase_handshake, erase_valid_o, erase_ready_i, erase_o)
  `MW_ASSERT_HANDSHAKE(a_bbt_handshake, bbt_wr_valid_o, bbt_ready_i, bbt_wr_o)
  `MW_ASSERT_HANDSHAKE(a_mask_handshake, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT(a_tag_once, !(meta_fire_i && open_q[meta_tag_i[2:0]]))
  `MW_ASSERT(a_done_open, !(meta_done_valid_i && !open_q[meta_done_i.tag[2:0]]))
  `MW_ASSERT(a_seal_room, !(switch_block && seal_full))
  `MW_ASSERT(a_group_room, !(seal_pop && group_full))
  `MW_ASSERT(a_erase_open_bound, erase_open_q <= 6'(DieCount))
  `MW_ASSERT(a_never_erase_current,
             !(erase_valid_o && !fmt_busy_i && cur_valid_q && (erase_o.block == cur_sb_q)))
  `MW_ASSERT(
      a_erase_in_range,
      !(erase_valid_o && !fmt_busy_i && ((erase_o.block < cfg_i.meta_sb_first) || (erase_o.block > cfg_i.meta_sb_last))))
  `MW_COVER(c_reclaim, reclaim_go)
  `MW_COVER(c_late_done, late_done)
  `MW_COVER(c_erase_failed, (erase_step_q == ErBad) && (failed_q != '0))

endmodule
