// Read groups and read slot of one die

module mw_die_rdq
  import mw_pkg::*;
#(
    parameter int unsigned HostGroups = 4,
    parameter int unsigned GcGroups = 2,
    localparam int unsigned Slots = HostGroups + GcGroups + 1,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [RetryWidth-1:0] retry_max_i,

    // Enqueue, one unit per cycle
    input  logic                        push_i,
    input  logic                        push_gc_i,
    input  die_rd_key_t                 push_key_i,
    input  logic        [UnitWidth-1:0] push_unit_i,
    input  logic        [AddrWidth-1:0] push_addr_i,
    output logic        [SlotWidth-1:0] push_slot_o,
    output die_rd_key_t [    Slots-1:0] keys_o,
    input  logic        [    Slots-1:0] key_match_i,
    output logic                        full_o,
    output logic                        gc_full_o,

    // Next READ of this die
    output logic                                cand_valid_o,
    output logic                                cand_gc_o,
    output logic        [        SlotWidth-1:0] cand_slot_o,
    output die_rd_key_t                         cand_key_o,
    output logic        [UnitsPerPlanePage-1:0] cand_mask_o,
    output logic        [       RetryWidth-1:0] cand_retry_o,
    output logic        [        UnitWidth-1:0] cand_first_o,
    output logic                                cand_ready_o,
    output logic        [        AddrWidth-1:0] cand_addr_o,
    input  logic                                pick_i,

    // DMA address of the candidate's first unit from the payload RAM
    output logic                 fill_req_o,
    output logic                 fill_live_o,
    input  logic                 fill_gnt_i,
    input  logic                 fill_valid_i,
    input  logic [AddrWidth-1:0] fill_addr_i,

    // READ at the controller
    output logic        [SlotWidth-1:0] ctx_slot_o,
    output die_rd_key_t                 ctx_key_o,
    output logic                        busy_o,
    input  logic                        runit_valid_i,
    input  die_runit_t                  runit_i,
    output logic                        runit_final_o,
    input  logic                        rsp_valid_i
);

  `include "mw_assert.svh"

  function automatic logic [SlotWidth-1:0] lowest_slot(input logic [Slots-1:0] mask);
    logic [Slots-1:0] prefix;
    logic [Slots-1:0] first;
    logic [SlotWidth-1:0] index;
    prefix = mask;
    for (int shift = 1; shift < Slots; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    first = mask & ~(prefix << 1);
    index = '0;
    for (int s = 0; s < Slots; s++) begin
      if (first[s]) begin
        index = index | SlotWidth'(s);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Group slots
  // ---------------------------------------------------------------------------

  // Keys and unit masks stay in flops, because every unit taken is compared
  // with all of them in one cycle to merge it. The channel makes that compare
  // for the die of the unit, and the payload of each unit sits in the
  // channel's payload RAM.
  die_rd_key_t key_q[Slots];
  logic [UnitsPerPlanePage-1:0] mask_q[Slots];
  logic [Slots-1:0] free_q;
  logic [Slots-1:0] waiting_q;
  logic [Slots-1:0] gc_q;

  logic [Slots-1:0] merge_hit;
  logic merge_any;
  logic [SlotWidth-1:0] merge_slot;
  logic [SlotWidth-1:0] alloc_slot;
  logic alloc;
  logic host_alloc;
  logic gc_alloc;

  logic ctx_valid_q;
  logic ctx_out_q;
  logic ctx_gc_q;
  logic [SlotWidth-1:0] ctx_slot_q;
  die_rd_key_t ctx_key_q;
  logic [RetryWidth-1:0] ctx_level_q;
  logic [UnitsPerPlanePage-1:0] ctx_retry_q;
  logic [UnitsPerPlanePage-1:0] retry_next;
  logic retry_pending;
  logic cand_group;
  logic [SlotWidth-1:0] group_slot;
  logic group_pick;
  logic release_slot;

  // Join a waiting group of the same class and plane page that lacks this
  // unit. The group offered to the channel takes no new unit, because it may
  // be picked in this cycle.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      merge_hit[s] = waiting_q[s] && (gc_q[s] == push_gc_i) && key_match_i[s] &&
                     !mask_q[s][push_unit_i] && !(cand_group && (group_slot == SlotWidth'(s)));
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_keys
    assign keys_o[s] = key_q[s];
  end

  assign merge_any = (merge_hit != '0);
  assign merge_slot = lowest_slot(merge_hit);
  assign alloc_slot = lowest_slot(free_q);
  assign alloc = push_i && !merge_any;
  assign host_alloc = alloc && !push_gc_i;
  assign gc_alloc = alloc && push_gc_i;
  assign push_slot_o = merge_any ? merge_slot : alloc_slot;

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      key_q[alloc_slot]  <= push_key_i;
      mask_q[alloc_slot] <= UnitsPerPlanePage'(1) << push_unit_i;
    end else if (push_i) begin
      mask_q[merge_slot][push_unit_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= '1;
      waiting_q <= '0;
      gc_q      <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (alloc && (alloc_slot == SlotWidth'(s))) begin
          free_q[s]    <= 1'b0;
          waiting_q[s] <= 1'b1;
          gc_q[s]      <= push_gc_i;
        end
        if (group_pick && (cand_slot_o == SlotWidth'(s))) begin
          waiting_q[s] <= 1'b0;
        end
        if (release_slot && (ctx_slot_q == SlotWidth'(s))) begin
          free_q[s] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arrival order of the waiting groups, host and GC apart
  // ---------------------------------------------------------------------------

  logic [SlotWidth-1:0] host_head;
  logic host_empty;
  logic host_pop;
  logic [SlotWidth-1:0] gc_head;
  logic gc_empty;
  logic gc_pop;
  logic [$clog2(HostGroups + 1)-1:0] host_count;
  logic [$clog2(GcGroups + 1)-1:0] gc_count;
  logic host_full;
  logic gc_fifo_full;

  mw_fifo #(
      .Width(SlotWidth),
      .Depth(HostGroups)
  ) u_host_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (host_alloc),
      .data_i (alloc_slot),
      .pop_i  (host_pop),
      .data_o (host_head),
      .empty_o(host_empty),
      .full_o (host_full),
      .count_o(host_count)
  );

  mw_fifo #(
      .Width(SlotWidth),
      .Depth(GcGroups)
  ) u_gc_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (gc_alloc),
      .data_i (alloc_slot),
      .pop_i  (gc_pop),
      .data_o (gc_head),
      .empty_o(gc_empty),
      .full_o (gc_fifo_full),
      .count_o(gc_count)
  );

  // Hold a GC group that took a unit in the last cycle, so that units of one
  // plane page sent back to back leave as one READ
  logic pushed_gc_q;
  logic [SlotWidth-1:0] pushed_slot_q;
  logic host_ready;
  logic gc_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_gc_q   <= 1'b0;
      pushed_slot_q <= '0;
    end else begin
      pushed_gc_q   <= push_i && push_gc_i;
      pushed_slot_q <= push_slot_o;
    end
  end

  // Count a group that the staged unit opens, so that a unit taken at the
  // port in this cycle still finds room
  assign full_o = host_full || (host_alloc && (32'(host_count) == HostGroups - 1));
  assign gc_full_o = gc_fifo_full || (gc_alloc && (32'(gc_count) == GcGroups - 1));

  assign host_ready = !host_empty;
  assign gc_ready = !gc_empty && !(pushed_gc_q && (pushed_slot_q == gc_head));

  // ---------------------------------------------------------------------------
  // Candidate: the retry of the READ in the slot, else the oldest host group,
  // else the oldest GC group
  // ---------------------------------------------------------------------------

  assign retry_pending = ctx_valid_q && !ctx_out_q && (ctx_retry_q != '0);
  assign cand_group = !ctx_valid_q && (host_ready || gc_ready);
  assign cand_valid_o = retry_pending || cand_group;
  // Merging compares against the oldest group's slot, not the candidate slot.
  // The candidate slot also selects the key and mask muxes, and its fanout
  // would otherwise sit on the read ports' ready paths.
  assign group_slot = host_ready ? host_head : gc_head;
  assign cand_slot_o = retry_pending ? ctx_slot_q : group_slot;
  assign cand_gc_o = retry_pending ? ctx_gc_q : !host_ready;
  assign cand_key_o = key_q[cand_slot_o];
  assign cand_mask_o = retry_pending ? ctx_retry_q : mask_q[cand_slot_o];
  assign cand_retry_o = retry_pending ? ctx_level_q : '0;

  assign cand_first_o = lowest_unit(cand_mask_o);

  // ---------------------------------------------------------------------------
  // First-unit address of the candidate, so that a pick loads its header at
  // once. A unit pushed into an idle die fills it from the port, any other
  // candidate from the payload RAM.
  // ---------------------------------------------------------------------------

  logic first_valid_q;
  logic [SlotWidth-1:0] first_slot_q;
  logic [UnitWidth-1:0] first_unit_q;
  logic [AddrWidth-1:0] first_addr_q;
  logic first_current;
  logic fill_pending_q;
  logic [SlotWidth-1:0] fill_slot_q;
  logic [UnitWidth-1:0] fill_unit_q;
  logic push_leads;
  logic push_fill;
  logic fill_arrive;

  // Compare only against a live candidate. The slot index of an idle die
  // still points at a freed group, whose RAM words a push may be rewriting.
  assign first_current = cand_valid_o && first_valid_q && (first_slot_q == cand_slot_o) &&
                         (first_unit_q == cand_first_o);
  assign cand_ready_o = first_current;
  assign cand_addr_o = first_addr_q;
  assign fill_live_o = cand_valid_o && !first_current && !fill_pending_q;

  // A host unit that opens a group in an idle die without host groups is the
  // next candidate
  assign push_leads = host_alloc && host_empty && !ctx_valid_q;
  assign fill_arrive = fill_valid_i && fill_pending_q;
  assign push_fill = push_i && (push_leads || (!first_current && !fill_arrive));

  // Request the RAM from a register, so that the port arbitration starts early.
  // A grant that finds the request stale is dropped.
  logic fill_req_q;
  logic fill_take;

  assign fill_req_o = fill_req_q;
  assign fill_take  = fill_gnt_i && fill_live_o;

  always_ff @(posedge clk_i) begin
    if (fill_take) begin
      fill_slot_q <= cand_slot_o;
      fill_unit_q <= cand_first_o;
    end
    if (push_fill) begin
      first_slot_q <= push_slot_o;
      first_unit_q <= push_unit_i;
      first_addr_q <= push_addr_i;
    end else if (fill_arrive) begin
      first_slot_q <= fill_slot_q;
      first_unit_q <= fill_unit_q;
      first_addr_q <= fill_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      fill_pending_q <= 1'b0;
      fill_req_q     <= 1'b0;
    end else begin
      fill_pending_q <= fill_take;
      fill_req_q     <= fill_live_o && !fill_take;
      if (push_fill || fill_arrive) begin
        first_valid_q <= 1'b1;
      end
    end
  end

  assign group_pick = pick_i && !retry_pending;
  assign host_pop = group_pick && host_ready;
  assign gc_pop = group_pick && !host_ready;

  // Copy the picked group's key, so that completions and unit beats read no
  // slot mux. The slot keeps its key until it is released.
  always_ff @(posedge clk_i) begin
    if (group_pick) begin
      ctx_key_q <= cand_key_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Read slot: the READ at the controller and its retries
  // ---------------------------------------------------------------------------

  logic runit_fail;

  // Judge each read unit. A failed unit goes to the next retry level while
  // levels remain, otherwise it completes with an error.
  assign runit_fail = runit_valid_i && (runit_i.status != DieOk);
  assign runit_final_o = runit_valid_i && (!runit_fail || (ctx_level_q >= retry_max_i));

  always_comb begin
    retry_next = ctx_retry_q;
    if (pick_i && retry_pending) begin
      retry_next = '0;
    end
    if (runit_fail && !runit_final_o) begin
      retry_next[runit_i.unit] = 1'b1;
    end
  end

  assign release_slot = rsp_valid_i && (retry_next == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
      ctx_out_q   <= 1'b0;
      ctx_gc_q    <= 1'b0;
      ctx_slot_q  <= '0;
      ctx_level_q <= '0;
      ctx_retry_q <= '0;
    end else begin
      ctx_retry_q <= retry_next;
      if (pick_i) begin
        ctx_valid_q <= 1'b1;
        ctx_out_q   <= 1'b1;
      end
      if (group_pick) begin
        ctx_gc_q    <= cand_gc_o;
        ctx_slot_q  <= cand_slot_o;
        ctx_level_q <= '0;
      end
      if (rsp_valid_i) begin
        ctx_out_q <= 1'b0;
        if (release_slot) begin
          ctx_valid_q <= 1'b0;
        end else begin
          ctx_level_q <= ctx_level_q + 1'b1;
        end
      end
    end
  end

  assign ctx_slot_o = ctx_slot_q;
  assign ctx_key_o  = ctx_key_q;
  assign busy_o     = ctx_out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic unused_route;
  assign unused_route = ^{runit_i.tag, runit_i.oob};

  `MW_ASSERT(a_push_room, !(push_i && !merge_any && (push_gc_i ? gc_fifo_full : host_full)))
  `MW_ASSERT(a_alloc_free, !(alloc && (free_q == '0)))
  `MW_ASSERT(a_pick_valid, !(pick_i && !cand_ready_o))
  `MW_ASSERT(a_fill_requested, !(fill_gnt_i && !fill_req_o))
  `MW_ASSERT(a_fill_returns, fill_pending_q |-> fill_valid_i)
  `MW_ASSERT(a_first_addr_known, cand_ready_o |-> !$isunknown(first_addr_q))
  `MW_COVER(c_fill_from_ram, fill_arrive && !push_fill)
  `MW_COVER(c_fill_stale, fill_gnt_i && !fill_live_o)
  `MW_COVER(c_push_leads, push_i && push_leads)
  `MW_ASSERT(a_slot_count, $countones(~free_q)
             == (32'(host_count) + 32'(gc_count) + 32'(ctx_valid_q)))
  `MW_ASSERT(a_waiting_count, $countones(waiting_q) == (32'(host_count) + 32'(gc_count)))
  `MW_ASSERT(a_no_merge_into_pick,
             !(push_i && merge_any && group_pick && (merge_slot == cand_slot_o)))
  `MW_ASSERT(a_runit_outstanding, !(runit_valid_i && !ctx_out_q))
  `MW_ASSERT(a_rsp_outstanding, !(rsp_valid_i && !ctx_out_q))
  `MW_ASSERT(a_ctx_key_copy, ctx_valid_q |-> (ctx_key_q == key_q[ctx_slot_q]))
  `MW_ASSERT(a_runit_plane, !(runit_valid_i && (runit_i.plane != ctx_key_o.plane)))
  `MW_ASSERT(a_level_bound, !(ctx_valid_q && (ctx_level_q > retry_max_i)))
  `MW_COVER(c_gc_behind_host, group_pick && host_ready && gc_ready)
  `MW_COVER(c_merge, push_i && merge_any)
  `MW_COVER(
      c_merge_blocked_by_pick,
      push_i && !merge_any && cand_group && waiting_q[cand_slot_o] && (gc_q[cand_slot_o] == push_gc_i) && key_match_i[cand_slot_o])
  `MW_COVER(c_host_full, full_o)

endmodule
