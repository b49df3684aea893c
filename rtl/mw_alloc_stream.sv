// Allocator stream contexts

module mw_alloc_stream
  import mw_pkg::*;
#(
    localparam int unsigned KWidth = DieIdWidth
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [            15:0] pad_timeout_i,
    input logic [JrnlSeqWidth-1:0] jrnl_durable_i,
    input logic [  NumStreams-1:0] pad_hold_i,

    // Intake action on one stream
    input logic                          in_valid_i,
    input logic [       StreamWidth-1:0] in_stream_i,
    input logic [       StreamWidth-1:0] act_stream_i,
    input logic [     ProgSlotWidth-1:0] act_slot_i,
    input logic [ProgUnitCountWidth-1:0] act_j_i,
    input logic                          act_is_last_i,
    input logic [            KWidth-1:0] act_next_k_i,
    input logic [         MaxPlanes-1:0] act_next_planes_i,
    input logic                          unit_write_i,
    input logic                          prog_push_i,
    input logic                          sb_end_i,
    input logic                          abandon_i,
    input logic                          abandon_current_i,

    // Opened superblock
    input logic                       open_done_i,
    input logic [    StreamWidth-1:0] open_stream_i,
    input logic [        SbWidth-1:0] open_sb_i,
    input logic [     MaxMembers-1:0] open_mask_i,
    input logic [   JrnlSeqWidth-1:0] open_seq_i,
    input logic [ValidCountWidth-1:0] open_capacity_i,
    input logic [         KWidth-1:0] open_first_i,
    input logic [         KWidth-1:0] open_last_i,

    // Failed program and drained accumulator
    input logic                   retire_i,
    input logic [StreamWidth-1:0] retire_stream_i,
    input logic [    SbWidth-1:0] retire_sb_i,
    input logic [ MaxMembers-1:0] retire_members_i,
    input logic [  MemberWidth:0] meta_min_i,
    input logic                   close_done_valid_i,
    input logic [   AccWidth-1:0] close_done_acc_i,

    // Stream state
    output logic     [NumStreams-1:0]                         used_o,
    output logic     [NumStreams-1:0]                         cur_valid_o,
    output logic     [NumStreams-1:0][           SbWidth-1:0] cur_sb_o,
    output logic     [NumStreams-1:0][        MaxMembers-1:0] cur_mask_o,
    output logic     [NumStreams-1:0][         PageWidth-1:0] cur_page_o,
    output logic     [NumStreams-1:0][            KWidth-1:0] cur_k_o,
    output logic     [NumStreams-1:0][            KWidth-1:0] cur_last_o,
    output logic     [NumStreams-1:0][   ValidCountWidth-1:0] cur_capacity_o,
    output logic     [NumStreams-1:0]                         next_valid_o,
    output logic     [NumStreams-1:0][           SbWidth-1:0] next_sb_o,
    output logic     [NumStreams-1:0][        MaxMembers-1:0] next_mask_o,
    output logic     [NumStreams-1:0][            KWidth-1:0] cur_first_o,
    output logic     [NumStreams-1:0]                         prog_open_o,
    output logic     [NumStreams-1:0][     ProgSlotWidth-1:0] prog_slot_o,
    output logic     [NumStreams-1:0][ProgUnitCountWidth-1:0] prog_count_o,
    output logic     [NumStreams-1:0]                         acc_valid_o,
    output logic     [NumStreams-1:0][          AccWidth-1:0] acc_o,
    output logic     [NumStreams-1:0]                         empty_push_o,
    output logic     [NumStreams-1:0]                         abandon_o,
    output logic     [NumStreams-1:0][           SbWidth-1:0] abandon_sb_o,
    output logic     [NumStreams-1:0]                         gate_ok_o,
    output logic     [NumStreams-1:0]                         pad_want_o,
    output gc_room_t                                          gc_room_o
);

  `include "mw_assert.svh"

  localparam logic [StreamWidth-1:0] MetaStream = StreamWidth'(NumStreams - 1);

  // ---------------------------------------------------------------------------
  // Stream registers
  // ---------------------------------------------------------------------------

  logic [NumStreams-1:0] used_q, used_d;
  logic [NumStreams-1:0] cur_valid_q, cur_valid_d;
  logic [NumStreams-1:0][SbWidth-1:0] cur_sb_q, cur_sb_d;
  logic [NumStreams-1:0][MaxMembers-1:0] cur_mask_q, cur_mask_d;
  logic [NumStreams-1:0][PageWidth-1:0] cur_page_q, cur_page_d;
  logic [NumStreams-1:0][KWidth-1:0] cur_k_q, cur_k_d;
  logic [NumStreams-1:0][KWidth-1:0] cur_first_q, cur_first_d;
  logic [NumStreams-1:0][KWidth-1:0] cur_last_q, cur_last_d;
  logic [NumStreams-1:0][JrnlSeqWidth-1:0] cur_seq_q, cur_seq_d;
  logic [NumStreams-1:0][ValidCountWidth-1:0] cur_capacity_q, cur_capacity_d;
  logic [NumStreams-1:0] next_valid_q, next_valid_d;
  logic [NumStreams-1:0][SbWidth-1:0] next_sb_q, next_sb_d;
  logic [NumStreams-1:0][MaxMembers-1:0] next_mask_q, next_mask_d;
  logic [NumStreams-1:0][KWidth-1:0] next_first_q, next_first_d;
  logic [NumStreams-1:0][KWidth-1:0] next_last_q, next_last_d;
  logic [NumStreams-1:0][JrnlSeqWidth-1:0] next_seq_q, next_seq_d;
  logic [NumStreams-1:0][ValidCountWidth-1:0] next_capacity_q, next_capacity_d;
  logic [NumStreams-1:0] prog_open_q, prog_open_d;
  logic [NumStreams-1:0][ProgSlotWidth-1:0] prog_slot_q, prog_slot_d;
  logic [NumStreams-1:0][ProgUnitCountWidth-1:0] prog_count_q, prog_count_d;
  logic [NumStreams-1:0][15:0] prog_age_q, prog_age_d;
  logic [NumStreams-1:0] padding_q, padding_d;
  logic [NumStreams-1:0] acc_valid_q, acc_valid_d;
  logic [NumStreams-1:0][AccWidth-1:0] acc_q, acc_d;
  logic [NumStreams-1:0] empty_push_q, empty_push_d;
  logic [NumStreams-1:0] abandon_q, abandon_d;
  logic [NumStreams-1:0][SbWidth-1:0] abandon_sb_q, abandon_sb_d;
  logic [NumAccumulators-1:0] acc_busy_q, acc_busy_d;
  logic [NumStreams-1:0][ValidCountWidth-1:0] room_q, room_d;
  logic [MaxMembers-1:0] shrink_q, shrink_d;

  // Members of the metadata superblock still good once its failed blocks are
  // left out, and the stripe extent of those members
  logic [MaxMembers-1:0] meta_kept;
  logic [ MemberWidth:0] meta_kept_count;
  logic [MaxMembers-1:0] meta_row_mask;
  logic [    KWidth-1:0] meta_row_first;
  logic [    KWidth-1:0] meta_row_last;
  logic                  meta_shrink;
  logic                  meta_leaving;

  assign meta_kept = cur_mask_q[MetaStream] & ~shrink_q & ~retire_members_i;

  // Ignore a failure in the superblock the stream is leaving, because its
  // members must not be taken out of the next one
  assign meta_leaving = (sb_end_i || (abandon_i && abandon_current_i)) && (act_stream_i == MetaStream);
  assign meta_shrink = retire_i && (retire_stream_i == MetaStream) && cur_valid_q[MetaStream] &&
                       (retire_sb_i == cur_sb_q[MetaStream]) && (meta_kept_count >= meta_min_i) &&
                       !meta_leaving;
  assign meta_row_mask = cur_mask_q[MetaStream] & ~shrink_q;

  always_comb begin
    meta_kept_count = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      meta_kept_count = meta_kept_count + (MemberWidth + 1)'(meta_kept[m]);
    end
  end

  mw_alloc_extent u_meta_extent (
      .mask_i (meta_row_mask),
      .first_o(meta_row_first),
      .last_o (meta_row_last)
  );

  // Move the metadata cursor off the failed members between die programs. The
  // stream takes no unit while the move waits. When only failed members are left
  // in the row, the row keeps its layout, and the die scheduler cancels the rest.
  logic [MaxMembers-1:0] meta_ahead_mask;
  logic [    KWidth-1:0] meta_ahead_k;
  logic [    KWidth-1:0] meta_ahead_unused;
  logic [ MaxPlanes-1:0] meta_ahead_planes;
  logic                  meta_acting;
  logic                  meta_reseat;

  always_comb begin
    meta_ahead_mask = '0;
    for (int k = 0; k < MaxDies; k++) begin
      for (int p = 0; p < MaxPlanes; p++) begin
        meta_ahead_mask[{
          k[ChWidth-1:0], k[KWidth-1:ChWidth], 1'(p)
        }] = meta_row_mask[{k[ChWidth-1:0], k[KWidth-1:ChWidth], 1'(p)}] &&
            (KWidth'(k) >= cur_k_q[MetaStream]);
      end
    end
    for (int p = 0; p < MaxPlanes; p++) begin
      meta_ahead_planes[p] = meta_row_mask[{
        meta_ahead_k[ChWidth-1:0], meta_ahead_k[KWidth-1:ChWidth], 1'(p)
      }];
    end
  end

  mw_alloc_extent u_meta_ahead (
      .mask_i (meta_ahead_mask),
      .first_o(meta_ahead_k),
      .last_o (meta_ahead_unused)
  );

  // Registers alone decide the move, because it closes the stream's gate. No
  // pad, empty push or abandon of the stream can be pending while it waits.
  assign meta_acting = (act_stream_i == MetaStream) && (unit_write_i || prog_push_i || abandon_i);
  assign meta_reseat = (shrink_q != '0) && cur_valid_q[MetaStream] && !prog_open_q[MetaStream] &&
                       !empty_push_q[MetaStream] && !abandon_q[MetaStream] &&
                       (meta_ahead_mask != '0);

  // Journal gate of each stream's open superblock
  // The gate is durable - (seq + 1) >= 0 in sequence order. It is written as
  // durable + ~seq, which is the same sum with one adder instead of two.
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      logic [JrnlSeqWidth-1:0] distance;
      distance = jrnl_durable_i + ~cur_seq_q[s];
      gate_ok_o[s] = (StreamWidth'(s) == MetaStream) ? !meta_reseat : !distance[JrnlSeqWidth-1];
      pad_want_o[s] = prog_open_q[s] && (prog_age_q[s] >= pad_timeout_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Stream state update
  // ---------------------------------------------------------------------------

  logic                   acc_grant;
  logic [StreamWidth-1:0] acc_grant_stream;
  logic [   AccWidth-1:0] acc_grant_acc;

  always_comb begin
    used_d = used_q;
    cur_valid_d = cur_valid_q;
    cur_sb_d = cur_sb_q;
    cur_mask_d = cur_mask_q;
    cur_page_d = cur_page_q;
    cur_k_d = cur_k_q;
    cur_first_d = cur_first_q;
    cur_last_d = cur_last_q;
    cur_seq_d = cur_seq_q;
    cur_capacity_d = cur_capacity_q;
    next_valid_d = next_valid_q;
    next_sb_d = next_sb_q;
    next_mask_d = next_mask_q;
    next_first_d = next_first_q;
    next_last_d = next_last_q;
    next_seq_d = next_seq_q;
    next_capacity_d = next_capacity_q;
    prog_open_d = prog_open_q;
    prog_slot_d = prog_slot_q;
    prog_count_d = prog_count_q;
    prog_age_d = prog_age_q;
    padding_d = padding_q;
    acc_valid_d = acc_valid_q;
    acc_d = acc_q;
    empty_push_d = empty_push_q;
    abandon_d = abandon_q;
    abandon_sb_d = abandon_sb_q;
    acc_busy_d = acc_busy_q;
    room_d = room_q;
    shrink_d = shrink_q;

    // Each stream updates from its own registers when an action names it, so no
    // register is read through the stream index
    for (int s = 0; s < NumStreams; s++) begin
      logic act;
      logic opened;
      logic padding;
      act = (act_stream_i == StreamWidth'(s));
      opened = open_done_i && (open_stream_i == StreamWidth'(s));

      // A write while the stream wants a pad is that pad, because a pad request
      // keeps every unit out of the intake
      padding = padding_q[s] || (unit_write_i && act && pad_want_o[s]);

      // Age the program being assembled
      // A held stream restarts its count every cycle, so it pads PAD_TIMEOUT
      // cycles after the hold ends. A hold that comes after the first pad leaves
      // the count alone, because a unit placed behind a pad would make the
      // completion engines take the pad as data.
      if (pad_hold_i[s] && !padding) begin
        prog_age_d[s] = '0;
      end else if (prog_open_q[s] && (prog_age_q[s] != '1)) begin
        prog_age_d[s] = prog_age_q[s] + 1'b1;
      end

      if (in_valid_i && (in_stream_i == StreamWidth'(s))) begin
        used_d[s] = 1'b1;
      end

      // Write a unit or pad at the cursor
      if (unit_write_i && act) begin
        prog_open_d[s]  = 1'b1;
        prog_slot_d[s]  = act_slot_i;
        prog_count_d[s] = act_j_i + 1'b1;
        room_d[s]       = room_q[s] - 1'b1;
        if (!prog_open_q[s]) begin
          prog_age_d[s] = '0;
        end
      end

      // Advance the cursor past a finished die program
      if (prog_push_i && act) begin
        prog_open_d[s]  = 1'b0;
        prog_count_d[s] = '0;
        empty_push_d[s] = 1'b0;
        if (act_is_last_i) begin
          acc_valid_d[s] = 1'b0;
          cur_k_d[s] = cur_first_q[s];
          cur_page_d[s] = cur_page_q[s] + 1'b1;

          // Leave the failed blocks out from the next row on where the cursor
          // found no good member ahead of it in this row
          if ((StreamWidth'(s) == MetaStream) && (shrink_q != '0)) begin
            cur_mask_d[MetaStream]  = meta_row_mask;
            cur_first_d[MetaStream] = meta_row_first;
            cur_last_d[MetaStream]  = meta_row_last;
            cur_k_d[MetaStream]     = meta_row_first;
            shrink_d                = '0;
          end
          if (sb_end_i) begin
            cur_valid_d[s] = next_valid_q[s];
          end
        end else begin
          cur_k_d[s] = act_next_k_i;
          if ((act_next_k_i == cur_last_q[s]) && (act_next_planes_i != 2'b11)) begin
            empty_push_d[s] = 1'b1;
          end
        end
      end

      // Abandon the superblock of a failed program
      if (abandon_i && act) begin
        abandon_d[s] = 1'b0;
        if (abandon_current_i) begin
          prog_open_d[s]  = 1'b0;
          prog_count_d[s] = '0;
          empty_push_d[s] = 1'b0;
          acc_valid_d[s]  = 1'b0;
          cur_valid_d[s]  = next_valid_q[s];
        end
      end

      // Pad the program to its end once it has a pad unit
      padding_d[s] = padding && prog_open_d[s];

      // Move to the superblock opened ahead
      if ((sb_end_i || (abandon_i && abandon_current_i)) && act && (StreamWidth'(s) == MetaStream)) begin
        shrink_d = '0;
      end
      if ((sb_end_i || (abandon_i && abandon_current_i)) && act && next_valid_q[s]) begin
        next_valid_d[s] = 1'b0;
        cur_sb_d[s] = next_sb_q[s];
        cur_mask_d[s] = next_mask_q[s];
        cur_first_d[s] = next_first_q[s];
        cur_last_d[s] = next_last_q[s];
        cur_k_d[s] = next_first_q[s];
        cur_page_d[s] = '0;
        cur_seq_d[s] = next_seq_q[s];
        cur_capacity_d[s] = next_capacity_q[s];
        room_d[s] = next_capacity_q[s];
      end

      // Install a newly opened superblock
      if (opened && !cur_valid_d[s]) begin
        cur_valid_d[s] = 1'b1;
        cur_sb_d[s] = open_sb_i;
        cur_mask_d[s] = open_mask_i;
        cur_first_d[s] = open_first_i;
        cur_last_d[s] = open_last_i;
        cur_k_d[s] = open_first_i;
        cur_page_d[s] = '0;
        cur_seq_d[s] = open_seq_i;
        cur_capacity_d[s] = open_capacity_i;
        room_d[s] = open_capacity_i;
      end else if (opened) begin
        next_valid_d[s] = 1'b1;
        next_sb_d[s] = open_sb_i;
        next_mask_d[s] = open_mask_i;
        next_first_d[s] = open_first_i;
        next_last_d[s] = open_last_i;
        next_seq_d[s] = open_seq_i;
        next_capacity_d[s] = open_capacity_i;
      end

      // Leave the failed members out of the rest of the metadata row
      if (meta_reseat && (StreamWidth'(s) == MetaStream)) begin
        cur_mask_d[MetaStream]  = meta_row_mask;
        cur_first_d[MetaStream] = meta_row_first;
        cur_last_d[MetaStream]  = meta_row_last;
        cur_k_d[MetaStream]     = meta_ahead_k;
        shrink_d                = '0;
        if ((meta_ahead_k == meta_row_last) && (meta_ahead_planes != 2'b11)) begin
          empty_push_d[MetaStream] = 1'b1;
        end
      end

      // Take a retire request from a failed program. A data stream abandons its
      // superblock, and the metadata stream stays while enough members are left.
      if (meta_shrink && (StreamWidth'(s) == MetaStream)) begin
        // A second failure of a block already left out finds it gone from the mask
        shrink_d = shrink_d | (retire_members_i & cur_mask_d[MetaStream]);
      end else if (retire_i && (retire_stream_i == StreamWidth'(s))) begin
        abandon_d[s] = 1'b1;
        abandon_sb_d[s] = retire_sb_i;
      end

      // Hand a free accumulator to the stream
      if (acc_grant && (acc_grant_stream == StreamWidth'(s))) begin
        acc_valid_d[s] = 1'b1;
        acc_d[s] = acc_grant_acc;
      end
    end

    // Accumulator turnover
    if (close_done_valid_i) begin
      acc_busy_d[close_done_acc_i] = 1'b0;
    end
    if (acc_grant) begin
      acc_busy_d[acc_grant_acc] = 1'b1;
    end
  end

  // Grant a free accumulator to one stream a cycle
  always_comb begin
    acc_grant = 1'b0;
    acc_grant_stream = '0;
    acc_grant_acc = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (used_q[s] && !acc_valid_q[s]) begin
        acc_grant = 1'b1;
        acc_grant_stream = StreamWidth'(s);
      end
    end
    for (int a = NumAccumulators - 1; a >= 0; a--) begin
      if (!acc_busy_q[a]) begin
        acc_grant_acc = AccWidth'(a);
      end
    end
    acc_grant = acc_grant && !(&acc_busy_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q          <= '0;
      cur_valid_q     <= '0;
      cur_sb_q        <= '0;
      cur_mask_q      <= '0;
      cur_page_q      <= '0;
      cur_k_q         <= '0;
      cur_first_q     <= '0;
      cur_last_q      <= '0;
      cur_seq_q       <= '0;
      cur_capacity_q  <= '0;
      next_valid_q    <= '0;
      next_sb_q       <= '0;
      next_mask_q     <= '0;
      next_first_q    <= '0;
      next_last_q     <= '0;
      next_seq_q      <= '0;
      next_capacity_q <= '0;
      prog_open_q     <= '0;
      prog_slot_q     <= '0;
      prog_count_q    <= '0;
      prog_age_q      <= '0;
      padding_q       <= '0;
      acc_valid_q     <= '0;
      acc_q           <= '0;
      empty_push_q    <= '0;
      abandon_q       <= '0;
      abandon_sb_q    <= '0;
      acc_busy_q      <= '0;
      room_q          <= '0;
      shrink_q        <= '0;
    end else begin
      used_q          <= used_d;
      cur_valid_q     <= cur_valid_d;
      cur_sb_q        <= cur_sb_d;
      cur_mask_q      <= cur_mask_d;
      cur_page_q      <= cur_page_d;
      cur_k_q         <= cur_k_d;
      cur_first_q     <= cur_first_d;
      cur_last_q      <= cur_last_d;
      cur_seq_q       <= cur_seq_d;
      cur_capacity_q  <= cur_capacity_d;
      next_valid_q    <= next_valid_d;
      next_sb_q       <= next_sb_d;
      next_mask_q     <= next_mask_d;
      next_first_q    <= next_first_d;
      next_last_q     <= next_last_d;
      next_seq_q      <= next_seq_d;
      next_capacity_q <= next_capacity_d;
      prog_open_q     <= prog_open_d;
      prog_slot_q     <= prog_slot_d;
      prog_count_q    <= prog_count_d;
      prog_age_q      <= prog_age_d;
      padding_q       <= padding_d;
      acc_valid_q     <= acc_valid_d;
      acc_q           <= acc_d;
      empty_push_q    <= empty_push_d;
      abandon_q       <= abandon_d;
      abandon_sb_q    <= abandon_sb_d;
      acc_busy_q      <= acc_busy_d;
      room_q          <= room_d;
      shrink_q        <= shrink_d;
    end
  end


  assign used_o = used_q;
  assign cur_valid_o = cur_valid_q;
  assign cur_sb_o = cur_sb_q;
  assign cur_mask_o = cur_mask_q;
  assign cur_page_o = cur_page_q;
  assign cur_k_o = cur_k_q;
  assign cur_last_o = cur_last_q;
  assign cur_capacity_o = cur_capacity_q;
  assign next_valid_o = next_valid_q;
  assign next_sb_o = next_sb_q;
  assign next_mask_o = next_mask_q;
  assign cur_first_o = cur_first_q;
  assign prog_open_o = prog_open_q;
  assign prog_slot_o = prog_slot_q;
  assign prog_count_o = prog_count_q;
  assign acc_valid_o = acc_valid_q;
  assign acc_o = acc_q;
  assign empty_push_o = empty_push_q;
  assign abandon_o = abandon_q;
  assign abandon_sb_o = abandon_sb_q;

  // Units left to the GC stream of each partition
  // A superblock opened ahead counts whole, because it has already left the free count.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [StreamWidth-1:0] gc;
      gc = StreamWidth'(3 * p + TempGc);
      gc_room_o[p] = (cur_valid_q[gc] ? room_q[gc] : '0) +
                     (next_valid_q[gc] ? next_capacity_q[gc] : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic acc_shared;
  always_comb begin
    acc_shared = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      for (int t = s + 1; t < NumStreams; t++) begin
        if (acc_valid_q[s] && acc_valid_q[t] && (acc_q[s] == acc_q[t])) begin
          acc_shared = 1'b1;
        end
      end
    end
  end

  logic close_owned;
  always_comb begin
    close_owned = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      if (acc_valid_q[s] && (acc_q[s] == close_done_acc_i)) begin
        close_owned = 1'b1;
      end
    end
  end

  `MW_ASSERT(a_room_left,
             (unit_write_i && (act_stream_i != MetaStream)) |-> (room_q[act_stream_i] != '0))
  `MW_ASSERT(a_acc_exclusive, !acc_shared)
  `MW_ASSERT(a_pad_to_end, (unit_write_i && padding_q[act_stream_i]) |-> pad_want_o[act_stream_i])
  `MW_ASSERT(a_shrink_in_mask, (shrink_q & ~cur_mask_q[MetaStream]) == '0)
  `MW_ASSERT(a_shrink_current, (shrink_q != '0) |-> cur_valid_q[MetaStream])
  `MW_ASSERT(a_meta_row_members,
             (cur_valid_q[MetaStream] && (shrink_q != '0)) |-> (meta_row_mask != '0))
  `MW_ASSERT(a_meta_reseat_alone, meta_reseat |-> !meta_acting)
  `MW_COVER(c_meta_reseat_moves, meta_reseat && (meta_ahead_k != cur_k_q[MetaStream]))
  `MW_ASSERT(a_acc_grant_free, acc_grant |-> !acc_busy_q[acc_grant_acc])
  `MW_ASSERT(a_acc_held, (acc_valid_q & used_q) == acc_valid_q)
  `MW_ASSERT(a_close_done_drained,
             close_done_valid_i |-> (acc_busy_q[close_done_acc_i] && !close_owned))

endmodule
