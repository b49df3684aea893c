// Journal and format

module mw_jrnl
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic pwr_fail_i,

    // Format and mount
    input  logic format_start_i,
    input  logic mount_start_i,
    output logic format_done_o,
    output logic mount_done_o,
    output logic mount_error_o,
    output logic state_ready_o,

    // Appends
    input  jrec_t [NumJrnlSources-1:0] jrec_i,
    input  logic  [NumJrnlSources-1:0] jrec_valid_i,
    output logic  [NumJrnlSources-1:0] jrec_ready_o,
    output logic  [  JrnlSeqWidth-1:0] head_o,
    output logic  [  JrnlSeqWidth-1:0] durable_o,
    input  logic                       flush_i,

    // Metadata stream
    output meta_wr_t   meta_wr_o,
    output logic       meta_wr_valid_o,
    input  logic       meta_wr_ready_i,
    input  meta_done_t meta_done_i,
    input  logic       meta_done_valid_i,

    // DRAM
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Map cache
    output logic      mapc_invalidate_o,
    output mapc_req_t mapc_req_o,
    output logic      mapc_valid_o,
    input  logic      mapc_ready_i,
    input  mapc_rsp_t mapc_rsp_i,
    input  logic      mapc_rsp_valid_i,

    // Superblock table and member masks
    output sb_set_t                  set_o,
    output logic                     set_valid_o,
    input  logic                     set_ready_i,
    output logic                     mask_req_valid_o,
    output logic    [   SbWidth-1:0] mask_req_sb_o,
    input  logic                     mask_req_ready_i,
    input  logic                     mask_rsp_valid_i,
    input  logic    [MaxMembers-1:0] mask_rsp_i,

    // Erases
    output erase_req_t  erase_o,
    output logic        erase_valid_o,
    input  logic        erase_ready_i,
    input  erase_done_t erase_done_i,
    input  logic        erase_done_valid_i,

    // Bad-block table
    output bbt_wr_t bbt_wr_o,
    output logic    bbt_wr_valid_o,
    input  logic    bbt_ready_i
);

  `include "mw_assert.svh"

  localparam int unsigned RingUnits = 4;
  localparam int unsigned RingUnitWidth = 2;
  localparam int unsigned RecordsPerUnit = UnitBytes / 16;
  localparam int unsigned FillWidth = $clog2(RecordsPerUnit + 1);
  localparam int unsigned PosWidth = RingUnitWidth + FillWidth - 1;
  localparam int unsigned MaxUnitsOpen = 3;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoPtrWidth = $clog2(FifoDepth);
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned JournalBurst = 16;
  localparam int unsigned MaxWrites = 16;
  localparam int unsigned WritesOpenWidth = $clog2(MaxWrites + 1);
  localparam int unsigned BurstCountWidth = 9;

  typedef enum logic [2:0] {
    UnitFree,
    UnitFill,
    UnitSealed,
    UnitSent,
    UnitDone
  } unit_state_e;

  logic [AddrWidth-1:0] ring_base;
  assign ring_base = cfg_i.scratch_base + ScratchJournalOffset;

  // ---------------------------------------------------------------------------
  // Format, mount and ready state
  // ---------------------------------------------------------------------------

  logic fmt_busy;
  logic fmt_done;
  logic fmt_start;
  logic fmt_pending_q;
  logic ready_q;
  logic journal_idle;
  logic zero_idle;

  assign fmt_start = fmt_pending_q && journal_idle && !fmt_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt_pending_q     <= 1'b0;
      ready_q           <= 1'b0;
      format_done_o     <= 1'b0;
      mount_done_o      <= 1'b0;
      mount_error_o     <= 1'b0;
      mapc_invalidate_o <= 1'b0;
    end else begin
      format_done_o     <= fmt_done;
      mapc_invalidate_o <= fmt_start;
      if (format_start_i && !fmt_busy) begin
        fmt_pending_q <= 1'b1;
      end else if (fmt_start) begin
        fmt_pending_q <= 1'b0;
      end
      if (fmt_start) begin
        ready_q       <= 1'b0;
        mount_error_o <= 1'b0;
      end else if (fmt_done) begin
        ready_q <= 1'b1;
      end

      // Mount is not built: answer with an error and leave the ready state alone
      mount_done_o <= mount_start_i;
      if (mount_start_i) begin
        mount_error_o <= 1'b1;
      end
    end
  end

  assign state_ready_o = ready_q;

  // ---------------------------------------------------------------------------
  // Append arbitration, round-robin over the sources
  // ---------------------------------------------------------------------------

  logic [JrnlSeqWidth-1:0] head_q;
  logic [JrnlSeqWidth-1:0] durable_q;
  logic open_valid_q;
  logic [RingUnitWidth-1:0] open_unit_q;
  logic [FillWidth-1:0] fill_q;
  logic padding_q;
  logic [15:0] timer_q;
  logic [FifoCountWidth-1:0] fifo_count_q;
  logic fifo_room;
  logic can_append;
  logic [1:0] grant;
  logic [1:0] grant_last_q;
  logic grant_any;
  logic append;
  logic pad_push;
  logic fifo_push;
  logic [AxiDataWidth-1:0] fifo_push_data;
  logic seal;
  jrec_t record;

  assign fifo_room  = (fifo_count_q < FifoCountWidth'(FifoDepth));
  assign can_append = ready_q && !fmt_busy && open_valid_q && !padding_q && fifo_room;

  always_comb begin
    grant = grant_last_q;
    grant_any = 1'b0;
    for (int step = NumJrnlSources; step >= 1; step--) begin
      logic [2:0] candidate;
      candidate = {1'b0, grant_last_q} + 3'(step);
      if (candidate >= 3'(NumJrnlSources)) begin
        candidate = candidate - 3'(NumJrnlSources);
      end
      if (jrec_valid_i[candidate[1:0]]) begin
        grant = candidate[1:0];
        grant_any = 1'b1;
      end
    end
  end

  always_comb begin
    jrec_ready_o = '0;
    jrec_ready_o[grant] = can_append && grant_any;
  end

  assign append = can_append && grant_any;
  assign pad_push = open_valid_q && padding_q && fifo_room;
  assign fifo_push = append || pad_push;

  // Stamp the record with the head sequence. Pad records are all zero.
  always_comb begin
    record = jrec_i[grant];
    record.seq = head_q;
    fifo_push_data = append ? AxiDataWidth'(record) : '0;
  end

  assign seal = fifo_push && (fill_q == FillWidth'(RecordsPerUnit - 1));

  // ---------------------------------------------------------------------------
  // Ring units
  // ---------------------------------------------------------------------------

  unit_state_e unit_state_q[RingUnits];
  logic [JrnlSeqWidth-1:0] unit_first_q[RingUnits];
  logic [JrnlSeqWidth-1:0] unit_end_q[RingUnits];
  logic [FillWidth-1:0] unit_written_q[RingUnits];
  logic [BurstCountWidth-1:0] unit_bursts_q[RingUnits];
  logic [RingUnitWidth-1:0] tail_q;
  logic [RingUnitWidth-1:0] next_unit_q;
  logic [2:0] used_units;
  logic open_now;
  logic flush_pad;
  logic timeout_pad;
  logic retire;
  logic [RingUnits-1:0] unit_ready;

  always_comb begin
    used_units = '0;
    for (int u = 0; u < RingUnits; u++) begin
      used_units = used_units + 3'(unit_state_q[u] != UnitFree);
    end
  end

  // Open a unit only while at most two sealed units are off flash
  assign open_now = ready_q && !fmt_busy && !open_valid_q && (used_units < 3'(MaxUnitsOpen));
  assign flush_pad = flush_i && open_valid_q && (fill_q != '0);
  assign timeout_pad = open_valid_q && (fill_q != '0) && (timer_q >= cfg_i.pad_timeout) &&
                       (used_units == 3'd1);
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
      head_q       <= '0;
      durable_q    <= '0;
      open_valid_q <= 1'b0;
      open_unit_q  <= '0;
      fill_q       <= '0;
      padding_q    <= 1'b0;
      timer_q      <= '0;
      tail_q       <= '0;
      next_unit_q  <= '0;
      grant_last_q <= '0;
      for (int u = 0; u < RingUnits; u++) begin
        unit_state_q[u]   <= UnitFree;
        unit_first_q[u]   <= '0;
        unit_end_q[u]     <= '0;
        unit_written_q[u] <= '0;
        unit_bursts_q[u]  <= '0;
      end
    end else if (fmt_start) begin
      head_q       <= '0;
      durable_q    <= '0;
      open_valid_q <= 1'b0;
      fill_q       <= '0;
      padding_q    <= 1'b0;
      timer_q      <= '0;
      tail_q       <= '0;
      next_unit_q  <= '0;
      for (int u = 0; u < RingUnits; u++) begin
        unit_state_q[u] <= UnitFree;
      end
    end else begin
      if (append) begin
        head_q       <= head_q + 1'b1;
        grant_last_q <= grant;
      end

      // Fill the open unit and seal it when full
      if (fifo_push) begin
        fill_q <= fill_q + 1'b1;
      end
      if (flush_pad || timeout_pad) begin
        padding_q <= 1'b1;
      end
      if (open_valid_q && (fill_q != '0) && !padding_q) begin
        timer_q <= timer_q + 1'b1;
      end
      if (seal) begin
        open_valid_q <= 1'b0;
        padding_q    <= 1'b0;
        unit_state_q[open_unit_q] <= UnitSealed;
        unit_end_q[open_unit_q]   <= head_q + JrnlSeqWidth'(append);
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
                            BurstCountWidth'(b_fire && !fmt_busy && (b_unit == RingUnitWidth'(u)));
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

  assign head_o = head_q;
  assign durable_o = durable_q;

  // ---------------------------------------------------------------------------
  // Record FIFO towards the ring writes
  // ---------------------------------------------------------------------------

  logic [AxiDataWidth-1:0] fifo_q[FifoDepth];
  logic [FifoPtrWidth-1:0] fifo_read_q;
  logic [FifoPtrWidth-1:0] fifo_write_q;
  logic fifo_pop;
  logic [PosWidth-1:0] write_pos_q;

  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_q[fifo_write_q] <= fifo_push_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_read_q  <= '0;
      fifo_write_q <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + FifoCountWidth'(fifo_push) - FifoCountWidth'(fifo_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Write engine: one burst at a time, W beats after the AW handshake
  // ---------------------------------------------------------------------------

  logic zero_valid;
  logic [AddrWidth-1:0] zero_addr;
  logic [8:0] zero_beats;
  logic [AxiStrbWidth-1:0] zero_first_strb;
  logic [AxiStrbWidth-1:0] zero_last_strb;
  logic zero_take;
  logic journal_take;
  logic [8:0] journal_beats;
  logic [FillWidth-1:0] beats_to_unit_end;
  logic engine_free;

  logic aw_valid_q;
  axi_ax_t aw_q;
  logic w_active_q;
  logic [8:0] w_left_q;
  logic w_first_q;
  logic [AxiStrbWidth-1:0] w_first_strb_q;
  logic [AxiStrbWidth-1:0] w_last_strb_q;
  logic [8:0] aw_beats_q;
  logic [AxiStrbWidth-1:0] aw_first_strb_q;
  logic [AxiStrbWidth-1:0] aw_last_strb_q;
  logic [BurstCountWidth-1:0] zero_bursts_q;
  logic w_last;
  logic [AxiStrbWidth-1:0] w_strb;
  logic alive_q;
  logic [WritesOpenWidth-1:0] writes_open_q;

  // Hold the response channels closed while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Keep at most MaxWrites bursts open on m_axi, as the interface allows a client
  assign engine_free = !aw_valid_q && !w_active_q && (writes_open_q < WritesOpenWidth'(MaxWrites));
  assign beats_to_unit_end = FillWidth'(RecordsPerUnit) - FillWidth'(write_pos_q[FillWidth-2:0]);

  always_comb begin
    journal_beats = 9'(fifo_count_q);
    if (journal_beats > 9'(JournalBurst)) begin
      journal_beats = 9'(JournalBurst);
    end
    if (journal_beats > 9'(beats_to_unit_end)) begin
      journal_beats = 9'(beats_to_unit_end);
    end
  end

  assign zero_take = engine_free && fmt_busy && zero_valid;
  assign journal_take = engine_free && !fmt_busy && (fifo_count_q != '0);
  assign aw_fire = aw_valid_q && axi_rsp_i.aw_ready;
  assign aw_unit = aw_q.id[RingUnitWidth-1:0];
  assign w_last = (w_left_q == 9'd1);
  assign w_strb = (w_first_q ? w_first_strb_q : '1) & (w_last ? w_last_strb_q : '1);
  assign w_fire = w_active_q && axi_rsp_i.w_ready;
  assign fifo_pop = w_fire && w_journal_q;
  assign b_fire = axi_rsp_i.b_valid && alive_q;
  assign b_unit = axi_rsp_i.b.id[RingUnitWidth-1:0];
  assign zero_idle = engine_free && (zero_bursts_q == '0);

  always_ff @(posedge clk_i) begin
    if (zero_take) begin
      aw_q.id         <= '0;
      aw_q.addr       <= zero_addr;
      aw_q.len        <= 8'(zero_beats - 1'b1);
      aw_beats_q      <= zero_beats;
      aw_first_strb_q <= zero_first_strb;
      aw_last_strb_q  <= zero_last_strb;
    end else if (journal_take) begin
      aw_q.id         <= AxiIdWidth'(write_pos_q[PosWidth-1:FillWidth-1]);
      aw_q.addr       <= ring_base + (AddrWidth'(write_pos_q) << 4);
      aw_q.len        <= 8'(journal_beats - 1'b1);
      aw_beats_q      <= journal_beats;
      aw_first_strb_q <= '1;
      aw_last_strb_q  <= '1;
    end
    aw_q.size  <= 3'd4;
    aw_q.burst <= AxiBurstIncr;
    if (aw_fire) begin
      w_unit_q       <= aw_unit;
      w_first_strb_q <= aw_first_strb_q;
      w_last_strb_q  <= aw_last_strb_q;
    end
  end

  // Count open write bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open_q <= '0;
    end else begin
      writes_open_q <= writes_open_q + WritesOpenWidth'(aw_fire) - WritesOpenWidth'(b_fire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q    <= 1'b0;
      aw_journal_q  <= 1'b0;
      w_active_q    <= 1'b0;
      w_journal_q   <= 1'b0;
      w_left_q      <= '0;
      w_first_q     <= 1'b0;
      write_pos_q   <= '0;
      zero_bursts_q <= '0;
    end else begin
      if (zero_take || journal_take) begin
        aw_valid_q   <= 1'b1;
        aw_journal_q <= journal_take;
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end
      if (journal_take) begin
        write_pos_q <= write_pos_q + PosWidth'(journal_beats);
      end else if (fmt_start) begin
        write_pos_q <= '0;
      end
      if (aw_fire) begin
        w_active_q  <= 1'b1;
        w_journal_q <= aw_journal_q;
        w_left_q    <= aw_beats_q;
        w_first_q   <= 1'b1;
      end else if (w_fire) begin
        w_left_q  <= w_left_q - 1'b1;
        w_first_q <= 1'b0;
        if (w_last) begin
          w_active_q <= 1'b0;
        end
      end
      zero_bursts_q <= zero_bursts_q + BurstCountWidth'(aw_fire && !aw_journal_q) -
                       BurstCountWidth'(b_fire && fmt_busy);
    end
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w.data   = w_journal_q ? fifo_q[fifo_read_q] : '0;
    axi_req_o.w.strb   = w_strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.w_valid  = w_active_q;
    axi_req_o.b_ready  = alive_q;
    axi_req_o.r_ready  = alive_q;
  end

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

  assign meta_load = (!meta_valid_q || meta_wr_ready_i) && meta_any && !fmt_busy;
  assign done_fire = meta_done_valid_i;
  assign done_unit = meta_done_i.tag[RingUnitWidth-1:0];

  always_ff @(posedge clk_i) begin
    if (meta_load) begin
      meta_q           <= '0;
      meta_q.tag       <= OpTagWidth'(meta_pick);
      meta_q.addr      <= ring_base + (AddrWidth'(meta_pick) << 12);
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
    end else if (meta_wr_ready_i) begin
      meta_valid_q <= 1'b0;
    end
  end

  assign meta_wr_o = meta_q;
  assign meta_wr_valid_o = meta_valid_q;

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------

  // The journal is idle when no record waits in the ring or on its way to DRAM
  assign journal_idle = engine_free && (fifo_count_q == '0) && !meta_valid_q &&
                        (used_units == '0 || (used_units == 3'd1 && open_valid_q && fill_q == '0));

  mw_jrnl_fmt u_fmt (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .start_i           (fmt_start),
      .busy_o            (fmt_busy),
      .done_o            (fmt_done),
      .zero_valid_o      (zero_valid),
      .zero_addr_o       (zero_addr),
      .zero_beats_o      (zero_beats),
      .zero_first_strb_o (zero_first_strb),
      .zero_last_strb_o  (zero_last_strb),
      .zero_ready_i      (zero_take),
      .zero_idle_i       (zero_idle),
      .mask_req_valid_o  (mask_req_valid_o),
      .mask_req_sb_o     (mask_req_sb_o),
      .mask_req_ready_i  (mask_req_ready_i),
      .mask_rsp_valid_i  (mask_rsp_valid_i),
      .mask_rsp_i        (mask_rsp_i),
      .erase_o           (erase_o),
      .erase_valid_o     (erase_valid_o),
      .erase_ready_i     (erase_ready_i),
      .erase_done_i      (erase_done_i),
      .erase_done_valid_i(erase_done_valid_i),
      .set_o             (set_o),
      .set_valid_o       (set_valid_o),
      .set_ready_i       (set_ready_i),
      .bbt_wr_o          (bbt_wr_o),
      .bbt_wr_valid_o    (bbt_wr_valid_o),
      .bbt_ready_i       (bbt_ready_i)
  );

  // Map cache requests come with mount and checkpoint
  assign mapc_req_o   = '0;
  assign mapc_valid_o = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{pwr_fail_i, cfg_i, mapc_ready_i, mapc_rsp_i, mapc_rsp_valid_i, meta_done_i.ppa,
                           axi_rsp_i.ar_ready, axi_rsp_i.r, axi_rsp_i.r_valid, axi_rsp_i.b.resp,
                           axi_rsp_i.b.id[AxiIdWidth-1:RingUnitWidth], meta_done_i.tag[OpTagWidth-1:RingUnitWidth]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar s = 0; s < NumJrnlSources; s++) begin : g_src_assert
    `MW_ASSERT_HANDSHAKE(a_jrec_handshake, jrec_valid_i[s], jrec_ready_o[s], jrec_i[s])
  end

  `MW_ASSERT_HANDSHAKE(a_meta_handshake, meta_wr_valid_o, meta_wr_ready_i, meta_wr_o)
  `MW_ASSERT_HANDSHAKE(a_aw_handshake, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `MW_ASSERT(a_writes_open_bound, writes_open_q <= WritesOpenWidth'(MaxWrites))
  `MW_ASSERT(a_no_stray_b, !(b_fire && writes_open_q == '0))
  `MW_ASSERT_HANDSHAKE(a_w_handshake, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)
  `MW_ASSERT(a_durable_le_head, seq_reached(head_q, durable_q))
  `MW_ASSERT(a_ring_occupancy, used_units <= 3'(MaxUnitsOpen))
  `MW_ASSERT(a_open_unit_state, !open_valid_q || (unit_state_q[open_unit_q] == UnitFill))
  `MW_ASSERT(a_fifo_bound, fifo_count_q <= FifoCountWidth'(FifoDepth))
  `MW_ASSERT(a_fifo_not_empty_on_pop, !(fifo_pop && (fifo_count_q == '0)))
  `MW_ASSERT(a_done_sent, !(meta_done_valid_i && (unit_state_q[done_unit] != UnitSent)))
  `MW_ASSERT(a_one_grant, $onehot0(jrec_ready_o))
  `MW_ASSERT(
      a_burst_in_page,
      !axi_req_o.aw_valid || ({1'b0, axi_req_o.aw.addr[11:4]} + {1'b0, axi_req_o.aw.len} < 9'd256))
  `MW_ASSERT(a_b_expected, !(b_fire && fmt_busy && (zero_bursts_q == '0)))

endmodule
