// Map cache miss status registers and request queues

module mw_mapc_mshr
  import mw_pkg::*;
#(
    localparam int unsigned FillIdWidth = AxiIdWidth - AxiClientIdWidth,
    localparam int unsigned FillIds = 1 << FillIdWidth,
    localparam int unsigned CountWidth = MapcEntryWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 1 lookup
    input  logic [MapcLineWidth-1:0] lookup_line_i,
    output logic [    MapcMshrs-1:0] lookup_match_o,
    output logic [     MapcWays-1:0] lookup_lock_o,

    // Free space
    output logic [ MapcMshrWidth:0] free_count_o,
    output logic [MapcEntryWidth:0] entry_free_count_o,
    output logic                    idle_o,

    // New miss on the lookup line
    input logic                     alloc_i,
    input logic                     alloc_has_way_i,
    input logic [ MapcWayWidth-1:0] alloc_way_i,
    input logic [MapcWbEntries-1:0] alloc_wait_i,

    // Request queued behind a miss
    input logic                            append_i,
    input logic        [MapcMshrWidth-1:0] append_index_i,
    input mapc_entry_t                     entry_i,

    // Way found on a victim retry
    input logic                     victim_i,
    input logic [MapcMshrWidth-1:0] victim_index_i,
    input logic [ MapcWayWidth-1:0] victim_way_i,

    // Victim retry
    output logic                     retry_valid_o,
    output logic [MapcMshrWidth-1:0] retry_index_o,
    input  logic                     retry_take_i,

    // Replay after the fill
    output logic                            replay_valid_o,
    output logic        [MapcMshrWidth-1:0] replay_index_o,
    output mapc_entry_t                     replay_entry_o,
    input  logic                            replay_pop_i,

    // Fill beats
    input  logic [  FillIdWidth-1:0] beat_id_i,
    output logic [MapcMshrWidth-1:0] beat_index_o,
    input  logic                     beat_last_take_i,
    input  logic                     fill_done_i,
    input  logic [MapcMshrWidth-1:0] fill_index_i,

    // Stage 0 line read
    input  logic                     pick_fill_i,
    output logic [MapcLineWidth-1:0] pick_line_o,
    output logic [ MapcWayWidth-1:0] pick_way_o,

    // Write-back responses
    input logic [MapcWbEntries-1:0] wb_done_i,

    // AXI read address
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i
);

  `include "mw_assert.svh"


  // Miss state
  logic [MapcMshrs-1:0] valid_q;
  logic [MapcMshrs-1:0] has_way_q;
  logic [MapcMshrs-1:0] sent_q;
  logic [MapcMshrs-1:0] filled_q;
  logic [MapcMshrs-1:0] retry_q;
  logic [MapcLineWidth-1:0] line_q[MapcMshrs];
  logic [MapcWayWidth-1:0] way_q[MapcMshrs];
  logic [MapcWbEntries-1:0] wait_q[MapcMshrs];
  logic [MapcEntryWidth-1:0] head_q[MapcMshrs];
  logic [MapcEntryWidth-1:0] tail_q[MapcMshrs];
  logic [CountWidth-1:0] count_q[MapcMshrs];

  // Request entries
  logic [MapcEntries-1:0] entry_valid_q;
  mapc_entry_t entry_q[MapcEntries];
  logic [MapcEntryWidth-1:0] next_q[MapcEntries];

  // AXI read address register
  logic ar_valid_q;
  logic [MapcMshrWidth-1:0] ar_index_q;
  logic [FillIdWidth-1:0] ar_id_q;
  logic [FillIdWidth-1:0] next_id_q;

  logic [MapcMshrWidth-1:0] alloc_index;
  logic [MapcEntryWidth-1:0] new_entry;
  logic entry_take;
  logic [MapcEntryWidth-1:0] pop_entry;
  logic pop_same;
  logic pop_free;
  logic [MapcMshrs-1:0] fetch_ready;
  logic fetch_valid;
  logic [MapcMshrWidth-1:0] fetch_index;
  logic ar_load;
  logic any_free;

  // Compare the lookup line and its set
  always_comb begin
    lookup_match_o = '0;
    lookup_lock_o  = '0;
    for (int m = 0; m < MapcMshrs; m++) begin
      lookup_match_o[m] = valid_q[m] && (line_q[m] == lookup_line_i);
      if (valid_q[m] && has_way_q[m]
          && (line_q[m][MapcSetWidth-1:0] == lookup_line_i[MapcSetWidth-1:0])) begin
        lookup_lock_o[way_q[m]] = 1'b1;
      end
    end
  end

  // Pick free MSHR and entry
  always_comb begin
    alloc_index = '0;
    for (int m = MapcMshrs - 1; m >= 0; m--) begin
      if (!valid_q[m]) begin
        alloc_index = MapcMshrWidth'(m);
      end
    end
  end

  always_comb begin
    new_entry = '0;
    for (int e = MapcEntries - 1; e >= 0; e--) begin
      if (!entry_valid_q[e]) begin
        new_entry = MapcEntryWidth'(e);
      end
    end
  end

  // Count free MSHRs and entries in registers to keep admission off the encoders
  logic [ MapcMshrWidth:0] free_count_q;
  logic [MapcEntryWidth:0] entry_free_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= (MapcMshrWidth + 1)'(MapcMshrs);
      entry_free_count_q <= (MapcEntryWidth + 1)'(MapcEntries);
    end else begin
      free_count_q <= free_count_q - (MapcMshrWidth + 1)'(alloc_i) + (MapcMshrWidth + 1)'(pop_free);
      entry_free_count_q <= entry_free_count_q - (MapcEntryWidth + 1)'(entry_take)
                            + (MapcEntryWidth + 1)'(replay_pop_i);
    end
  end

  assign free_count_o = free_count_q;
  assign entry_free_count_o = entry_free_count_q;

  assign idle_o = (valid_q == '0);
  assign entry_take = alloc_i || append_i;

  // Pick replay and retry candidates
  always_comb begin
    replay_valid_o = 1'b0;
    replay_index_o = '0;
    retry_valid_o  = 1'b0;
    retry_index_o  = '0;
    for (int m = MapcMshrs - 1; m >= 0; m--) begin
      if (valid_q[m] && filled_q[m]) begin
        replay_valid_o = 1'b1;
        replay_index_o = MapcMshrWidth'(m);
      end
      if (valid_q[m] && !has_way_q[m] && retry_q[m]) begin
        retry_valid_o = 1'b1;
        retry_index_o = MapcMshrWidth'(m);
      end
    end
  end

  assign pop_entry = head_q[replay_index_o];
  assign replay_entry_o = entry_q[pop_entry];

  // Free the MSHR with its last queued request unless one joins it now
  assign pop_same = append_i && (append_index_i == replay_index_o);
  assign pop_free = replay_pop_i && (count_q[replay_index_o] == CountWidth'(1)) && !pop_same;
  assign any_free = pop_free;

  // Pick a line ready for its fill
  always_comb begin
    fetch_valid = 1'b0;
    fetch_index = '0;
    for (int m = MapcMshrs - 1; m >= 0; m--) begin
      fetch_ready[m] = valid_q[m] && has_way_q[m] && !sent_q[m] && ((wait_q[m] & ~wb_done_i) == '0);
      if (fetch_ready[m]) begin
        fetch_valid = 1'b1;
        fetch_index = MapcMshrWidth'(m);
      end
    end
  end

  assign ar_load = fetch_valid && (!ar_valid_q || ar_ready_i);

  // Map fill beats to MSHRs through one queue per ID
  logic [FillIds-1:0] id_push;
  logic [FillIds-1:0] id_pop;
  logic [FillIds-1:0] id_valid;
  logic [FillIds-1:0] id_full;
  logic [MapcMshrWidth-1:0] id_slot[FillIds];
  logic [FillIds-1:0] id_empty;
  // Occupancy is not needed beyond empty and full
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MapcMshrs + 1)-1:0] id_count[FillIds];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < FillIds; i++) begin : g_id
    assign id_push[i] = ar_load && (next_id_q == FillIdWidth'(i));
    assign id_pop[i]  = beat_last_take_i && (beat_id_i == FillIdWidth'(i));

    mw_fifo #(
        .Width(MapcMshrWidth),
        .Depth(MapcMshrs)
    ) u_order (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (id_push[i]),
        .data_i (fetch_index),
        .pop_i  (id_pop[i]),
        .data_o (id_slot[i]),
        .empty_o(id_empty[i]),
        .full_o (id_full[i]),
        .count_o(id_count[i])
    );

    assign id_valid[i] = !id_empty[i];
  end

  assign beat_index_o = id_slot[beat_id_i];

  // Read the line for stage 0 through one port
  // The index comes from registered state alone. A replay or retry enters stage 0
  // only while no fill beat waits, so a waiting beat always owns the port.
  logic [MapcMshrWidth-1:0] pick_index;

  always_comb begin
    if (pick_fill_i) begin
      pick_index = beat_index_o;
    end else if (replay_valid_o) begin
      pick_index = replay_index_o;
    end else begin
      pick_index = retry_index_o;
    end
  end

  assign pick_line_o = line_q[pick_index];
  assign pick_way_o  = way_q[pick_index];

  // Drive the read address
  assign ar_valid_o  = ar_valid_q;
  always_comb begin
    ar_o = '0;
    ar_o.id = AxiIdWidth'(ar_id_q);
    ar_o.addr = {line_q[ar_index_q], MapcOffsetWidth'(0)};
    ar_o.len = 8'd1;
    ar_o.size = 3'd4;
    ar_o.burst = AxiBurstIncr;
  end

  // Rotate read IDs so no ID holds more than its share of the fills
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_index_q <= '0;
      ar_id_q <= '0;
      next_id_q <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_index_q <= fetch_index;
      ar_id_q <= next_id_q;
      next_id_q <= next_id_q + 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  // Store queued requests
  always_ff @(posedge clk_i) begin
    if (entry_take) begin
      entry_q[new_entry] <= entry_i;
    end
    if (append_i) begin
      next_q[tail_q[append_index_i]] <= new_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      if (replay_pop_i) begin
        entry_valid_q[pop_entry] <= 1'b0;
      end
      if (entry_take) begin
        entry_valid_q[new_entry] <= 1'b1;
      end
    end
  end

  // Update miss state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      has_way_q <= '0;
      sent_q <= '0;
      filled_q <= '0;
      retry_q <= '0;
      for (int m = 0; m < MapcMshrs; m++) begin
        line_q[m]  <= '0;
        way_q[m]   <= '0;
        wait_q[m]  <= '0;
        head_q[m]  <= '0;
        tail_q[m]  <= '0;
        count_q[m] <= '0;
      end
    end else begin
      for (int m = 0; m < MapcMshrs; m++) begin
        wait_q[m] <= wait_q[m] & ~wb_done_i;
        if (valid_q[m] && !has_way_q[m] && (any_free || (wb_done_i != '0))) begin
          retry_q[m] <= 1'b1;
        end
      end

      if (retry_take_i && !any_free && (wb_done_i == '0)) begin
        retry_q[retry_index_o] <= 1'b0;
      end

      if (ar_load) begin
        sent_q[fetch_index] <= 1'b1;
      end

      if (fill_done_i) begin
        filled_q[fill_index_i] <= 1'b1;
      end

      if (victim_i) begin
        has_way_q[victim_index_i] <= 1'b1;
        way_q[victim_index_i] <= victim_way_i;
      end

      if (alloc_i) begin
        valid_q[alloc_index] <= 1'b1;
        has_way_q[alloc_index] <= alloc_has_way_i;
        sent_q[alloc_index] <= 1'b0;
        filled_q[alloc_index] <= 1'b0;
        retry_q[alloc_index] <= any_free || (wb_done_i != '0);
        line_q[alloc_index] <= lookup_line_i;
        way_q[alloc_index] <= alloc_way_i;
        wait_q[alloc_index] <= alloc_wait_i & ~wb_done_i;
        head_q[alloc_index] <= new_entry;
        tail_q[alloc_index] <= new_entry;
        count_q[alloc_index] <= CountWidth'(1);
      end

      if (append_i) begin
        tail_q[append_index_i] <= new_entry;
        if (!pop_same || !replay_pop_i) begin
          count_q[append_index_i] <= count_q[append_index_i] + 1'b1;
        end
      end

      if (replay_pop_i) begin
        if (!pop_same) begin
          count_q[replay_index_o] <= count_q[replay_index_o] - 1'b1;
        end
        if (pop_same && (count_q[replay_index_o] == CountWidth'(1))) begin
          head_q[replay_index_o] <= new_entry;
        end else begin
          head_q[replay_index_o] <= next_q[pop_entry];
        end
        if (pop_free) begin
          valid_q[replay_index_o]  <= 1'b0;
          filled_q[replay_index_o] <= 1'b0;
        end
      end
    end
  end

  // Pairs of MSHRs never hold one line
  for (genvar i = 0; i < MapcMshrs; i++) begin : g_unique
    for (genvar j = i + 1; j < MapcMshrs; j++) begin : g_pair
      `MW_ASSERT(a_line_unique, !(valid_q[i] && valid_q[j] && (line_q[i] == line_q[j])))
    end
  end

  `MW_ASSERT(a_free_count, free_count_q == (MapcMshrWidth + 1)'($countones(~valid_q)))
  `MW_ASSERT(a_entry_free_count, entry_free_count_q == (MapcEntryWidth + 1)'($countones
             (~entry_valid_q)))
  `MW_ASSERT(a_alloc_free, !(alloc_i && valid_q[alloc_index]))
  `MW_ASSERT(a_alloc_no_match, !(alloc_i && (lookup_match_o != '0)))
  `MW_ASSERT(a_alloc_or_append, !(alloc_i && append_i))
  `MW_ASSERT(a_append_live, !(append_i && !valid_q[append_index_i]))
  `MW_ASSERT(a_append_match, !(append_i && !lookup_match_o[append_index_i]))
  `MW_ASSERT(a_entry_room, !(entry_take && entry_valid_q[new_entry]))
  `MW_ASSERT(a_pop_ready, !(replay_pop_i && !replay_valid_o))
  `MW_ASSERT(a_pop_live_entry, !(replay_pop_i && !entry_valid_q[pop_entry]))
  `MW_ASSERT(a_retry_ready, !(retry_take_i && !retry_valid_o))
  `MW_ASSERT(a_victim_needed,
             !(victim_i && (!valid_q[victim_index_i] || has_way_q[victim_index_i])))
  `MW_ASSERT(
      a_fill_sent,
      !(fill_done_i && (!valid_q[fill_index_i] || !sent_q[fill_index_i] || filled_q[fill_index_i])))
  `MW_ASSERT(a_beat_owner, !(beat_last_take_i && !id_valid[beat_id_i]))
  `MW_ASSERT(a_order_room, (id_push & id_full) == '0)
  `MW_ASSERT_HANDSHAKE(a_ar_stable, ar_valid_o, ar_ready_i, ar_o)

  // Queue lengths stay within the entry pool
  for (genvar m = 0; m < MapcMshrs; m++) begin : g_count
    `MW_ASSERT(a_count_live,
               !valid_q[m] || ((count_q[m] != '0) && (count_q[m] <= CountWidth'(MapcEntries))))
  end

endmodule
