// Map update pipeline

module mw_upd
  import mw_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    // Only the map and bitmap bases of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic stop_i,
    input  logic hold_i,
    output logic idle_o,

    input  upd_req_t  [NumUpdSources-1:0] req_i,
    input  logic      [NumUpdSources-1:0] req_valid_i,
    output logic      [NumUpdSources-1:0] req_ready_o,
    output upd_done_t                     done_o,
    output logic                          done_valid_o,

    output mapc_req_t mapc_req_o,
    output logic      mapc_valid_o,
    input  logic      mapc_ready_i,
    input  mapc_rsp_t mapc_rsp_i,
    input  logic      mapc_rsp_valid_i,

    output cnt_upd_t cnt_o,
    output logic     cnt_valid_o,
    input  logic     cnt_ready_i,

    output jrec_t jrec_o,
    output logic  jrec_valid_o,
    input  logic  jrec_ready_i,
    input  logic  space_grant_i
);

  `include "mw_assert.svh"

  localparam int unsigned RobDepth = 16;
  localparam int unsigned RobIdxWidth = $clog2(RobDepth);
  localparam int unsigned EffectDepth = 4;
  localparam int unsigned EffectCountWidth = $clog2(EffectDepth + 1);
  localparam int unsigned LogDepth = 8;
  localparam int unsigned LogCountWidth = $clog2(LogDepth + 1);
  localparam int unsigned UnloggedMax = RobDepth + LogDepth;
  localparam int unsigned UnloggedWidth = $clog2(UnloggedMax + 1);
  localparam int unsigned SrcIdxWidth = UpdSrcWidth;
  localparam int unsigned BitmapIdBit = MapcIdWidth - 1;
  localparam map_entry_t LostEntry = '{valid: 1'b0, lost: 1'b1, ppa: '0};
  localparam int unsigned CreditWidth = $clog2(JrnlCreditMax + 1);

  // Unit held in the reorder buffer
  typedef struct packed {
    upd_op_e                op;
    logic [SrcIdxWidth-1:0] src;
    logic [OpTagWidth-1:0]  tag;
    logic [MapIdxWidth-1:0] map_idx;
    map_entry_t             new_entry;
    logic                   mapped;     // map operation issued
    logic                   last;       // answers done
    logic                   supported;  // replayed record type is applied
    replay_apply_t          apply;
    jr_loc_t                old_loc;    // replayed record's old location
  } unit_t;

  typedef struct packed {
    logic               inc;
    logic [SbWidth-1:0] inc_sb;
    logic               dec;
    logic [SbWidth-1:0] dec_sb;
  } cnt_effect_t;

  typedef struct packed {
    logic set;
    ppa_t set_ppa;
    logic clr;
    ppa_t clr_ppa;
  } bit_effect_t;

  typedef struct packed {
    logic      has_record;
    jrec_t     record;
    logic      has_done;
    upd_done_t done;
  } log_entry_t;

  // ---------------------------------------------------------------------------
  // Request front registers
  // ---------------------------------------------------------------------------

  upd_req_t [NumUpdSources-1:0] front_q;
  logic     [NumUpdSources-1:0] front_valid_q;
  logic                         stopped_q;
  logic                         alive_q;
  logic                         halt;

  unit_t    [NumUpdSources-1:0] front_unit;
  logic     [NumUpdSources-1:0] front_nop;

  logic     [  SrcIdxWidth-1:0] rr_q;
  logic     [  SrcIdxWidth-1:0] pick;
  logic                         pick_valid;
  logic                         issue;
  logic                         issue_map;
  logic                         needs_space;
  logic     [  CreditWidth-1:0] credit_q;
  logic                         credit_back;

  // Stop for good at the next unit boundary
  assign halt = stopped_q || stop_i;

  for (genvar s = 0; s < NumUpdSources; s++) begin : g_src
    assign req_ready_o[s] = alive_q && !front_valid_q[s] && !halt;
  end

  // Decode the next unit of each front register
  always_comb begin
    for (int s = 0; s < NumUpdSources; s++) begin
      front_unit[s]           = '0;
      front_unit[s].op        = front_q[s].op;
      front_unit[s].src       = SrcIdxWidth'(s);
      front_unit[s].tag       = front_q[s].tag;
      front_unit[s].map_idx   = front_q[s].map_idx;
      front_unit[s].supported = 1'b1;
      front_unit[s].last      = 1'b1;
      front_nop[s]            = 1'b0;
      unique case (front_q[s].op)
        UpdHost: begin
          front_unit[s].new_entry = '{valid: 1'b1, lost: 1'b0, ppa: front_q[s].new_ppa};
        end
        UpdReloc: begin
          if (front_q[s].lost) begin
            front_unit[s].new_entry = LostEntry;
          end else begin
            front_unit[s].new_entry = '{valid: 1'b1, lost: 1'b0, ppa: front_q[s].new_ppa};
          end
        end
        UpdTrim: begin
          front_unit[s].last = (front_q[s].count <= UnitCountWidth'(1));
          front_nop[s]       = (front_q[s].count == '0);
        end
        default: begin
          front_unit[s].map_idx = front_q[s].record.map_idx;
          if (front_q[s].record.new_loc.valid) begin
            front_unit[s].new_entry = '{
                valid: 1'b1,
                lost: 1'b0,
                ppa: front_q[s].record.new_loc.ppa
            };
          end else if (front_q[s].record.typ == JrLost) begin
            front_unit[s].new_entry = LostEntry;
          end
          front_unit[s].supported = (front_q[s].record.typ == JrHost) || (front_q[s].record.typ == JrReloc) ||
                                    (front_q[s].record.typ == JrTrim) || (front_q[s].record.typ == JrLost);
          front_unit[s].apply = front_unit[s].supported ? front_q[s].apply : '0;
          front_unit[s].old_loc = front_q[s].record.old_loc;
          front_nop[s] = !front_unit[s].apply.map;
        end
      endcase
      front_unit[s].mapped = !front_nop[s];
    end
  end

  // Pick a source round-robin, one unit at a time
  always_comb begin
    pick       = rr_q;
    pick_valid = 1'b0;
    for (int k = NumUpdSources - 1; k >= 0; k--) begin
      logic [SrcIdxWidth:0] candidate;
      candidate = {1'b0, rr_q} + (SrcIdxWidth + 1)'(k);
      if (candidate >= (SrcIdxWidth + 1)'(NumUpdSources)) begin
        candidate = candidate - (SrcIdxWidth + 1)'(NumUpdSources);
      end
      if (front_valid_q[candidate[SrcIdxWidth-1:0]]) begin
        pick       = candidate[SrcIdxWidth-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------

  unit_t                 rob_q     [RobDepth];
  logic  [ RobDepth-1:0] arrived_q;
  logic  [         31:0] rdata_q   [RobDepth];
  logic  [ RobDepth-1:0] ok_q;
  logic  [RobIdxWidth:0] head_q;
  logic  [RobIdxWidth:0] tail_q;
  logic                  rob_full;
  logic                  rob_empty;
  logic                  commit;

  assign rob_empty = (head_q == tail_q);
  assign rob_full  = (head_q[RobIdxWidth-1:0] == tail_q[RobIdxWidth-1:0]) &&
                     (head_q[RobIdxWidth] != tail_q[RobIdxWidth]);

  // ---------------------------------------------------------------------------
  // Map cache request register
  // ---------------------------------------------------------------------------

  mapc_req_t                          out_q;
  logic                               out_valid_q;
  logic                               out_free;
  logic                               prefer_bitmap_q;

  bit_effect_t                        bit_head;
  logic                               bit_empty;
  logic                               bit_full;
  logic        [EffectCountWidth-1:0] bit_count;
  logic                               bit_phase_q;
  logic                               bit_issue;
  logic                               bit_pop;
  ppa_t                               bit_ppa;
  logic                               bit_is_set;

  assign out_free = !out_valid_q || mapc_ready_i;

  // Share the port between map and bitmap operations, alternating under contention
  // A unit that can leave a record waits for a journal credit before its map operation
  assign needs_space = !front_nop[pick] && (front_unit[pick].op != UpdReplay);

  always_comb begin
    logic unit_wants;
    logic unit_ok;
    unit_wants = pick_valid && !halt && !hold_i && !rob_full;
    unit_ok    = unit_wants && (front_nop[pick] || (out_free && (bit_empty || !prefer_bitmap_q) &&
                                                    (!needs_space || (credit_q != '0))));
    issue = unit_ok;
    issue_map = unit_ok && !front_nop[pick];
    bit_issue = !bit_empty && out_free && !issue_map;
  end

  // Walk the set then the clear of a bitmap effect
  assign bit_is_set = bit_head.set && !bit_phase_q;
  assign bit_ppa    = bit_is_set ? bit_head.set_ppa : bit_head.clr_ppa;
  assign bit_pop    = bit_issue && !(bit_is_set && bit_head.clr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q           <= '0;
      out_valid_q     <= 1'b0;
      prefer_bitmap_q <= 1'b0;
      bit_phase_q     <= 1'b0;
    end else begin
      if (issue_map) begin
        out_valid_q    <= 1'b1;
        out_q.op       <= (front_unit[pick].op == UpdReloc) ? MapcCas : MapcWrite;
        out_q.id       <= MapcIdWidth'(tail_q[RobIdxWidth-1:0]);
        out_q.addr     <= cfg_i.map_base + AddrWidth'({front_unit[pick].map_idx, 2'b00});
        out_q.wdata    <= front_unit[pick].new_entry;
        out_q.expected <= front_q[pick].expected;
      end else if (bit_issue) begin
        out_valid_q    <= 1'b1;
        out_q.op       <= bit_is_set ? MapcSetBit : MapcClrBit;
        out_q.id       <= MapcIdWidth'(1) << BitmapIdBit;
        out_q.addr     <= cfg_i.bitmap_base + AddrWidth'({bit_ppa[PpaWidth-1:5], 2'b00});
        out_q.wdata    <= {27'b0, bit_ppa[4:0]};
        out_q.expected <= '0;
      end else if (mapc_ready_i) begin
        out_valid_q <= 1'b0;
      end

      if (issue_map) begin
        prefer_bitmap_q <= 1'b1;
      end else if (bit_issue) begin
        prefer_bitmap_q <= 1'b0;
      end

      if (bit_issue) begin
        bit_phase_q <= !bit_pop;
      end
    end
  end

  assign mapc_req_o   = out_q;
  assign mapc_valid_o = out_valid_q;

  // ---------------------------------------------------------------------------
  // Front register, reorder buffer and stop state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= '0;
      rr_q          <= '0;
      stopped_q     <= 1'b0;
      alive_q       <= 1'b0;
      head_q        <= '0;
      tail_q        <= '0;
      arrived_q     <= '0;
    end else begin
      alive_q <= 1'b1;
      if (stop_i) begin
        stopped_q <= 1'b1;
      end

      // Load new requests
      for (int s = 0; s < NumUpdSources; s++) begin
        if (req_valid_i[s] && req_ready_o[s]) begin
          front_valid_q[s] <= 1'b1;
        end
      end

      // Consume a unit of the picked source
      if (issue) begin
        tail_q <= tail_q + 1'b1;
        arrived_q[tail_q[RobIdxWidth-1:0]] <= front_nop[pick];
        rr_q <= (pick == SrcIdxWidth'(NumUpdSources - 1)) ? '0 : pick + 1'b1;
        if (front_unit[pick].last) begin
          front_valid_q[pick] <= 1'b0;
        end
      end

      // Record map cache answers
      if (mapc_rsp_valid_i && !mapc_rsp_i.id[BitmapIdBit]) begin
        arrived_q[mapc_rsp_i.id[RobIdxWidth-1:0]] <= 1'b1;
      end

      if (commit) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // Hold request payloads and unit data
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumUpdSources; s++) begin
      if (req_valid_i[s] && req_ready_o[s]) begin
        front_q[s] <= req_i[s];
      end
    end

    if (issue) begin
      rob_q[tail_q[RobIdxWidth-1:0]] <= front_unit[pick];
      if (front_q[pick].op == UpdTrim) begin
        front_q[pick].map_idx <= front_q[pick].map_idx + 1'b1;
        front_q[pick].count   <= front_q[pick].count - 1'b1;
      end
    end

    if (mapc_rsp_valid_i && !mapc_rsp_i.id[BitmapIdBit]) begin
      rdata_q[mapc_rsp_i.id[RobIdxWidth-1:0]] <= mapc_rsp_i.rdata;
      ok_q[mapc_rsp_i.id[RobIdxWidth-1:0]]    <= mapc_rsp_i.ok;
    end
  end

  // ---------------------------------------------------------------------------
  // In-order commit and side effects
  // ---------------------------------------------------------------------------

  unit_t       head_unit;
  map_entry_t  old_entry;
  logic        head_ok;
  logic        applied;
  logic        unchanged;
  logic        has_record;
  cnt_effect_t cnt_effect;
  bit_effect_t bit_effect;
  log_entry_t  log_effect;
  logic        cnt_full;
  logic        log_full;
  logic        cnt_push;
  logic        bit_push;
  logic        log_push;

  assign head_unit = rob_q[head_q[RobIdxWidth-1:0]];
  assign old_entry = map_entry_t'(rdata_q[head_q[RobIdxWidth-1:0]]);
  assign head_ok   = ok_q[head_q[RobIdxWidth-1:0]];

  // Work out the effects of the head unit from the entry it replaced
  always_comb begin
    applied = head_unit.mapped && ((head_unit.op != UpdReloc) || head_ok);
    unchanged = (old_entry == head_unit.new_entry);
    has_record = applied && (head_unit.op != UpdReplay) &&
                 ((head_unit.op != UpdTrim) || (old_entry != '0));

    cnt_effect.inc = applied && !unchanged && head_unit.new_entry.valid;
    cnt_effect.inc_sb = head_unit.new_entry.ppa.block;
    cnt_effect.dec = applied && !unchanged && old_entry.valid;
    cnt_effect.dec_sb = old_entry.ppa.block;

    bit_effect.set = cnt_effect.inc;
    bit_effect.set_ppa = head_unit.new_entry.ppa;
    bit_effect.clr = cnt_effect.dec;
    bit_effect.clr_ppa = old_entry.ppa;

    // A replayed record takes its effects from its own locations, each filtered by its item's
    // J, because the map segment may have been taken at another J than the count or bitmap.
    if (head_unit.op == UpdReplay) begin
      cnt_effect.inc = head_unit.apply.new_cnt && head_unit.new_entry.valid;
      cnt_effect.dec = head_unit.apply.old_cnt && head_unit.old_loc.valid;
      cnt_effect.dec_sb = head_unit.old_loc.ppa.block;
      bit_effect.set = head_unit.apply.new_bit && head_unit.new_entry.valid;
      bit_effect.clr = head_unit.apply.old_bit && head_unit.old_loc.valid;
      bit_effect.clr_ppa = head_unit.old_loc.ppa;
    end

    log_effect.has_record = has_record;
    log_effect.record = '0;
    unique case (head_unit.op)
      UpdReloc: log_effect.record.typ = head_unit.new_entry.lost ? JrLost : JrReloc;
      UpdTrim:  log_effect.record.typ = JrTrim;
      default:  log_effect.record.typ = JrHost;
    endcase
    log_effect.record.map_idx       = head_unit.map_idx;
    log_effect.record.old_loc.valid = old_entry.valid;
    log_effect.record.old_loc.ppa   = old_entry.ppa;
    log_effect.record.new_loc.valid = head_unit.new_entry.valid;
    log_effect.record.new_loc.ppa   = head_unit.new_entry.ppa;
    log_effect.has_done             = head_unit.last;
    log_effect.done.op              = head_unit.op;
    log_effect.done.src             = head_unit.src;
    log_effect.done.tag             = head_unit.tag;
    log_effect.done.ok              = (head_unit.op == UpdReloc) ? head_ok : head_unit.supported;
  end

  // Commit only when every effect queue has room
  assign commit   = !rob_empty && arrived_q[head_q[RobIdxWidth-1:0]] &&
                    !cnt_full && !bit_full && !log_full;
  assign cnt_push = commit && (cnt_effect.inc || cnt_effect.dec);
  assign bit_push = commit && (bit_effect.set || bit_effect.clr);
  assign log_push = commit && (log_effect.has_record || log_effect.has_done);

  // A unit that left no record hands its credit back
  assign credit_back = commit && head_unit.mapped && (head_unit.op != UpdReplay) && !has_record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditWidth'(space_grant_i) + CreditWidth'(credit_back) -
                  CreditWidth'(issue_map && needs_space);
    end
  end

  // ---------------------------------------------------------------------------
  // Count updates, increment before decrement
  // ---------------------------------------------------------------------------

  cnt_effect_t                        cnt_head;
  logic                               cnt_empty;
  logic        [EffectCountWidth-1:0] cnt_count;
  logic                               cnt_phase_q;
  logic                               cnt_is_inc;
  logic                               cnt_pop;

  mw_fifo #(
      .T    (cnt_effect_t),
      .Depth(EffectDepth)
  ) u_cnt_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cnt_push),
      .data_i (cnt_effect),
      .pop_i  (cnt_pop),
      .data_o (cnt_head),
      .empty_o(cnt_empty),
      .full_o (cnt_full),
      .count_o(cnt_count)
  );

  assign cnt_is_inc  = cnt_head.inc && !cnt_phase_q;
  assign cnt_valid_o = !cnt_empty;
  assign cnt_o.sb    = cnt_is_inc ? cnt_head.inc_sb : cnt_head.dec_sb;
  assign cnt_o.inc   = cnt_is_inc;
  assign cnt_pop     = cnt_valid_o && cnt_ready_i && !(cnt_is_inc && cnt_head.dec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_phase_q <= 1'b0;
    end else if (cnt_valid_o && cnt_ready_i) begin
      cnt_phase_q <= !cnt_pop;
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap updates, set before clear
  // ---------------------------------------------------------------------------

  mw_fifo #(
      .T    (bit_effect_t),
      .Depth(EffectDepth)
  ) u_bit_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (bit_push),
      .data_i (bit_effect),
      .pop_i  (bit_pop),
      .data_o (bit_head),
      .empty_o(bit_empty),
      .full_o (bit_full),
      .count_o(bit_count)
  );

  // ---------------------------------------------------------------------------
  // Journal records and completions
  // ---------------------------------------------------------------------------

  log_entry_t                     log_head;
  logic                           log_empty;
  logic                           log_pop;
  logic       [LogCountWidth-1:0] log_count;
  logic                           appended;
  upd_done_t                      done_q;
  logic                           done_valid_q;

  mw_fifo #(
      .T    (log_entry_t),
      .Depth(LogDepth)
  ) u_log_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (log_push),
      .data_i (log_effect),
      .pop_i  (log_pop),
      .data_o (log_head),
      .empty_o(log_empty),
      .full_o (log_full),
      .count_o(log_count)
  );

  assign jrec_o       = log_head.record;
  assign jrec_valid_o = !log_empty && log_head.has_record;
  assign appended     = jrec_valid_o && jrec_ready_i;
  assign log_pop      = appended || (!log_empty && !log_head.has_record);

  // Answer after the record is appended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= log_pop && log_head.has_done;
      if (log_pop && log_head.has_done) begin
        done_q <= log_head.done;
      end
    end
  end

  assign done_o       = done_q;
  assign done_valid_o = done_valid_q;

  // ---------------------------------------------------------------------------
  // Updates issued but not yet in the journal
  // ---------------------------------------------------------------------------

  // A checkpoint taken now would have to account for exactly these updates.
  logic [UnloggedWidth-1:0] unlogged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlogged_q <= '0;
    end else begin
      unlogged_q <= unlogged_q + UnloggedWidth'(issue_map)
                    - UnloggedWidth'(commit && head_unit.mapped && !has_record)
                    - UnloggedWidth'(appended);
    end
  end

  // Nothing issued is still waiting for an answer or an effect
  assign idle_o = rob_empty && !out_valid_q && cnt_empty && bit_empty && log_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [  RobIdxWidth:0] rob_used;
  logic [RobIdxWidth-1:0] rsp_offset;

  assign rob_used   = tail_q - head_q;
  assign rsp_offset = mapc_rsp_i.id[RobIdxWidth-1:0] - head_q[RobIdxWidth-1:0];

`ifndef SYNTHESIS
  function automatic int unsigned unlogged_recount();
    int unsigned total;
    total = 0;
    for (int unsigned i = 0; i < RobDepth; i++) begin
      logic [RobIdxWidth-1:0] slot;
      slot = head_q[RobIdxWidth-1:0] + RobIdxWidth'(i);
      if ((int'(rob_used) > int'(i)) && rob_q[slot].mapped) begin
        total++;
      end
    end
    return total + log_records();
  endfunction

  function automatic int unsigned log_records();
    int unsigned total;
    total = 0;
    for (int unsigned i = 0; i < LogDepth; i++) begin
      if ((i < int'(log_count)) &&
          u_log_fifo.mem_q[(int'(u_log_fifo.read_ptr_q) + i) % LogDepth].has_record) begin
        total++;
      end
    end
    return total;
  endfunction
`endif

  `MW_ASSERT_HANDSHAKE(a_mapc_handshake, mapc_valid_o, mapc_ready_i, mapc_req_o)
  `MW_ASSERT_HANDSHAKE(a_cnt_handshake, cnt_valid_o, cnt_ready_i, cnt_o)
  `MW_ASSERT_HANDSHAKE(a_jrec_handshake, jrec_valid_o, jrec_ready_i, jrec_o)
  `MW_ASSERT_KNOWN(a_done_known, done_valid_o)
  `MW_ASSERT_KNOWN(a_mapc_valid_known, mapc_valid_o)
  `MW_ASSERT_KNOWN(a_cnt_valid_known, cnt_valid_o)
  `MW_ASSERT_KNOWN(a_jrec_valid_known, jrec_valid_o)
  `MW_ASSERT(a_rob_bound, rob_used <= (RobIdxWidth + 1)'(RobDepth))
  `MW_ASSERT(
      a_rsp_allocated,
      (mapc_rsp_valid_i && !mapc_rsp_i.id[BitmapIdBit]) |-> (!arrived_q[mapc_rsp_i.id[RobIdxWidth-1:0]] && ({1'b0, rsp_offset} < rob_used)))
  `MW_ASSERT(a_nothing_after_stop, stopped_q |-> !issue)
  `MW_ASSERT(a_credit_bound, credit_q <= CreditWidth'(JrnlCreditMax))
  `MW_ASSERT(a_record_reserved, (issue_map && needs_space) |-> (credit_q != '0))
  `MW_ASSERT(a_unlogged_bound, unlogged_q <= UnloggedWidth'(UnloggedMax))
  `MW_ASSERT(a_unlogged_exact, int'(unlogged_q) == unlogged_recount())
  `MW_ASSERT(a_done_after_append,
             (log_pop && log_head.has_done && log_head.has_record) |-> appended)
  `MW_ASSERT(a_lost_from_reloc, (issue && front_q[pick].lost) |-> (front_q[pick].op == UpdReloc))
  `MW_ASSERT(a_replay_from_jrnl,
             (issue && (front_q[pick].op == UpdReplay)) |-> (pick == SrcIdxWidth'(UpdSrcJrnl)))
  `MW_ASSERT(a_replay_no_record, (commit && (head_unit.op == UpdReplay)) |-> !has_record)
  `MW_COVER(c_reloc_mismatch, commit && head_unit.op == UpdReloc && !head_ok)
  `MW_COVER(c_lost_commit,
            commit && applied && head_unit.new_entry.lost && (head_unit.op == UpdReloc))
  `MW_COVER(c_trim_unmapped, commit && head_unit.op == UpdTrim && old_entry == '0)
  `MW_COVER(
      c_replay_split,
      commit && (head_unit.op == UpdReplay) && !head_unit.mapped && (cnt_effect.inc || cnt_effect.dec))
  `MW_COVER(c_rob_full, rob_full && pick_valid)
  `MW_COVER(c_cnt_queue_full, cnt_count == EffectCountWidth'(EffectDepth))
  `MW_COVER(c_bit_queue_full, bit_count == EffectCountWidth'(EffectDepth))

endmodule
