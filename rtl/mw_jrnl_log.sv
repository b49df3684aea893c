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
    input logic clear_i,
    input logic fmt_busy_i,

    // Oldest superblock in use and first new superblock after a mount
    input logic               tail_load_i,
    input logic [SbWidth-1:0] tail_sb_i,
    input logic [SbWidth-1:0] restart_sb_i,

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

    // Erases of the engine shared with format and mount
    output logic [  SbWidth-1:0] erase_sb_o,
    output logic                 erase_valid_o,
    input  logic                 erase_ready_i,
    input  logic [  SbWidth-1:0] erase_done_sb_i,
    input  logic                 erase_done_meta_i,
    input  logic [MemberWidth:0] erase_done_members_i,
    input  logic                 erase_done_i
);

  `include "mw_assert.svh"

  localparam int unsigned TagSlots = 8;
  localparam int unsigned SealDepth = 4;
  localparam int unsigned SealPtrWidth = 2;
  localparam int unsigned GroupDepth = 4;
  localparam int unsigned GroupPtrWidth = 2;
  typedef enum logic [1:0] {
    ErIdle,
    ErRequest,
    ErWait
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
      seal_rd_q       <= '0;
      seal_wr_q       <= '0;
      seal_count_q    <= '0;
      group_rd_q      <= '0;

      // After a mount the superblocks in use form one group, ripe once a whole round started
      // after the restart is on flash. Waiting for the seal of the first new superblock
      // instead would hang a range with a single free superblock.
      group_wr_q      <= GroupPtrWidth'(tail_load_i);
      group_count_q   <= (GroupPtrWidth + 1)'(tail_load_i);
      group_end_q[0]  <= restart_sb_i;
      group_item_q[0] <= '0;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_step_q <= ErIdle;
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

      unique case (erase_step_q)
        ErIdle: begin
          if (reclaim_go) begin
            erase_step_q <= ErRequest;
          end
        end
        ErRequest: begin
          if (erase_ready_i) begin
            erase_step_q <= ErWait;
          end
        end
        default: begin
          if (erase_done_i && (erase_done_sb_i == tail_sb_q)) begin
            erase_step_q <= ErIdle;
            tail_sb_q    <= ring_next(tail_sb_q, cfg_i.meta_sb_first, cfg_i.meta_sb_last);
          end
        end
      endcase
    end
  end

  assign erase_valid_o = (erase_step_q == ErRequest);
  assign erase_sb_o = tail_sb_q;

  // ---------------------------------------------------------------------------
  // Erased superblocks ahead of the metadata stream
  // ---------------------------------------------------------------------------

  // Count every metadata superblock that an erase of format, mount or log left
  // with enough good members, and take one off whenever the stream starts a
  // new superblock. Superblocks that the stream skips are never counted.
  localparam int unsigned MemberCountWidth = MemberWidth + 1;

  logic [MemberCountWidth-1:0] meta_min;
  logic                        erased_usable;
  logic                        stream_opened;
  logic [           SbWidth:0] free_q;
  logic [           SbWidth:0] free_ahead;

  assign meta_min = (cfg_i.min_members > MemberCountWidth'(2)) ? MemberCountWidth'(cfg_i.min_members) :
                    MemberCountWidth'(2);
  assign erased_usable = erase_done_i && erase_done_meta_i && (erase_done_members_i >= meta_min);
  assign stream_opened = placed && !late_done && (!cur_valid_q || seal_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else if (clear_i) begin
      free_q <= '0;
    end else begin
      free_q <= free_q + (SbWidth + 1)'(erased_usable) - (SbWidth + 1)'(stream_opened && (free_q != '0));
    end
  end

  assign free_ahead = free_q;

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
  assign quiet_o = (erase_step_q == ErIdle);

  logic unused_inputs;
  assign unused_inputs = ^{meta_tag_i[OpTagWidth-1:3], meta_done_i.tag[OpTagWidth-1:3], meta_done_i.ppa};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_erase_handshake, erase_valid_o, erase_ready_i, erase_sb_o)
  `MW_ASSERT(a_tag_once, !(meta_fire_i && open_q[meta_tag_i[2:0]]))
  `MW_ASSERT(a_done_open, !(meta_done_valid_i && !open_q[meta_done_i.tag[2:0]]))
  `MW_ASSERT(a_seal_room, !(switch_block && seal_full))
  `MW_ASSERT(a_group_room, !(seal_pop && group_full))
  `MW_ASSERT(a_free_counted, !(stream_opened && (free_q == '0) && !clear_i && !restart_i))
  `MW_ASSERT(a_never_erase_current, !(erase_valid_o && cur_valid_q && (erase_sb_o == cur_sb_q)))
  `MW_ASSERT(
      a_erase_in_range,
      !(erase_valid_o && ((erase_sb_o < cfg_i.meta_sb_first) || (erase_sb_o > cfg_i.meta_sb_last))))
  `MW_COVER(c_reclaim, reclaim_go)
  `MW_COVER(c_late_done, late_done)
  `MW_COVER(c_skip_counted, erase_done_i && erase_done_meta_i && !erased_usable)

endmodule
