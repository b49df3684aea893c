// Journal appends and ring units

module mw_jrnl_append
  import mw_pkg::*;
#(
    parameter int unsigned RingUnits = 4,
    parameter int unsigned RingUnitWidth = 2,
    parameter int unsigned RecordsPerUnit = 256,
    parameter int unsigned MaxUnitsOpen = 3,
    parameter int unsigned FifoDepth = 16,
    parameter int unsigned JournalBurst = 16,
    parameter int unsigned MaxWrites = 16,
    localparam int unsigned FillWidth = $clog2(RecordsPerUnit + 1),
    localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input cfg_t                    cfg_i,
    input logic [            15:0] pad_timeout_i,
    input logic [   AddrWidth-1:0] ring_base_i,
    input logic                    fmt_busy_i,
    input logic                    restart_i,
    input logic [JrnlSeqWidth-1:0] restart_seq_i,
    input logic                    accepting_i,

    // Sources, flushes and pads
    input  jrec_t [NumJrnlSources-1:0] jrec_i,
    input  logic  [NumJrnlSources-1:0] jrec_valid_i,
    output logic  [NumJrnlSources-1:0] jrec_ready_o,
    output logic                       space_grant_o,
    input  logic                       flush_i,
    input  logic                       ckpt_pad_i,
    input  logic                       pad_hold_i,
    input  logic                       epoch_pending_i,
    input  logic  [   MapIdxWidth-1:0] epoch_map_idx_i,
    output logic                       epoch_append_o,

    // Ring state
    output logic [JrnlSeqWidth-1:0] head_o,
    output logic [JrnlSeqWidth-1:0] durable_o,
    output logic [JrnlSeqWidth-1:0] sealed_o,
    output logic                    journal_idle_o,

    // Format zeroing through the ring writes
    input  logic                    zero_valid_i,
    input  logic [   AddrWidth-1:0] zero_addr_i,
    input  logic [             8:0] zero_beats_i,
    input  logic [AxiStrbWidth-1:0] zero_first_strb_i,
    input  logic [AxiStrbWidth-1:0] zero_last_strb_i,
    output logic                    zero_take_o,
    output logic                    zero_idle_o,

    // Journal units to the metadata stream
    output logic       meta_load_o,
    output meta_wr_t   meta_o,
    output logic       meta_valid_o,
    input  logic       meta_ready_i,
    input  logic       meta_done_valid_i,
    input  meta_done_t meta_done_i,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Records to the beat buffer
    output logic                      rec_push_o,
    output logic [  AxiDataWidth-1:0] rec_data_o,
    output logic                      rec_beat_o,
    input  logic                      rec_room_i,
    input  logic [FifoCountWidth-1:0] rec_level_i,
    input  logic [FifoCountWidth-1:0] rec_count_i,

    // Power-fail flush of the ring
    input  logic                             pwr_fail_i,
    output logic                             pf_active_o,
    input  logic                             spare_valid_i,
    input  logic      [         SbWidth-1:0] spare_sb_i,
    input  logic      [      MaxMembers-1:0] spare_mask_i,
    input  logic      [   WriteSeqWidth-1:0] write_seq_i,
    output die_req_t                         pf_req_o,
    output logic      [         ChWidth-1:0] pf_req_ch_o,
    output logic                             pf_req_valid_o,
    input  logic                             pf_req_ready_i,
    input  logic      [ProgUnitIdxWidth-1:0] pf_unit_index_i,
    output die_unit_t                        pf_unit_o
);

  `include "mw_assert.svh"

  localparam int unsigned BurstCountWidth = 9;

  typedef enum logic [2:0] {
    UnitFree,
    UnitFill,
    UnitSealed,
    UnitSent,
    UnitDone
  } unit_state_e;

  logic                       pf_active;
  logic                       ring_idle;
  logic  [NumJrnlSources-1:0] source_valid;
  logic  [NumJrnlSources-1:0] source_offer;
  logic                       space_pad_ok;

  // ---------------------------------------------------------------------------
  // Append arbitration, round-robin over the sources
  // ---------------------------------------------------------------------------

  logic  [  JrnlSeqWidth-1:0] head_q;
  logic  [  JrnlSeqWidth-1:0] durable_q;
  logic  [  JrnlSeqWidth-1:0] sealed_q;
  logic                       open_valid_q;
  logic  [ RingUnitWidth-1:0] open_unit_q;
  logic  [     FillWidth-1:0] fill_q;
  logic                       padding_q;
  logic  [              15:0] timer_q;
  logic  [FifoCountWidth-1:0] fifo_count;
  logic                       fifo_room;
  logic                       can_append;
  logic  [               1:0] grant_q;
  logic                       grant_valid_q;
  logic  [               1:0] grant_last_q;
  logic  [               1:0] pick;
  logic                       pick_any;
  logic  [               1:0] pick_after;
  logic                       take;
  logic                       append;
  logic                       pad_push;
  logic                       fifo_push;
  logic  [  AxiDataWidth-1:0] fifo_push_data;
  logic                       seal;
  jrec_t                      record;

  assign fifo_room = rec_room_i;
  assign fifo_count = rec_count_i;
  assign can_append = accepting_i && !fmt_busy_i && open_valid_q && !padding_q && fifo_room && !pf_active;

  // Choose the source for the next cycle from this cycle's requests, so that
  // jrec_ready_o comes from registers and no valid reaches a ready. A source
  // that drops its request after the choice costs one idle cycle.
  assign pick_after = take ? grant_q : grant_last_q;

  always_comb begin
    pick = pick_after;
    pick_any = 1'b0;
    for (int step = NumJrnlSources; step >= 1; step--) begin
      logic [2:0] candidate;
      candidate = {1'b0, pick_after} + 3'(step);
      if (candidate >= 3'(NumJrnlSources)) begin
        candidate = candidate - 3'(NumJrnlSources);
      end
      if (source_valid[candidate[1:0]]) begin
        pick = candidate[1:0];
        pick_any = 1'b1;
      end
    end
  end

  always_comb begin
    jrec_ready_o = '0;
    jrec_ready_o[grant_q] = can_append && grant_valid_q && source_offer[grant_q] && !epoch_pending_i;
  end

  assign take = jrec_valid_i[grant_q] && jrec_ready_o[grant_q];
  assign epoch_append_o = can_append && epoch_pending_i;
  assign append = take || epoch_append_o;
  assign pad_push = open_valid_q && padding_q && fifo_room;
  assign fifo_push = append || pad_push;

  // Stamp the record with the head sequence. Pad records are all zero.
  always_comb begin
    record = jrec_i[grant_q];
    if (epoch_pending_i) begin
      record         = '0;
      record.typ     = JrEpoch;
      record.map_idx = epoch_map_idx_i;
    end
    record.seq = head_q;
    fifo_push_data = append ? AxiDataWidth'(record) : '0;
  end

  assign seal = fifo_push && (fill_q == FillWidth'(RecordsPerUnit - 1));

  // ---------------------------------------------------------------------------
  // Ring units
  // ---------------------------------------------------------------------------

  // Keep the unit table in flops. The occupancy count and the metadata pick
  // read every unit's state, written count and open bursts each cycle, and the
  // power-fail flush takes every unit's first sequence at once.
  unit_state_e unit_state_q[RingUnits];
  logic [JrnlSeqWidth-1:0] unit_first_q[RingUnits];
  logic [FillWidth-1:0] unit_written_q[RingUnits];
  logic [BurstCountWidth-1:0] unit_bursts_q[RingUnits];

  // Only the tail's end sequence is read here. Four words stay in flops,
  // because a RAM's registered read would only delay the retire.
  logic [JrnlSeqWidth-1:0] unit_end_q[RingUnits];
  logic [RingUnitWidth-1:0] tail_q;
  logic [RingUnitWidth-1:0] next_unit_q;
  logic [2:0] used_units;
  logic open_now;
  logic flush_pad;
  logic timeout_pad;
  logic retire;
  logic [RingUnits-1:0] unit_ready;
  logic flush_wait_q;

  always_comb begin
    used_units = '0;
    for (int u = 0; u < RingUnits; u++) begin
      used_units = used_units + 3'(unit_state_q[u] != UnitFree);
    end
  end

  // Open a unit only while at most two sealed units are off flash
  assign open_now = accepting_i && !fmt_busy_i && !open_valid_q && (used_units < 3'(MaxUnitsOpen)) &&
                    !pf_active;

  // Pad early only when the reserved records still fit in the units behind. The timeout
  // waits until no sealed unit is off flash, so units fill under load. A power fail pads
  // at once because the update pipeline has stopped. While the metadata log is short
  // only the checkpoint pads, so records from other sources than the update pipeline
  // share the journal unit that a batch of copies waits for, and a flush waits for it.
  assign flush_pad = (((flush_i || flush_wait_q) && !pad_hold_i) || ckpt_pad_i) && open_valid_q &&
                     (fill_q != '0) && space_pad_ok;
  assign timeout_pad = open_valid_q && (fill_q != '0) &&
                       (((timer_q >= pad_timeout_i) && (used_units == 3'd1) && space_pad_ok &&
                         !pad_hold_i) || pf_active);
  assign retire = (unit_state_q[tail_q] == UnitDone);

  // Write engine signals used by the unit bookkeeping
  logic aw_fire;
  logic aw_journal_q;
  logic [RingUnitWidth-1:0] aw_unit;
  logic w_fire;
  logic w_journal_q;
  logic [RingUnitWidth-1:0] w_unit_q;
  logic b_fire;
  logic [RingUnitWidth-1:0] b_unit;
  logic meta_load;
  logic [RingUnitWidth-1:0] meta_pick;
  logic done_fire;
  logic [RingUnitWidth-1:0] done_unit;

  for (genvar u = 0; u < RingUnits; u++) begin : g_unit_ready
    assign unit_ready[u] = (unit_state_q[u] == UnitSealed) &&
                           (unit_written_q[u] == FillWidth'(RecordsPerUnit)) &&
                           (unit_bursts_q[u] == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      durable_q     <= '0;
      sealed_q      <= '0;
      open_valid_q  <= 1'b0;
      open_unit_q   <= '0;
      fill_q        <= '0;
      padding_q     <= 1'b0;
      flush_wait_q  <= 1'b0;
      timer_q       <= '0;
      tail_q        <= '0;
      next_unit_q   <= '0;
      grant_last_q  <= '0;
      grant_q       <= '0;
      grant_valid_q <= 1'b0;
      for (int u = 0; u < RingUnits; u++) begin
        unit_state_q[u]   <= UnitFree;
        unit_first_q[u]   <= '0;
        unit_end_q[u]     <= '0;
        unit_written_q[u] <= '0;
        unit_bursts_q[u]  <= '0;
      end
    end else if (restart_i) begin
      head_q       <= restart_seq_i;
      durable_q    <= restart_seq_i;
      sealed_q     <= restart_seq_i;
      open_valid_q <= 1'b0;
      fill_q       <= '0;
      padding_q    <= 1'b0;
      flush_wait_q <= 1'b0;
      timer_q      <= '0;
      tail_q       <= '0;
      next_unit_q  <= '0;
      for (int u = 0; u < RingUnits; u++) begin
        unit_state_q[u] <= UnitFree;
      end
    end else begin
      if (append) begin
        head_q <= head_q + 1'b1;
      end
      if (take) begin
        grant_last_q <= grant_q;
      end
      grant_q       <= pick;
      grant_valid_q <= pick_any;

      // Fill the open unit and seal it when full
      if (fifo_push) begin
        fill_q <= fill_q + 1'b1;
      end
      if (flush_pad || timeout_pad) begin
        padding_q <= 1'b1;
      end

      // Hold a flush that could not pad yet
      if (flush_pad || seal || !open_valid_q || (fill_q == '0)) begin
        flush_wait_q <= 1'b0;
      end else if (flush_i) begin
        flush_wait_q <= 1'b1;
      end
      if (open_valid_q && (fill_q != '0) && !padding_q) begin
        timer_q <= timer_q + 1'b1;
      end
      if (seal) begin
        open_valid_q              <= 1'b0;
        padding_q                 <= 1'b0;
        unit_state_q[open_unit_q] <= UnitSealed;
        unit_end_q[open_unit_q]   <= head_q + JrnlSeqWidth'(append);
        sealed_q                  <= head_q + JrnlSeqWidth'(append);
      end else if (open_now) begin
        open_valid_q                <= 1'b1;
        open_unit_q                 <= next_unit_q;
        next_unit_q                 <= next_unit_q + 1'b1;
        fill_q                      <= '0;
        timer_q                     <= '0;
        unit_state_q[next_unit_q]   <= UnitFill;
        unit_first_q[next_unit_q]   <= head_q;
        unit_written_q[next_unit_q] <= '0;
      end

      // Track ring writes per unit
      for (int u = 0; u < RingUnits; u++) begin
        if (w_fire && w_journal_q && (w_unit_q == RingUnitWidth'(u)) &&
            !(open_now && (next_unit_q == RingUnitWidth'(u)))) begin
          unit_written_q[u] <= unit_written_q[u] + 1'b1;
        end
        unit_bursts_q[u] <= unit_bursts_q[u] +
                            BurstCountWidth'(aw_fire && aw_journal_q && (aw_unit == RingUnitWidth'(u))) -
                            BurstCountWidth'(b_fire && !fmt_busy_i && (b_unit == RingUnitWidth'(u)));
      end

      // Hand units to the metadata stream and collect their results
      if (meta_load) begin
        unit_state_q[meta_pick] <= UnitSent;
      end
      if (done_fire) begin
        unit_state_q[done_unit] <= meta_done_i.ok ? UnitDone : UnitSealed;
      end

      // Retire in ring order so the durable pointer only crosses completed units
      if (retire) begin
        durable_q <= unit_end_q[tail_q];
        unit_state_q[tail_q] <= UnitFree;
        tail_q <= tail_q + 1'b1;
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Ring writes in DRAM
  // ---------------------------------------------------------------------------

  logic engine_free;
  logic writes_idle;

  mw_jrnl_ring #(
      .RecordsPerUnit(RecordsPerUnit),
      .RingUnitWidth (RingUnitWidth),
      .FifoDepth     (FifoDepth),
      .JournalBurst  (JournalBurst),
      .MaxWrites     (MaxWrites)
  ) u_ring (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_base_i      (ring_base_i),
      .fmt_busy_i       (fmt_busy_i),
      .restart_i        (restart_i),
      .level_i          (rec_level_i),
      .zero_valid_i     (zero_valid_i),
      .zero_addr_i      (zero_addr_i),
      .zero_beats_i     (zero_beats_i),
      .zero_first_strb_i(zero_first_strb_i),
      .zero_last_strb_i (zero_last_strb_i),
      .zero_take_o      (zero_take_o),
      .zero_idle_o      (zero_idle_o),
      .engine_free_o    (engine_free),
      .writes_idle_o    (writes_idle),
      .aw_fire_o        (aw_fire),
      .aw_journal_o     (aw_journal_q),
      .aw_unit_o        (aw_unit),
      .w_fire_o         (w_fire),
      .w_journal_o      (w_journal_q),
      .w_unit_o         (w_unit_q),
      .b_fire_o         (b_fire),
      .b_unit_o         (b_unit),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Metadata stream
  // ---------------------------------------------------------------------------

  logic meta_valid_q;
  meta_wr_t meta_q;
  logic meta_any;

  always_comb begin
    meta_any  = 1'b0;
    meta_pick = tail_q;
    for (int step = RingUnits - 1; step >= 0; step--) begin
      logic [RingUnitWidth-1:0] candidate;
      candidate = tail_q + RingUnitWidth'(step);
      if (unit_ready[candidate]) begin
        meta_any  = 1'b1;
        meta_pick = candidate;
      end
    end
  end

  assign meta_load = (!meta_valid_q || meta_ready_i) && meta_any && !fmt_busy_i && !pf_active;
  assign done_fire = meta_done_valid_i;
  assign done_unit = meta_done_i.tag[RingUnitWidth-1:0];

  always_ff @(posedge clk_i) begin
    if (meta_load) begin
      meta_q           <= '0;
      meta_q.tag       <= OpTagWidth'(meta_pick);
      meta_q.addr      <= ring_base_i + (AddrWidth'(meta_pick) << 12);
      meta_q.oob.kind  <= OobJournal;
      meta_q.oob.index <= 20'(meta_pick);
      meta_q.oob.word  <= unit_first_q[meta_pick];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
    end else if (meta_load) begin
      meta_valid_q <= 1'b1;
    end else if (meta_ready_i) begin
      meta_valid_q <= 1'b0;
    end
  end

  assign meta_o = meta_q;
  assign meta_valid_o = meta_valid_q;

  // The journal is idle when no record waits in the ring or on its way to DRAM
  assign journal_idle_o = engine_free && (fifo_count == '0) && !meta_valid_q &&
                          (used_units == '0 || (used_units == 3'd1 && open_valid_q && fill_q == '0));

  // The ring is idle when every appended record has its write response
  assign ring_idle = (fifo_count == '0) && writes_idle && !padding_q &&
                       !(open_valid_q && (fill_q != '0));

  assign head_o = head_q;
  assign durable_o = durable_q;
  assign sealed_o = sealed_q;
  assign rec_push_o = fifo_push;
  assign rec_data_o = fifo_push_data;
  assign rec_beat_o = w_journal_q;
  assign meta_load_o = meta_load;

  // ---------------------------------------------------------------------------
  // Journal space and power-fail flush
  // ---------------------------------------------------------------------------

  mw_jrnl_space #(
      .RecordsPerUnit(RecordsPerUnit),
      .MaxUnitsOpen  (MaxUnitsOpen)
  ) u_space (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .accept_i    (accepting_i && !fmt_busy_i && !pf_active),
      .open_valid_i(open_valid_q),
      .padding_i   (padding_q),
      .fill_i      (fill_q),
      .used_units_i(used_units),
      .valid_i     (jrec_valid_i),
      .valid_o     (source_valid),
      .offer_o     (source_offer),
      .upd_append_i(take && (grant_q == 2'(JrnlSrcUpd))),
      .pad_ok_o    (space_pad_ok),
      .grant_o     (space_grant_o)
  );

  logic [2:0] ring_units;
  logic       unused_pf_done;

  assign ring_units = used_units - 3'(open_valid_q);

  mw_jrnl_pf #(
      .RingUnits(RingUnits)
  ) u_pf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .pwr_fail_i   (pwr_fail_i),
      .active_o     (pf_active),
      .done_o       (unused_pf_done),
      .ring_base_i  (ring_base_i),
      .ring_idle_i  (ring_idle),
      .ring_tail_i  (tail_q),
      .ring_units_i (ring_units),
      .unit_first_i (unit_first_q),
      .spare_valid_i(spare_valid_i),
      .spare_sb_i   (spare_sb_i),
      .spare_mask_i (spare_mask_i),
      .write_seq_i  (write_seq_i),
      .req_o        (pf_req_o),
      .req_ch_o     (pf_req_ch_o),
      .req_valid_o  (pf_req_valid_o),
      .req_ready_i  (pf_req_ready_i),
      .unit_index_i (pf_unit_index_i),
      .unit_o       (pf_unit_o)
  );

  assign pf_active_o = pf_active;

  // Only the tag and the outcome of a metadata unit are used here
  logic unused_done;
  assign unused_done = ^{meta_done_i.ppa, meta_done_i.tag[OpTagWidth-1:RingUnitWidth], unused_pf_done};

  `MW_ASSERT(a_durable_le_head, seq_reached(head_q, durable_q))
  `MW_ASSERT(a_sealed_open_first, sealed_q == (open_valid_q ? unit_first_q[open_unit_q] : head_q))
  // The checkpoint pads only a unit that holds a record one of its copies needs
  `MW_ASSERT(a_ckpt_pad_records, ckpt_pad_i |-> (open_valid_q && (head_q != sealed_q)))
  `MW_ASSERT(a_ring_occupancy, used_units <= 3'(MaxUnitsOpen))
  `MW_ASSERT(a_open_unit_state, !open_valid_q || (unit_state_q[open_unit_q] == UnitFill))
  `MW_ASSERT(a_done_sent, !(done_fire && (unit_state_q[done_unit] != UnitSent)))

endmodule
