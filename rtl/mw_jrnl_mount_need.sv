// Mount need table of the metadata log

module mw_jrnl_mount_need
  import mw_pkg::*;
#(
    parameter  int unsigned Slots          = 33,
    localparam int unsigned ItemCountWidth = 24,
    localparam int unsigned PosWidth       = $clog2(Slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // Reads the metadata range only
    /* verilator lint_off UNUSEDSIGNAL */
    input mount_cfg_t mcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ItemCountWidth-1:0] round_items_i,

    // Journal units of the scan
    input logic                    scan_start_i,
    input logic                    scan_done_i,
    input logic                    jrnl_valid_i,
    input logic [     SbWidth-1:0] jrnl_sb_i,
    input logic [JrnlSeqWidth-1:0] jrnl_first_i,

    // Log found by the scan. Copies in the newest superblock count as missing
    // when drop_newest_i is set.
    input logic [        SbWidth-1:0] oldest_sb_i,
    input logic [        SbWidth-1:0] newest_sb_i,
    input logic [MountEpochWidth-1:0] newest_epoch_i,
    input logic                       newest_jrnl_i,
    input logic                       drop_newest_i,

    // Loaded items in round order
    input logic      load_start_i,
    input logic      item_valid_i,
    input dir_item_t item_i,
    input logic      load_done_i,
    input logic      load_error_i,

    // Result
    output logic                      ready_o,
    output logic [ItemCountWidth-1:0] resume_o,
    output logic [      PosWidth-1:0] lead_zero_o,

    // Groups for the log, oldest first, from one position up to the newest superblock
    input  logic                      emit_i,
    input  logic [      PosWidth-1:0] emit_from_i,
    input  logic [      PosWidth-1:0] emit_last_i,
    output logic                      group_valid_o,
    output logic [       SbWidth-1:0] group_end_o,
    output logic [ItemCountWidth-1:0] group_count_o
);

  `include "mw_assert.svh"

  // Check the size, because the walks step one-hot copies from slot 1
  if (Slots < 2) begin : g_bad_slots
    $error("mw_jrnl_mount_need: Slots must be at least 2");
  end

  localparam int unsigned LineDepth = 3;

  typedef enum logic [2:0] {
    NdIdle,
    NdLoad,
    NdFlush,
    NdValue,
    NdPrefix,
    NdReady,
    NdEmit
  } need_step_e;

  need_step_e step_q;
  need_step_e step_d;

  logic [SbWidth:0] range_len;
  assign range_len = mcfg_i.meta_count;

  // Ring position of each superblock of the range, from the oldest in use
  logic [PosWidth-1:0] slot_pos_q[Slots];
  logic [PosWidth-1:0] oldest_slot;
  logic [PosWidth-1:0] newest_pos_q;

  assign oldest_slot = PosWidth'(oldest_sb_i - mcfg_i.meta_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_pos_q <= '0;
      for (int i = 0; i < Slots; i++) begin
        slot_pos_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Slots; i++) begin
        slot_pos_q[i] <= (PosWidth'(i) >= oldest_slot) ? PosWidth'(i) - oldest_slot :
                         PosWidth'(PosWidth'(i) + PosWidth'(range_len) - oldest_slot);
      end
      newest_pos_q <= slot_pos_q[PosWidth'(newest_sb_i-mcfg_i.meta_first)];
    end
  end

  // ---------------------------------------------------------------------------
  // Highest and lowest first sequence of the journal units in each superblock
  // ---------------------------------------------------------------------------

  logic                    jrnl_seen_q  [Slots];
  logic [JrnlSeqWidth-1:0] jrnl_high_q  [Slots];
  logic [JrnlSeqWidth-1:0] jrnl_low_q   [Slots];
  logic [    PosWidth-1:0] jrnl_slot;
  logic                    jrnl_valid_q;
  logic [       Slots-1:0] jrnl_hot_q;
  logic [JrnlSeqWidth-1:0] jrnl_first_q;
  logic                    jrnl_seen;
  logic [JrnlSeqWidth-1:0] jrnl_high;
  logic [JrnlSeqWidth-1:0] jrnl_low;

  assign jrnl_slot = PosWidth'(jrnl_sb_i - mcfg_i.meta_first);

  // Stage each journal unit with its superblock decoded, so that the table
  // update reads its entry through a one-hot select rather than a wide mux
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jrnl_valid_q <= 1'b0;
      jrnl_hot_q   <= '0;
      jrnl_first_q <= '0;
    end else begin
      jrnl_valid_q <= jrnl_valid_i && !scan_start_i;
      jrnl_first_q <= jrnl_first_i;
      for (int i = 0; i < Slots; i++) begin
        jrnl_hot_q[i] <= (jrnl_slot == PosWidth'(i));
      end
    end
  end

  always_comb begin
    jrnl_seen = 1'b0;
    jrnl_high = '0;
    jrnl_low  = '0;
    for (int i = 0; i < Slots; i++) begin
      jrnl_seen = jrnl_seen | (jrnl_hot_q[i] & jrnl_seen_q[i]);
      jrnl_high = jrnl_high | ({JrnlSeqWidth{jrnl_hot_q[i]}} & jrnl_high_q[i]);
      jrnl_low  = jrnl_low | ({JrnlSeqWidth{jrnl_hot_q[i]}} & jrnl_low_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Slots; i++) begin
        jrnl_seen_q[i] <= 1'b0;
        jrnl_high_q[i] <= '0;
        jrnl_low_q[i]  <= '0;
      end
    end else if (scan_start_i) begin
      for (int i = 0; i < Slots; i++) begin
        jrnl_seen_q[i] <= 1'b0;
      end
    end else if (jrnl_valid_q) begin
      for (int i = 0; i < Slots; i++) begin
        if (jrnl_hot_q[i]) begin
          if (!jrnl_seen || seq_reached(jrnl_first_q, jrnl_high)) begin
            jrnl_high_q[i] <= jrnl_first_q;
          end
          if (!jrnl_seen || seq_reached(jrnl_low, jrnl_first_q)) begin
            jrnl_low_q[i] <= jrnl_first_q;
          end
          jrnl_seen_q[i] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Where the records of each superblock end
  // ---------------------------------------------------------------------------

  // The records of a journal unit end before the first record of any unit
  // written after it, so a later superblock whose lowest first sequence lies
  // above the highest of S bounds the records of S. A later superblock whose
  // units straddle that sequence gives no bound, which only keeps S longer.
  // The walk takes one superblock per cycle after the scan, well before the
  // loaded items arrive.
  logic                    walk_busy_q;
  logic [    PosWidth-1:0] walk_slot_q;
  logic [       Slots-1:0] walk_hot_q;
  logic                    cand_valid_q;
  logic                    cand_seen_q;
  logic [JrnlSeqWidth-1:0] cand_low_q;
  logic [    PosWidth-1:0] cand_pos_q;
  logic                    bound_valid_q[Slots];
  logic [JrnlSeqWidth-1:0] bound_q      [Slots];
  logic                    walk_seen;
  logic [JrnlSeqWidth-1:0] walk_low;
  logic [    PosWidth-1:0] walk_pos;

  // Read the walked slot through its one-hot copy, because the slot count
  // alone would fan out to every bit of three slot-wide selects
  always_comb begin
    walk_seen = 1'b0;
    walk_low  = '0;
    walk_pos  = '0;
    for (int i = 0; i < Slots; i++) begin
      walk_seen = walk_seen | (walk_hot_q[i] & jrnl_seen_q[i]);
      walk_low  = walk_low | ({JrnlSeqWidth{walk_hot_q[i]}} & jrnl_low_q[i]);
      walk_pos  = walk_pos | ({PosWidth{walk_hot_q[i]}} & slot_pos_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_busy_q  <= 1'b0;
      walk_slot_q  <= '0;
      walk_hot_q   <= '0;
      cand_valid_q <= 1'b0;
      cand_seen_q  <= 1'b0;
      cand_low_q   <= '0;
      cand_pos_q   <= '0;
    end else begin
      // Step through the slots of the range
      if (scan_done_i) begin
        walk_busy_q <= 1'b1;
        walk_slot_q <= '0;
        walk_hot_q  <= Slots'(1);
      end else if (walk_busy_q) begin
        walk_busy_q <= (walk_slot_q + 1'b1 != PosWidth'(range_len));
        walk_slot_q <= walk_slot_q + 1'b1;
        walk_hot_q  <= walk_hot_q << 1;
      end

      // Register the candidate superblock
      cand_valid_q <= walk_busy_q;
      cand_seen_q  <= walk_seen;
      cand_low_q   <= walk_low;
      cand_pos_q   <= walk_pos;
    end
  end

  // Keep the lowest candidate above each superblock's highest first sequence
  logic [Slots-1:0] cand_above;
  logic [Slots-1:0] cand_lower;
  logic [Slots-1:0] label_inside;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      cand_above[i]   = jrnl_seen_q[i] && !seq_reached(jrnl_high_q[i], cand_low_q);
      cand_lower[i]   = !bound_valid_q[i] || !seq_reached(cand_low_q, bound_q[i]);
      label_inside[i] = !bound_valid_q[i] || !seq_reached(item_i.label, bound_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Slots; i++) begin
        bound_valid_q[i] <= 1'b0;
        bound_q[i]       <= '0;
      end
    end else if (scan_done_i) begin
      for (int i = 0; i < Slots; i++) begin
        bound_valid_q[i] <= 1'b0;
      end
    end else if (cand_valid_q && cand_seen_q) begin
      for (int i = 0; i < Slots; i++) begin
        if (cand_above[i] && cand_lower[i] && (cand_pos_q > slot_pos_q[i])) begin
          bound_valid_q[i] <= 1'b1;
          bound_q[i]       <= cand_low_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: the item, its copy and the superblocks its label may need
  // ---------------------------------------------------------------------------

  // A journal unit holds at most 256 records, so a superblock can hold the
  // record at a label only when one of its units starts at most 255 below it.
  // Copies of a newest epoch without journal units need no journal at all.
  logic                      s1_valid_q;
  logic [ItemCountWidth-1:0] s1_item_q;
  logic                      s1_copy_q;
  logic [      PosWidth-1:0] s1_copy_pos_q;
  logic [ WriteSeqWidth-1:0] s1_seq_q;
  logic [         Slots-1:0] s1_hits_q;
  logic [ItemCountWidth-1:0] item_count_q;
  logic                      copy_kept;
  logic                      no_journal;

  assign copy_kept  = item_i.valid && !(drop_newest_i && (item_i.ppa.block == newest_sb_i));
  assign no_journal = (item_i.epoch == newest_epoch_i) && !newest_jrnl_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_item_q     <= '0;
      s1_copy_q     <= 1'b0;
      s1_copy_pos_q <= '0;
      s1_seq_q      <= '0;
      s1_hits_q     <= '0;
      item_count_q  <= '0;
    end else begin
      s1_valid_q <= item_valid_i && (step_q == NdLoad);
      if (load_start_i) begin
        item_count_q <= '0;
      end else if (item_valid_i) begin
        item_count_q <= item_count_q + 1'b1;
      end
      s1_item_q     <= item_count_q;
      s1_copy_q     <= copy_kept;
      s1_copy_pos_q <= slot_pos_q[PosWidth'(item_i.ppa.block-mcfg_i.meta_first)];
      s1_seq_q      <= item_i.seq;
      for (int i = 0; i < Slots; i++) begin
        s1_hits_q[i] <= jrnl_seen_q[i] && label_inside[i] && (PosWidth'(i) < PosWidth'(range_len)) &&
                        !(copy_kept && no_journal) &&
                        seq_reached(jrnl_high_q[i] + JrnlSeqWidth'(255), item_i.label);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: the first superblock in ring order that the item needs
  // ---------------------------------------------------------------------------

  logic [      PosWidth-1:0] label_pos;
  logic                      label_any;
  logic                      s2_valid_q;
  logic [ItemCountWidth-1:0] s2_item_q;
  logic                      s2_copy_q;
  logic [ WriteSeqWidth-1:0] s2_seq_q;
  logic [      PosWidth-1:0] s2_pos_q;

  // Rotate the hits into ring order from the oldest superblock and take the first
  logic [       2*Slots-1:0] hits_twice;
  logic [         Slots-1:0] hits_ring;

  assign hits_twice = ({{Slots{1'b0}}, s1_hits_q} | ({{Slots{1'b0}}, s1_hits_q} << range_len)) >> oldest_slot;

  always_comb begin
    hits_ring = hits_twice[Slots-1:0];
    for (int i = 0; i < Slots; i++) begin
      if (PosWidth'(i) >= PosWidth'(range_len)) begin
        hits_ring[i] = 1'b0;
      end
    end
  end

  always_comb begin
    label_any = 1'b0;
    label_pos = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (hits_ring[i]) begin
        label_any = 1'b1;
        label_pos = PosWidth'(i);
      end
    end
  end

  // An item without a copy waits on the oldest superblock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_item_q  <= '0;
      s2_copy_q  <= 1'b0;
      s2_seq_q   <= '0;
      s2_pos_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_item_q  <= s1_item_q;
      s2_copy_q  <= s1_copy_q;
      s2_seq_q   <= s1_seq_q;
      if (!s1_copy_q) begin
        s2_pos_q <= '0;
      end else if (label_any && (label_pos < s1_copy_pos_q)) begin
        s2_pos_q <= label_pos;
      end else begin
        s2_pos_q <= s1_copy_pos_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: resume point and the latest item that needs each superblock
  // ---------------------------------------------------------------------------

  // The round resumes three items before the newest copy, because four copies
  // can be in flight and reach flash out of order. Items before the resume
  // point come last in the new round, so for each superblock the latest item
  // below it (low) decides over the latest at or after it (high). The items of
  // the last LineDepth arrivals are classed only once a later newest copy can
  // no longer move the resume point past them.
  logic                      best_valid_q;
  logic [ WriteSeqWidth-1:0] best_seq_q;
  logic [ItemCountWidth-1:0] resume_q;
  logic                      line_valid_q  [LineDepth];
  logic [ItemCountWidth-1:0] line_item_q   [LineDepth];
  logic [      PosWidth-1:0] line_pos_q    [LineDepth];
  logic                      all_valid_q   [    Slots];
  logic [ItemCountWidth-1:0] all_item_q    [    Slots];
  logic                      low_valid_q   [    Slots];
  logic [ItemCountWidth-1:0] low_item_q    [    Slots];
  logic                      high_valid_q  [    Slots];
  logic [ItemCountWidth-1:0] high_item_q   [    Slots];
  logic                      arrive;
  logic                      newer;
  logic [ItemCountWidth-1:0] resume_next;
  logic                      leave;
  logic [ItemCountWidth-1:0] leave_item;
  logic [      PosWidth-1:0] leave_pos;
  logic [               2:0] flush_q;

  // Register the round size, which is static while a mount runs
  logic [ItemCountWidth-1:0] round_items_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_items_q <= '0;
    end else begin
      round_items_q <= round_items_i;
    end
  end

  assign arrive = s2_valid_q;
  assign newer = arrive && s2_copy_q && (!best_valid_q || (s2_seq_q > best_seq_q));
  assign resume_next = newer ? ((s2_item_q >= ItemCountWidth'(3)) ? s2_item_q - ItemCountWidth'(3) :
                                s2_item_q + round_items_q - ItemCountWidth'(3)) : resume_q;
  assign leave = (arrive && line_valid_q[LineDepth-1]) || ((step_q == NdFlush) && line_valid_q[LineDepth-1]);
  assign leave_item = line_item_q[LineDepth-1];
  assign leave_pos = line_pos_q[LineDepth-1];

  // Clear the flags a cycle after the start of the loads, because that net
  // would otherwise reach every enable of the tables. No item reaches stage 3
  // before then.
  logic load_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_clear_q <= 1'b0;
    end else begin
      load_clear_q <= load_start_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
      best_seq_q   <= '0;
      resume_q     <= '0;
      for (int l = 0; l < LineDepth; l++) begin
        line_valid_q[l] <= 1'b0;
        line_item_q[l]  <= '0;
        line_pos_q[l]   <= '0;
      end
      for (int i = 0; i < Slots; i++) begin
        all_valid_q[i]  <= 1'b0;
        all_item_q[i]   <= '0;
        low_valid_q[i]  <= 1'b0;
        low_item_q[i]   <= '0;
        high_valid_q[i] <= 1'b0;
        high_item_q[i]  <= '0;
      end
    end else if (load_clear_q) begin
      best_valid_q <= 1'b0;
      resume_q     <= '0;
      for (int l = 0; l < LineDepth; l++) begin
        line_valid_q[l] <= 1'b0;
      end
      for (int i = 0; i < Slots; i++) begin
        all_valid_q[i]  <= 1'b0;
        low_valid_q[i]  <= 1'b0;
        high_valid_q[i] <= 1'b0;
      end
    end else begin
      // Take a newer copy: everything already classed lies before the new resume point
      if (newer) begin
        best_valid_q <= 1'b1;
        best_seq_q   <= s2_seq_q;
        resume_q     <= resume_next;
        for (int i = 0; i < Slots; i++) begin
          low_valid_q[i]  <= all_valid_q[i];
          low_item_q[i]   <= all_item_q[i];
          high_valid_q[i] <= 1'b0;
        end
      end

      // Class the item leaving the line
      if (leave) begin
        all_valid_q[leave_pos] <= 1'b1;
        all_item_q[leave_pos]  <= leave_item;
        if (leave_item < resume_next) begin
          low_valid_q[leave_pos] <= 1'b1;
          low_item_q[leave_pos]  <= leave_item;
        end else begin
          high_valid_q[leave_pos] <= 1'b1;
          high_item_q[leave_pos]  <= leave_item;
        end
      end

      // Shift the line
      if (arrive || (step_q == NdFlush)) begin
        line_valid_q[0] <= arrive;
        line_item_q[0]  <= s2_item_q;
        line_pos_q[0]   <= s2_pos_q;
        for (int l = 1; l < LineDepth; l++) begin
          line_valid_q[l] <= line_valid_q[l-1];
          line_item_q[l]  <= line_item_q[l-1];
          line_pos_q[l]   <= line_pos_q[l-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts: items of the new round each superblock waits for
  // ---------------------------------------------------------------------------

  logic [ItemCountWidth-1:0] value_q      [Slots];
  logic [ItemCountWidth-1:0] count_q      [Slots];
  logic [      PosWidth-1:0] walk_q;
  logic [      PosWidth-1:0] walk_d;
  logic [         Slots-1:0] value_load_q;
  logic [         Slots-1:0] count_load_q;
  logic                      prefix_rise;
  logic [ItemCountWidth-1:0] prefix_max;
  logic [ItemCountWidth-1:0] run_max_q;
  logic [      PosWidth-1:0] lead_q;
  logic                      lead_open_q;
  logic [      PosWidth-1:0] emit_last_q;
  logic [ItemCountWidth-1:0] value_d      [Slots];
  logic [ItemCountWidth-1:0] walk_value_q;
  logic [         Slots-1:0] rise_q;
  logic [      PosWidth-1:0] walk_next;
  logic [         Slots-1:0] next_hot_q;
  logic [         Slots-1:0] from_hot_q;
  logic [ItemCountWidth-1:0] next_value;
  logic [ItemCountWidth-1:0] next_count;
  logic [ItemCountWidth-1:0] from_count;

  assign walk_next = (walk_q == PosWidth'(Slots - 1)) ? walk_q : walk_q + 1'b1;

  // Read the tables through one-hot copies of the next walk position and of
  // the first position to emit, because the binary positions would fan out to
  // every bit of the slot-wide selects
  always_comb begin
    next_value = '0;
    next_count = '0;
    from_count = '0;
    for (int i = 0; i < Slots; i++) begin
      next_value = next_value | ({ItemCountWidth{next_hot_q[i]}} & value_q[i]);
      next_count = next_count | ({ItemCountWidth{next_hot_q[i]}} & count_q[i]);
      from_count = from_count | ({ItemCountWidth{from_hot_q[i]}} & count_q[i]);
    end
  end

  // Step the one-hot copies, which stop at the last slot as walk_next does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_hot_q <= '0;
      from_hot_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        from_hot_q[i] <= (emit_from_i == PosWidth'(i));
      end
      if (step_q == NdValue) begin
        next_hot_q <= Slots'(2);
      end else if ((step_q == NdPrefix) || (step_q == NdEmit)) begin
        next_hot_q <= next_hot_q[Slots-1] ? next_hot_q : next_hot_q << 1;
      end else if (emit_i) begin
        next_hot_q <= from_hot_q[Slots-1] ? from_hot_q : from_hot_q << 1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      if (low_valid_q[i]) begin
        value_d[i] = low_item_q[i] + round_items_q - resume_q + 1'b1;
      end else if (high_valid_q[i]) begin
        value_d[i] = high_item_q[i] - resume_q + 1'b1;
      end else begin
        value_d[i] = '0;
      end
    end
  end

  // Step the walk
  always_comb begin
    walk_d = walk_q;
    if (step_q == NdValue) begin
      walk_d = '0;
    end else if ((step_q == NdPrefix) || (step_q == NdEmit)) begin
      walk_d = walk_q + 1'b1;
    end else if (emit_i) begin
      walk_d = emit_from_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= '0;
    end else begin
      walk_q <= walk_d;
    end
  end

  // Give every slot its own registered load flags, decoded from the next step
  // and walk position. A single step decode would reach every value and count
  // bit (1,584 at 33 slots), a net that the flow does not buffer in the larger
  // units. Each value flag also clears itself, so that synthesis cannot merge
  // the equal registers into one. NdValue never lasts two cycles, so the flag
  // still follows the step exactly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_load_q <= '0;
      count_load_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        value_load_q[i] <= (step_d == NdValue) && !value_load_q[i];
        count_load_q[i] <= (step_d == NdPrefix) && (walk_d == PosWidth'(i));
      end
    end
  end

  // Load the values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Slots; i++) begin
        value_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (value_load_q[i]) begin
          value_q[i] <= value_d[i];
        end
      end
    end
  end

  // Keep counts monotone, because the log erases in ring order
  assign prefix_rise = walk_value_q > run_max_q;
  assign prefix_max  = prefix_rise ? walk_value_q : run_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Slots; i++) begin
        count_q[i] <= '0;
      end
      rise_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (value_load_q[i]) begin
          rise_q[i] <= 1'b0;
        end else if (count_load_q[i]) begin
          count_q[i] <= prefix_max;
          rise_q[i]  <= prefix_rise;
        end
      end
    end
  end

  // Position order of the values: the value of position p sits at index p.
  // Read each value one step ahead into walk_value_q, because the slot-wide
  // read in front of the compare does not fit in the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_value_q <= '0;
      run_max_q    <= '0;
      lead_q       <= '0;
      lead_open_q  <= 1'b1;
      emit_last_q  <= '0;
    end else if (step_q == NdValue) begin
      walk_value_q <= value_d[0];
      run_max_q    <= '0;
      lead_q       <= '0;
      lead_open_q  <= 1'b1;
    end else if (step_q == NdPrefix) begin
      run_max_q <= prefix_max;
      if (lead_open_q && (prefix_max == '0)) begin
        lead_q <= lead_q + 1'b1;
      end else begin
        lead_open_q <= 1'b0;
      end
      walk_value_q <= next_value;
    end else if ((step_q != NdEmit) && emit_i) begin
      emit_last_q <= emit_last_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------

  // Pick the next step
  always_comb begin
    step_d = step_q;
    if (load_start_i) begin
      step_d = NdLoad;
    end else begin
      unique case (step_q)
        NdLoad: begin
          // Let the two stages drain behind the last item
          if (load_done_i) begin
            step_d = NdFlush;
          end
        end
        NdFlush: begin
          if (flush_q == 3'(LineDepth + 2)) begin
            step_d = NdValue;
          end
        end
        NdValue: begin
          step_d = NdPrefix;
        end
        NdPrefix: begin
          if (walk_q == newest_pos_q) begin
            step_d = NdReady;
          end
        end
        NdReady: begin
          if (emit_i) begin
            step_d = NdEmit;
          end
        end
        NdEmit: begin
          if (walk_q == emit_last_q) begin
            step_d = NdIdle;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= NdIdle;
      flush_q <= '0;
    end else begin
      step_q <= step_d;
      if (!load_start_i && (step_q == NdLoad) && load_done_i) begin
        flush_q <= '0;
      end else if (!load_start_i && (step_q == NdFlush)) begin
        flush_q <= flush_q + 1'b1;
      end
    end
  end

  assign ready_o = (step_q == NdReady);
  assign resume_o = resume_q;
  assign lead_zero_o = lead_q;

  // A group ends where the next position waits for more items, and the last
  // at the newest superblock. Counts only rise along the ring, so the walk's
  // rise flags mark where the next position's count differs.
  logic [      PosWidth-1:0] show_pos;
  logic [         SbWidth:0] end_sum;
  logic [         Slots-1:0] rise_next;
  logic [       SbWidth-1:0] group_end_q;
  logic [ItemCountWidth-1:0] group_count_q;

  // Register the end and count one position ahead. The oldest superblock and
  // the counts do not change while the groups go out.
  assign show_pos = (step_q == NdEmit) ? walk_next : emit_from_i;
  assign end_sum  = {1'b0, oldest_sb_i} + (SbWidth + 1)'(show_pos) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_end_q   <= '0;
      group_count_q <= '0;
    end else begin
      group_end_q <= (end_sum > {1'b0, mcfg_i.meta_last}) ?
                     SbWidth'(end_sum - range_len) : SbWidth'(end_sum);
      group_count_q <= (step_q == NdEmit) ? next_count : from_count;
    end
  end

  assign rise_next = {1'b0, rise_q[Slots-1:1]};
  assign group_valid_o = (step_q == NdEmit) && ((walk_q == emit_last_q) || rise_next[walk_q]);
  assign group_end_o = group_end_q;
  assign group_count_o = group_count_q;

  logic unused_bits;
  assign unused_bits = ^{item_i.reserved_0, hits_twice[2*Slots-1:Slots], rise_q[0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(
      a_items_in_round,
      !(load_done_i && !load_error_i && (step_q == NdLoad) && (item_count_q != round_items_i)))
  `MW_ASSERT(a_range_fits,
             !((jrnl_valid_i || (step_q != NdIdle)) && (range_len > (SbWidth + 1)'(Slots))))
  `MW_ASSERT(a_walk_before_items, !(walk_busy_q && item_valid_i))
  `MW_ASSERT(a_clear_before_items, !(load_clear_q && s2_valid_q))
  `MW_ASSERT(a_round_steady,
             !((step_q inside {NdLoad, NdFlush, NdValue}) && (round_items_i != round_items_q)))
  `MW_ASSERT(a_from_settled, !(emit_i && (from_hot_q != (Slots'(1) << emit_from_i))))
  `MW_ASSERT(a_next_hot,
             !((step_q inside {NdPrefix, NdEmit}) && (next_hot_q != (Slots'(1) << walk_next))))
  `MW_ASSERT(a_value_load, value_load_q == {Slots{step_q == NdValue}})
  `MW_ASSERT(a_count_load,
             count_load_q == ((step_q == NdPrefix) ? (Slots'(1) << walk_q) : Slots'(0)))
  `MW_ASSERT(a_walk_hot, !walk_busy_q || (walk_hot_q == (Slots'(1) << walk_slot_q)))
  `MW_ASSERT(a_walk_after_units, !(jrnl_valid_q && (walk_busy_q || cand_valid_q)))
  `MW_ASSERT(a_emit_ready, !(emit_i && (step_q != NdReady)))
  `MW_ASSERT_PAST(a_oldest_steady, (step_q == NdEmit) |-> $stable(oldest_sb_i))
  `MW_ASSERT(a_count_bound, !((step_q == NdEmit) && (group_count_o > round_items_i)))
  `MW_COVER(c_resume_wraps, newer && (s2_item_q < ItemCountWidth'(3)))
  `MW_COVER(c_lead_zero, ready_o && (lead_q != '0))

endmodule
