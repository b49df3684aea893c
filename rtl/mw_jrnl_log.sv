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

    // Groups in use after a mount, oldest first, and the mount's hold
    input  logic                      group_push_i,
    input  logic [       SbWidth-1:0] group_end_i,
    input  logic [ItemCountWidth-1:0] group_count_i,
    input  logic                      hold_i,
    input  logic                      live_i,
    output logic                      room_o,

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

    // Superblock the metadata stream must not open
    output logic               meta_block_valid_o,
    output logic [SbWidth-1:0] meta_block_o,

    // Target of the power-fail program: the stream's spare, else the reserve
    input  logic                  spare_valid_i,
    input  logic [   SbWidth-1:0] spare_sb_i,
    input  logic                  ahead_valid_i,
    input  logic [   SbWidth-1:0] ahead_sb_i,
    input  logic [MaxMembers-1:0] spare_mask_i,
    output logic                  pf_valid_o,
    output logic [   SbWidth-1:0] pf_sb_o,
    output logic [MaxMembers-1:0] pf_mask_o,

    // Erases of the engine shared with format and mount
    output logic [   SbWidth-1:0] erase_sb_o,
    output logic                  erase_valid_o,
    input  logic                  erase_ready_i,
    input  logic [   SbWidth-1:0] erase_done_sb_i,
    input  logic                  erase_start_i,
    input  logic [   SbWidth-1:0] erase_start_sb_i,
    input  logic                  erase_done_meta_i,
    input  logic [ MemberWidth:0] erase_done_members_i,
    input  logic [MaxMembers-1:0] erase_done_mask_i,
    input  logic                  erase_done_i
);

  `include "mw_assert.svh"

  localparam int unsigned TagSlots = 8;
  localparam int unsigned SealDepth = 4;
  localparam int unsigned SealPtrWidth = 2;
  localparam int unsigned GroupDepth = 32;
  localparam int unsigned GroupPtrWidth = 5;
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

  function automatic logic [SbWidth-1:0] ring_prev(input logic [SbWidth-1:0] sb,
                                                   input logic [SbWidth-1:0] first,
                                                   input logic [SbWidth-1:0] last);
    return (sb == first) ? last : sb - 1'b1;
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

  // The first unit that comes back from a later superblock seals every
  // superblock before it once every unit issued ahead of it came back, because
  // units are placed in issue order. A superblock that only late units wrote
  // is sealed with the one before it.
  logic                    cur_valid_q;
  logic [     SbWidth-1:0] cur_sb_q;
  logic                    tail_valid_q;
  logic [     SbWidth-1:0] tail_sb_q;

  logic [     SbWidth-1:0] seal_end_q   [SealDepth];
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
  assign seal_pop = (seal_count_q != '0) && ((seal_mask_q[seal_rd_q] & ~done_bit) == '0);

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
  logic                      group_extend;

  assign group_full = (group_count_q == (GroupPtrWidth + 1)'(GroupDepth));
  assign group_last = group_wr_q - 1'b1;

  // Fold the seal into the newest group when no item started since that
  // group's seal, or when the list is full. A full list only occurs in a range
  // of more than GroupDepth + 1 superblocks, and the folded group then waits for
  // the later item count, which delays its reclaim but never frees a
  // superblock early.
  assign group_extend = (group_count_q != '0) &&
                        ((group_item_q[group_last] == items_started_i) || group_full);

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
        seal_end_q[e]  <= '0;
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
        seal_end_q[seal_wr_q]  <= meta_done_i.ppa.block;
        seal_mask_q[seal_wr_q] <= open_q & ~done_bit;
        seal_wr_q              <= seal_wr_q + 1'b1;
      end
      if (seal_pop) begin
        seal_rd_q <= seal_rd_q + 1'b1;
      end
      seal_count_q <= seal_count_q + (SealPtrWidth + 1)'(seal_push) - (SealPtrWidth + 1)'(seal_pop);

      // Extend the newest group or open a new one. A group pushed after a
      // mount waits for its count of items of the restarted round, which is
      // the same as a seal that many items before a whole round.
      if (group_push_i) begin
        group_end_q[group_wr_q]  <= group_end_i;
        group_item_q[group_wr_q] <= group_count_i - round_items_i;
        group_wr_q               <= group_wr_q + 1'b1;
      end else if (seal_pop) begin
        if (group_extend) begin
          group_end_q[group_last]  <= seal_end_q[seal_rd_q];
          group_item_q[group_last] <= items_started_i;
        end else begin
          group_end_q[group_wr_q]  <= seal_end_q[seal_rd_q];
          group_item_q[group_wr_q] <= items_started_i;
          group_wr_q               <= group_wr_q + 1'b1;
        end
      end
      if (group_pop) begin
        group_rd_q <= group_rd_q + 1'b1;
      end
      group_count_q <= group_count_q + (GroupPtrWidth + 1)'(group_push_i ||
                                                            (seal_pop && !group_extend)) -
                       (GroupPtrWidth + 1)'(group_pop);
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
  // with enough good members, and take one off for each superblock the stream
  // starts. Superblocks that the stream skips are never counted.
  localparam int unsigned MemberCountWidth = MemberWidth + 1;

  logic [MemberCountWidth-1:0] meta_min;
  logic                        erased_usable;
  logic                        stream_opened;
  logic [         SbWidth-1:0] opened_sb;
  logic [           SbWidth:0] free_q;
  logic [           SbWidth:0] free_ahead;
  logic [                 1:0] held_owed;

  assign meta_min = (cfg_i.min_members > MemberCountWidth'(2)) ? MemberCountWidth'(cfg_i.min_members) :
                    MemberCountWidth'(2);
  assign erased_usable = erase_done_i && erase_done_meta_i && (erase_done_members_i >= meta_min);

  // Follow the superblock the stream writes from the allocator's spare, which
  // is the current superblock until its first unit and the one opened ahead
  // after that. The completions alone cannot tell a new superblock, because
  // units of several superblocks come back in any order and late units never
  // move cur_sb_q.
  logic               fresh_valid_q;
  logic [SbWidth-1:0] fresh_sb_q;
  logic               stream_known_q;
  logic [SbWidth-1:0] stream_sb_q;
  logic               stream_counted_q;
  logic               stream_moved;
  logic               stream_left;
  logic               first_on_flash;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_valid_q <= 1'b0;
      fresh_sb_q    <= '0;
    end else begin
      fresh_valid_q <= spare_valid_i && !(ahead_valid_i && (spare_sb_i == ahead_sb_i));
      fresh_sb_q    <= spare_sb_i;
    end
  end

  // Take a superblock off at its first unit on flash, or when the stream moves
  // on before that unit came back. A unit that lands before the allocator
  // showed any superblock starts the one it lands in.
  assign stream_moved = fresh_valid_q && (!stream_known_q || (fresh_sb_q != stream_sb_q));
  assign stream_left = stream_moved && stream_known_q && !stream_counted_q;
  assign first_on_flash = placed && !stream_counted_q &&
                          (!stream_known_q || (meta_done_i.ppa.block == stream_sb_q));
  assign stream_opened = stream_left || first_on_flash;
  assign opened_sb = first_on_flash ? meta_done_i.ppa.block : stream_sb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_known_q   <= 1'b0;
      stream_sb_q      <= '0;
      stream_counted_q <= 1'b0;
    end else if (clear_i || restart_i) begin
      stream_known_q   <= 1'b0;
      stream_counted_q <= 1'b0;
    end else if (stream_moved) begin
      stream_known_q   <= 1'b1;
      stream_sb_q      <= fresh_sb_q;
      stream_counted_q <= first_on_flash && (meta_done_i.ppa.block == fresh_sb_q);
    end else if (first_on_flash) begin
      stream_known_q   <= 1'b1;
      stream_sb_q      <= meta_done_i.ppa.block;
      stream_counted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else if (clear_i) begin
      free_q <= '0;
    end else begin
      free_q <= free_q + (SbWidth + 1)'(erased_usable) - (SbWidth + 1)'(stream_opened && (free_q != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Power-fail reserve
  // ---------------------------------------------------------------------------

  // Hold the two usable erased superblocks farthest ahead of the stream: the
  // reserve takes the power-fail program and the room takes the restart of the
  // mount after it. Erases of format and mount finish out of order, so each
  // result is placed by its ring distance from the stream's first superblock.
  logic [SbWidth:0] range_span;
  logic             reserve_on;
  logic [SbWidth:0] range_len;
  logic [SbWidth:0] usable_q;
  logic [SbWidth:0] lap_count_q;
  logic [SbWidth:0] lap_usable_q;
  logic             erased_meta;

  assign range_span  = {1'b0, cfg_i.meta_sb_last} - {1'b0, cfg_i.meta_sb_first};
  assign range_len   = range_span + 1'b1;
  assign erased_meta = erase_done_i && erase_done_meta_i;

  // Count the usable superblocks over the last lap of erases, because erase and
  // program failures shrink the range. Format erases a whole lap, and a mount
  // and the first reclaims after it erase one between them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usable_q     <= '0;
      lap_count_q  <= '0;
      lap_usable_q <= '0;
    end else if (clear_i) begin
      usable_q     <= range_len;
      lap_count_q  <= '0;
      lap_usable_q <= '0;
    end else if (restart_i && tail_load_i) begin
      // Take the superblocks in use as usable until the log erases them
      usable_q <= lap_usable_q + (range_len - lap_count_q);
    end else if (erased_meta) begin
      if (lap_count_q + 1'b1 >= range_len) begin
        usable_q     <= lap_usable_q + (SbWidth + 1)'(erased_usable);
        lap_count_q  <= '0;
        lap_usable_q <= '0;
      end else begin
        lap_count_q  <= lap_count_q + 1'b1;
        lap_usable_q <= lap_usable_q + (SbWidth + 1)'(erased_usable);
      end
    end
  end

  assign reserve_on = (usable_q >= (SbWidth + 1)'(5));

  function automatic logic [SbWidth:0] ahead(
      input logic [SbWidth-1:0] sb, input logic [SbWidth-1:0] from, input logic [SbWidth:0] len);
    return (sb >= from) ? {1'b0, sb - from} : {1'b0, sb} + len - {1'b0, from};
  endfunction

  logic [           1:0] held_q;
  logic [   SbWidth-1:0] reserve_sb_q;
  logic [MaxMembers-1:0] reserve_mask_q;
  logic [   SbWidth-1:0] room_sb_q;
  logic [MaxMembers-1:0] room_mask_q;
  logic [   SbWidth-1:0] start_sb_q;
  logic                  start_known_q;
  logic [   SbWidth-1:0] ref_sb;
  logic [     SbWidth:0] new_ahead;
  logic [     SbWidth:0] reserve_ahead;
  logic [     SbWidth:0] room_ahead;
  logic                  hold_new;

  assign ref_sb = cur_valid_q ? cur_sb_q : start_sb_q;
  assign new_ahead = ahead(erase_done_sb_i, ref_sb, range_len);
  assign reserve_ahead = ahead(reserve_sb_q, ref_sb, range_len);
  assign room_ahead = ahead(room_sb_q, ref_sb, range_len);

  // The stream's first superblock is never held. The superblocks that a mount
  // erases are held like any other, so that the reserve is there before the
  // journal takes records again.
  assign hold_new = reserve_on && erased_usable && (new_ahead != '0);

  // During a mount's hold the stream may take the held superblocks, nearest
  // first, and they leave the hold as soon as it opens one ahead of need as
  // its spare or writes its first unit there
  logic enter_reserve;
  logic enter_room;

  assign enter_reserve = (held_q == 2'd2) &&
      ((stream_opened && (opened_sb == reserve_sb_q)) ||
       (spare_valid_i && (spare_sb_i == reserve_sb_q)) || (ahead_valid_i && (ahead_sb_i == reserve_sb_q)));
  assign enter_room = (held_q != '0) &&
      ((stream_opened && (opened_sb == room_sb_q)) ||
       (spare_valid_i && (spare_sb_i == room_sb_q)) || (ahead_valid_i && (ahead_sb_i == room_sb_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= '0;
      reserve_sb_q   <= '0;
      reserve_mask_q <= '0;
      room_sb_q      <= '0;
      room_mask_q    <= '0;
      start_sb_q     <= '0;
      start_known_q  <= 1'b0;
    end else if (clear_i) begin
      held_q        <= '0;
      start_known_q <= 1'b0;
    end else begin
      // Take the first erase of format or mount as the stream's first superblock
      if (erase_start_i && !start_known_q) begin
        start_sb_q    <= erase_start_sb_i;
        start_known_q <= 1'b1;
      end

      // Keep the two farthest ahead, the room farther than the reserve. An
      // erase never ends in the superblock the stream opens in that cycle.
      if (enter_room) begin
        held_q <= '0;
      end else if (enter_reserve) begin
        held_q <= 2'd1;
      end else if (hold_new) begin
        if (held_q == 2'd0) begin
          room_sb_q   <= erase_done_sb_i;
          room_mask_q <= erase_done_mask_i;
          held_q      <= 2'd1;
        end else if (new_ahead > room_ahead) begin
          reserve_sb_q   <= room_sb_q;
          reserve_mask_q <= room_mask_q;
          room_sb_q      <= erase_done_sb_i;
          room_mask_q    <= erase_done_mask_i;
          held_q         <= 2'd2;
        end else if ((held_q == 2'd1) || (new_ahead > reserve_ahead)) begin
          reserve_sb_q   <= erase_done_sb_i;
          reserve_mask_q <= erase_done_mask_i;
          held_q         <= 2'd2;
        end
      end
    end
  end

  // Keep the superblock before the oldest in use erased for the restart of a
  // mount. Only a mount that restarts in it lets the stream write there, and
  // the stream then stops at the oldest until the log has erased it.
  logic               last_open_q;
  logic [SbWidth-1:0] stop_sb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_open_q <= 1'b0;
    end else if (restart_i) begin
      last_open_q <= tail_load_i &&
          (ring_next(restart_sb_i, cfg_i.meta_sb_first, cfg_i.meta_sb_last) == tail_sb_i);
    end else if ((erase_step_q == ErWait) && erase_done_i && (erase_done_sb_i == tail_sb_q)) begin
      last_open_q <= 1'b0;
    end
  end

  assign stop_sb = (last_open_q || hold_i) ? tail_sb_q : ring_prev(
      tail_sb_q, cfg_i.meta_sb_first, cfg_i.meta_sb_last
  );


  // The nearest held superblock stops the stream, else the restart reserve
  logic [SbWidth-1:0] gate_sb;
  logic               reserve_ready;

  assign gate_sb = (held_q == 2'd2) ? reserve_sb_q : room_sb_q;
  assign reserve_ready = reserve_on && (held_q == 2'd2);

  assign meta_block_valid_o = tail_valid_q || (reserve_on && (held_q != '0) && !hold_i);
  assign meta_block_o = (reserve_on && (held_q != '0) && !hold_i) ? gate_sb : stop_sb;

  // Pass over a spare right before the oldest superblock in use, because the
  // mount after the cut would have no room to restart
  logic spare_room;

  assign spare_room = spare_valid_i && !(tail_valid_q && (ring_next(
      spare_sb_i, cfg_i.meta_sb_first, cfg_i.meta_sb_last
  ) == tail_sb_q));
  assign pf_valid_o = spare_room || reserve_ready;
  assign pf_sb_o = spare_room ? spare_sb_i : reserve_sb_q;
  assign pf_mask_o = spare_room ? spare_mask_i : reserve_mask_q;

  // ---------------------------------------------------------------------------
  // Room for the rounds the groups wait for
  // ---------------------------------------------------------------------------

  // While the log is short, a batch of four copies takes one die program and
  // the journal unit it waits for at most one more, so n items take at most
  // 2 * ceil(n / 4) + 2 programs, two of them open when the log goes short. A
  // group can reach its count when the erased superblocks ahead of the stream,
  // together with the superblocks of the older groups that the log erases
  // before it, hold that many programs for the items it still waits for. Each
  // superblock is counted as per_sb programs, without one die. The log is short
  // while a group cannot, and the stream then places units only at that cost,
  // so every group still reaches its count. While the log lacks a held
  // superblock, its next erases restore that one before they give the stream
  // room, so as many older superblocks are left out of the room.
  localparam int unsigned ProgWidth = ItemCountWidth + 2;
  localparam int unsigned RoomWidth = 6;

  logic [MemberWidth:0] dies_kept;
  logic [MemberWidth:0] dies_left_q;
  logic [ProgWidth-1:0] per_sb_acc_q;
  logic [ProgWidth-1:0] per_sb_q;

  assign dies_kept = meta_dies_kept(cfg_i);

  // Add the pages once per die kept, and start again, so that per_sb follows
  // the configuration a few dozen cycles late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dies_left_q  <= '0;
      per_sb_acc_q <= '0;
      per_sb_q     <= '0;
    end else if (dies_left_q == '0) begin
      per_sb_q     <= per_sb_acc_q;
      per_sb_acc_q <= '0;
      dies_left_q  <= dies_kept;
    end else begin
      per_sb_acc_q <= per_sb_acc_q + ProgWidth'(cfg_i.pages);
      dies_left_q  <= dies_left_q - 1'b1;
    end
  end

  function automatic logic [ProgWidth-1:0] room_programs(input logic [RoomWidth-1:0] sbs,
                                                         input logic [ProgWidth-1:0] per_sb);
    logic [ProgWidth-1:0] sum;
    sum = '0;
    for (int b = 0; b < RoomWidth; b++) begin
      if (sbs[b]) begin
        sum = sum + (per_sb << b);
      end
    end
    return sum;
  endfunction

  // Walk the groups from the oldest, one a cycle, in four registered stages:
  // the ring steps of the older groups and the items left, the room in
  // superblocks, the programs each stands for, the compare. The log is short
  // from the end of a pass in which any group failed.
  logic [   GroupPtrWidth:0] scan_pos_q;
  logic                      scan_fail_q;
  logic                      scan_short_q;
  logic                      run_fresh_q;
  logic                      a_valid_q;
  logic                      a_last_q;
  logic                      a_fresh_q;
  logic [         SbWidth:0] a_older_q;
  logic [  ItemCountWidth:0] a_need_q;
  logic                      r_valid_q;
  logic                      r_last_q;
  logic                      r_fresh_q;
  logic [         SbWidth:0] r_room_q;
  logic [     ProgWidth-1:0] r_need_q;
  logic                      b_valid_q;
  logic                      b_last_q;
  logic                      b_fresh_q;
  logic [     ProgWidth-1:0] b_room_q;
  logic [     ProgWidth-1:0] b_need_q;
  logic                      verdict_fresh_q;
  logic [ GroupPtrWidth-1:0] scan_entry;
  logic [ GroupPtrWidth-1:0] scan_before;
  logic                      scan_valid;
  logic                      scan_last;
  logic                      scan_fresh;
  logic                      scan_change;
  logic                      verdict_take;
  logic                      verdict_fail;
  logic [         SbWidth:0] scan_older;
  logic [ItemCountWidth-1:0] scan_age;
  logic [  ItemCountWidth:0] scan_left;
  logic [         SbWidth:0] older_kept;
  logic [     ProgWidth-1:0] need_programs;

  // Note every change of the erased and held superblocks, the tail or the
  // groups. Progress of the checkpoint only lowers what a group needs, so it
  // is left out.
  assign scan_change = erase_done_i || stream_opened || enter_room || enter_reserve || group_push_i ||
                       seal_pop || group_pop || (placed && !tail_valid_q);

  assign scan_entry = group_rd_q + GroupPtrWidth'(scan_pos_q);
  assign scan_before = scan_entry - 1'b1;
  assign scan_valid = (scan_pos_q < group_count_q);
  assign scan_last = (scan_pos_q + 1'b1 >= group_count_q);
  assign scan_fresh = ((scan_pos_q == '0) || run_fresh_q) && !scan_change;
  assign scan_older = (scan_pos_q == '0) ? '0 : ahead(
      group_end_q[scan_before], tail_sb_q, range_len
  );
  assign scan_age = items_done_i - group_item_q[scan_entry];
  assign scan_left = {1'b0, round_items_i} - {scan_age[ItemCountWidth-1], scan_age};
  assign older_kept = (a_older_q > (SbWidth + 1)'(held_owed)) ? a_older_q - (SbWidth + 1)'(held_owed) : '0;
  assign need_programs = ProgWidth'(meta_short_programs(MetaProgWidth'(a_need_q)));
  assign verdict_take = b_valid_q && b_last_q;
  assign verdict_fail = scan_fail_q || (b_need_q > b_room_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_pos_q      <= '0;
      scan_fail_q     <= 1'b0;
      scan_short_q    <= 1'b0;
      run_fresh_q     <= 1'b0;
      a_valid_q       <= 1'b0;
      a_last_q        <= 1'b0;
      a_fresh_q       <= 1'b0;
      a_older_q       <= '0;
      a_need_q        <= '0;
      r_valid_q       <= 1'b0;
      r_last_q        <= 1'b0;
      r_fresh_q       <= 1'b0;
      r_room_q        <= '0;
      r_need_q        <= '0;
      b_valid_q       <= 1'b0;
      b_last_q        <= 1'b0;
      b_fresh_q       <= 1'b0;
      b_room_q        <= '0;
      b_need_q        <= '0;
      verdict_fresh_q <= 1'b0;
    end else if (clear_i || restart_i) begin
      scan_pos_q      <= '0;
      scan_fail_q     <= 1'b0;
      scan_short_q    <= 1'b0;
      run_fresh_q     <= 1'b0;
      a_valid_q       <= 1'b0;
      r_valid_q       <= 1'b0;
      b_valid_q       <= 1'b0;
      verdict_fresh_q <= 1'b0;
    end else begin
      // Ring steps of the older groups and items left of the group at the
      // scan position. A count already reached leaves nothing, and one still
      // ahead of the done count leaves more than a round.
      a_valid_q   <= scan_valid;
      a_last_q    <= scan_last;
      a_fresh_q   <= scan_fresh;
      run_fresh_q <= scan_fresh;
      a_older_q   <= scan_older;
      a_need_q    <= scan_left[ItemCountWidth] ? '0 : scan_left;
      if (scan_last || !scan_valid) begin
        scan_pos_q <= '0;
      end else begin
        scan_pos_q <= scan_pos_q + 1'b1;
      end

      // Room in superblocks. The first superblocks that the log erases go to
      // the held ones it lacks, so only the rest count for the stream.
      r_valid_q <= a_valid_q;
      r_last_q  <= a_last_q;
      r_fresh_q <= a_fresh_q && !scan_change;
      r_room_q  <= free_ahead + older_kept;
      r_need_q  <= need_programs;

      // Programs of the room
      b_valid_q <= r_valid_q;
      b_last_q  <= r_last_q;
      b_fresh_q <= r_fresh_q && !scan_change;
      b_need_q  <= r_need_q;
      if (r_room_q >= (SbWidth + 1)'(1 << RoomWidth)) begin
        b_room_q <= '1;
      end else begin
        b_room_q <= room_programs(RoomWidth'(r_room_q), per_sb_q);
      end

      // Compare, and take the pass's verdict at its last group. The verdict
      // is fresh when no change came since its pass started.
      if (b_valid_q) begin
        if (b_last_q) begin
          scan_short_q <= verdict_fail;
          scan_fail_q  <= 1'b0;
        end else begin
          scan_fail_q <= verdict_fail;
        end
      end else if (!r_valid_q && !a_valid_q && !scan_valid) begin
        scan_short_q <= 1'b0;
        scan_fail_q  <= 1'b0;
      end
      if (verdict_take) begin
        verdict_fresh_q <= b_fresh_q && !scan_change;
      end else if (!b_valid_q && !r_valid_q && !a_valid_q && !scan_valid) begin
        verdict_fresh_q <= !scan_change;
      end else if (scan_change) begin
        verdict_fresh_q <= 1'b0;
      end
    end
  end

  // Let the stream write up to the oldest superblock in use during a mount's
  // hold, which appends no record, so a mount after a cut finds only copies
  // there. The hold ends once the reserve and the room are held, one more
  // usable erased superblock lies ahead of the stream (two without a reserve,
  // the room before the oldest in use among them), and no group is short of
  // room. Count superblocks rather than ring steps, because the stream skips a
  // superblock that lost its members. Before the first unit the count still
  // holds the restart superblock, and the mount then takes it for its hold.
  // Take the group verdict only from a pass that began after the last change,
  // because an older pass can have counted an erase that then restores the
  // reserve.
  logic [SbWidth:0] room_least;

  assign room_least = (cur_valid_q ? (SbWidth + 1)'(2) : (SbWidth + 1)'(3)) + (SbWidth + 1)'(reserve_on);
  assign room_o = (free_q >= room_least) && (!reserve_on || (held_q == 2'd2)) && verdict_fresh_q && !scan_short_q;

  // Run the checkpoint without credit once half the other superblocks are in
  // use, and hold the updates as well when a group is short of room or one
  // superblock is left ahead. One left keeps a spare for the power-fail flush
  // in a range without a reserve. A two-superblock range holds the updates
  // only when none is left, because one is all it ever has. The hold counts
  // only what the stream may use, while the credit-free start counts the held
  // superblocks too. A hold always starts items without credit.
  logic [SbWidth:0] other_span;
  logic [SbWidth:0] stream_span;
  logic [SbWidth:0] short_limit;
  logic [SbWidth:0] eager_limit;
  logic [SbWidth:0] held_count;
  logic             restart_kept;

  // Count the superblock before the oldest in use as held while the reserve
  // is empty, as it is after a mount
  assign restart_kept = (free_q != '0) && !last_open_q;
  assign held_count = (reserve_on && (held_q != '0)) ? (SbWidth + 1)'(held_q) : (SbWidth + 1)'(restart_kept);
  assign held_owed = (reserve_on ? 2'd2 : 2'd1) - held_count[1:0];
  assign other_span = (usable_q != '0) ? usable_q - 1'b1 : '0;
  assign stream_span = reserve_on ? usable_q - (SbWidth + 1)'(3) : ((other_span != '0) ? other_span - 1'b1 : '0);
  assign free_ahead = free_q - held_count;
  assign short_limit = (stream_span >= (SbWidth + 1)'(2)) ? (SbWidth + 1)'(1) : '0;
  assign eager_limit = (other_span + 1'b1) >> 1;
  assign short_o = (free_ahead <= short_limit) || scan_short_q;
  assign eager_o = (free_q <= eager_limit) || short_o || hold_i;

  assign quiet_o = (erase_step_q == ErIdle);

  logic unused_inputs;
  assign unused_inputs = ^{meta_tag_i[OpTagWidth-1:3], meta_done_i.tag[OpTagWidth-1:3], meta_done_i.ppa};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_erase_handshake, erase_valid_o, erase_ready_i, erase_sb_o)
  `MW_ASSERT(a_push_alone, !(group_push_i && seal_pop))
  `MW_ASSERT(a_tag_once, !(meta_fire_i && open_q[meta_tag_i[2:0]]))
  `MW_ASSERT(a_done_open, !(meta_done_valid_i && !open_q[meta_done_i.tag[2:0]]))
  `MW_ASSERT(a_seal_room, !(switch_block && seal_full))
  `MW_ASSERT(a_group_room,
             !(seal_pop && group_full && (range_len <= (SbWidth + 1)'(GroupDepth + 1))))
  `MW_ASSERT(a_free_counted, !(stream_opened && (free_q == '0) && !clear_i && !restart_i))
  `MW_ASSERT(a_entered_first, !(stream_moved && placed && (meta_done_i.ppa.block == fresh_sb_q)))

  // Keep the erased superblocks by number as well. A unit never lands in one
  // that is still counted as erased, and the count never drifts from them.
`ifndef SYNTHESIS
  localparam int unsigned SbCount = 1 << SbWidth;

  logic [SbCount-1:0] erased_map_q;
  logic [  SbWidth:0] erased_total_q;
  logic               opened_erased;
  logic               erased_new;

  assign opened_erased = stream_opened && erased_map_q[opened_sb];
  assign erased_new = erased_usable && !erased_map_q[erase_done_sb_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erased_map_q   <= '0;
      erased_total_q <= '0;
    end else if (clear_i) begin
      erased_map_q   <= '0;
      erased_total_q <= '0;
    end else begin
      if (opened_erased) begin
        erased_map_q[opened_sb] <= 1'b0;
      end
      if (erased_usable) begin
        erased_map_q[erase_done_sb_i] <= 1'b1;
      end
      erased_total_q <= erased_total_q + (SbWidth + 1)'(erased_new) - (SbWidth + 1)'(opened_erased);
    end
  end
`endif

  `MW_ASSERT(a_free_by_number, free_q == erased_total_q)
  `MW_ASSERT(a_opened_erased, !(stream_opened && !erased_map_q[opened_sb] && !clear_i))
  `MW_ASSERT(a_erased_once, !(erased_usable && erased_map_q[erase_done_sb_i] && !clear_i))
  `MW_ASSERT(
      a_placed_counted,
      !(placed && erased_map_q[meta_done_i.ppa.block] && !(stream_opened && (opened_sb == meta_done_i.ppa.block))))
  `MW_ASSERT(a_never_erase_current, !(erase_valid_o && cur_valid_q && (erase_sb_o == cur_sb_q)))
  `MW_ASSERT(
      a_erase_in_range,
      !(erase_valid_o && ((erase_sb_o < cfg_i.meta_sb_first) || (erase_sb_o > cfg_i.meta_sb_last))))
  `MW_ASSERT(a_held_free, !reserve_on || (free_q >= (SbWidth + 1)'(held_q)) || clear_i || restart_i)
  `MW_ASSERT(
      a_reserve_kept,
      !(placed && !late_done && reserve_on && (held_q != '0) && !hold_i && ((meta_done_i.ppa.block == room_sb_q) || ((held_q == 2'd2) && (meta_done_i.ppa.block == reserve_sb_q)))))
  // The power-fail flush has the reserve whenever the journal takes records
  `MW_ASSERT(a_reserve_held, (live_i && reserve_on && !clear_i && !restart_i) |-> (held_q == 2'd2))
  `MW_ASSERT(a_pf_target_known, (pf_valid_o && !spare_room) |-> (pf_mask_o != '0))
  // The hold ends with every held superblock back and one more for the stream
  `MW_ASSERT(a_hold_end_room, room_o |-> ((held_owed == '0) && (free_ahead != '0) && !scan_short_q))

  // An erase that yields a usable superblock never takes room from a group,
  // so a group goes short only after the stream opened a superblock, a
  // failure, a new group or a change of the held ones or the configuration
`ifndef SYNTHESIS
  logic                      verdict_room_q;
  logic                      reserve_was_q;
  logic [ItemCountWidth-1:0] round_was_q;
  logic                      room_taken;

  assign room_taken = stream_opened || enter_room || enter_reserve || group_push_i || seal_pop ||
                      (erased_meta && !erased_usable) || (placed && !tail_valid_q) ||
                      (reserve_on != reserve_was_q) || (round_items_i != round_was_q) ||
                      ((dies_left_q == '0) && (per_sb_acc_q != per_sb_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_room_q <= 1'b0;
      reserve_was_q  <= 1'b0;
      round_was_q    <= '0;
    end else begin
      reserve_was_q <= reserve_on;
      round_was_q   <= round_items_i;
      if (clear_i || restart_i || room_taken) begin
        verdict_room_q <= 1'b0;
      end else if (verdict_take && b_fresh_q) begin
        verdict_room_q <= !verdict_fail;
      end
    end
  end
`endif

  `MW_ASSERT(a_room_kept,
             (verdict_room_q && verdict_take && b_fresh_q && !scan_change) |-> !verdict_fail)
  `MW_COVER(c_reclaim, reclaim_go)
  `MW_COVER(c_group_fold, seal_pop && group_full)
  `MW_COVER(c_pf_reserve, pf_valid_o && !spare_room)
  `MW_COVER(c_late_done, late_done)
  `MW_COVER(c_left_early, stream_left)
  `MW_COVER(c_seal_several, seal_push && (meta_done_i.ppa.block != ring_next(
            cur_sb_q, cfg_i.meta_sb_first, cfg_i.meta_sb_last)))
  `MW_COVER(c_skip_counted, erase_done_i && erase_done_meta_i && !erased_usable)

endmodule
