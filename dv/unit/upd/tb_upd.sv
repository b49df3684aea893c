// Map update pipeline testbench

module tb_upd;
  import mw_pkg::*;

  localparam int unsigned NumIndexes = 512;
  localparam int unsigned IndexBase = 32'h0000_1238;
  localparam int unsigned NumSbs = 8;
  localparam logic [39:0] MapBase = 40'h01_0000_0000;
  localparam logic [39:0] BitmapBase = 40'h02_0000_0000;
  localparam int unsigned TargetCycles = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  cfg_t                          cfg;
  logic                          stop;
  upd_req_t  [NumUpdSources-1:0] req;
  logic      [NumUpdSources-1:0] req_valid;
  logic      [NumUpdSources-1:0] req_ready;
  upd_done_t                     done;
  logic                          done_valid;
  mapc_req_t                     mapc_req;
  logic                          mapc_valid;
  logic                          hold = 1'b0;
  logic                          idle;
  logic                          mapc_ready;
  mapc_rsp_t                     mapc_rsp;
  logic                          mapc_rsp_valid;
  cnt_upd_t                      cnt;
  logic                          cnt_valid;
  logic                          cnt_ready;
  jrec_t                         jrec;
  logic                          jrec_valid;
  logic                          jrec_ready;
  logic                          space_grant;

  mw_upd dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .stop_i           (stop),
    .hold_i           (hold),
    .idle_o           (idle),
    .req_i            (req),
    .req_valid_i      (req_valid),
    .req_ready_o      (req_ready),
    .done_o           (done),
    .done_valid_o     (done_valid),
    .mapc_req_o       (mapc_req),
    .mapc_valid_o     (mapc_valid),
    .mapc_ready_i     (mapc_ready),
    .mapc_rsp_i       (mapc_rsp),
    .mapc_rsp_valid_i (mapc_rsp_valid),
    .cnt_o            (cnt),
    .cnt_valid_o      (cnt_valid),
    .cnt_ready_i      (cnt_ready),
    .jrec_o           (jrec),
    .jrec_valid_o     (jrec_valid),
    .jrec_ready_i     (jrec_ready),
    .space_grant_i    (space_grant)
  );

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------

  bit          perf_latency = 0;
  int unsigned mapc_ready_pct = 70;
  int unsigned cnt_ready_pct = 70;
  int unsigned jrec_ready_pct = 60;
  int unsigned grant_pct = 50;
  bit          grant_hold = 1'b0;
  int unsigned gen_pct [NumUpdSources] = '{60, 10, 10, 10};
  int unsigned budget [NumUpdSources] = '{0, 0, 0, 0};
  int unsigned reloc_pct = 30;
  int unsigned trim_max = 32;
  longint      cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  logic [SbWidth-1:0] sb_list [NumSbs] = '{11'd0, 11'd3, 11'd100, 11'd511, 11'd512, 11'd1024,
                                           11'd2046, 11'd2047};
  int unsigned        sb_next_low [NumSbs];

  map_entry_t  model_map [NumIndexes];
  map_entry_t  prior_map [NumIndexes];
  map_entry_t  snapshot_map [NumIndexes];
  int          model_cnt [logic [SbWidth-1:0]];
  int          sink_cnt [logic [SbWidth-1:0]];
  bit          ppa_seen [ppa_t];
  int unsigned owner_src [NumIndexes];
  int unsigned owner_cnt [NumIndexes];

  typedef struct {
    upd_op_e     op;
    logic [7:0]  tag;
    logic        ok;
    int unsigned nrec;
    int unsigned seen;
    int unsigned first;
    int unsigned count;
  } op_t;

  op_t         pending_ops [NumUpdSources][$];
  jrec_t       expected_rec [NumUpdSources][$];
  jrec_t       observed_rec [$];
  logic [7:0]  next_tag [NumUpdSources];
  int unsigned dones_seen = 0;
  int unsigned records_seen = 0;
  int unsigned mismatches_seen = 0;
  int unsigned empty_trims_seen = 0;
  int unsigned lost_seen = 0;
  int unsigned lost_failed_seen = 0;
  localparam map_entry_t LostEntry = '{valid: 1'b0, lost: 1'b1, ppa: '0};

  function automatic ppa_t fresh_ppa();
    int unsigned k;
    ppa_t ppa;
    k = $urandom_range(0, NumSbs - 1);
    ppa = ppa_t'({sb_list[k], 19'(sb_next_low[k])});
    sb_next_low[k] = sb_next_low[k] + 1;
    ppa_seen[ppa] = 1'b1;
    return ppa;
  endfunction

  function automatic logic [39:0] map_addr(int unsigned idx);
    return MapBase + 40'(4 * (IndexBase + idx));
  endfunction

  function automatic logic [39:0] bit_addr(ppa_t ppa);
    return BitmapBase + 40'({ppa[PpaWidth-1:5], 2'b00});
  endfunction

  // Apply one unit to the model map and its counts
  function automatic void model_apply(int unsigned idx, map_entry_t entry);
    map_entry_t old;
    old = model_map[idx];
    if (old != entry) begin
      if (entry.valid) model_cnt[entry.ppa.block] = model_cnt[entry.ppa.block] + 1;
      if (old.valid) model_cnt[old.ppa.block] = model_cnt[old.ppa.block] - 1;
    end
    prior_map[idx] = old;
    model_map[idx] = entry;
  endfunction

  function automatic jrec_t make_rec(jr_type_e typ, int unsigned idx, map_entry_t old,
                                     map_entry_t entry);
    jrec_t rec;
    rec = '0;
    rec.typ = typ;
    rec.map_idx = MapIdxWidth'(IndexBase + idx);
    rec.old_loc = '{valid: old.valid, ppa: old.ppa};
    rec.new_loc = '{valid: entry.valid, ppa: entry.ppa};
    return rec;
  endfunction

  function automatic bit index_free(int unsigned s, int unsigned idx);
    return (owner_cnt[idx] == 0) || (owner_src[idx] == s);
  endfunction

  function automatic void claim(int unsigned s, int unsigned first, int unsigned count);
    for (int unsigned i = first; i < first + count; i++) begin
      owner_src[i] = s;
      owner_cnt[i] = owner_cnt[i] + 1;
    end
  endfunction

  // Build the next request of a source and predict its outcome
  function automatic bit make_req(int unsigned s, output upd_req_t r);
    op_t op;
    int unsigned idx;
    bit found;
    r = '0;
    op = '{op: UpdHost, tag: next_tag[s], ok: 1'b1, nrec: 0, seen: 0, first: 0, count: 0};
    r.tag = next_tag[s];
    found = 1'b0;
    for (int t = 0; t < 8 && !found; t++) begin
      idx = $urandom_range(0, NumIndexes - 1);
      found = index_free(s, idx);
    end
    if (s == UpdSrcAlloc) begin
      map_entry_t old;
      map_entry_t entry;
      if (!found) return 1'b0;
      old = model_map[idx];
      entry = '{valid: 1'b1, lost: 1'b0, ppa: fresh_ppa()};
      r.map_idx = MapIdxWidth'(IndexBase + idx);
      r.new_ppa = entry.ppa;
      op.first = idx;
      op.count = 1;
      if ($urandom_range(0, 99) < reloc_pct) begin
        int unsigned pick;
        op.op = UpdReloc;
        r.op = UpdReloc;
        pick = $urandom_range(0, 3);
        if (pick < 2) r.expected = old;
        else if (pick == 2) r.expected = prior_map[idx];
        else r.expected = '{valid: 1'b1, lost: 1'b0, ppa: ppa_t'($urandom)};
        op.ok = (r.expected == old);
        if (op.ok) begin
          expected_rec[s].push_back(make_rec(JrReloc, idx, old, entry));
          op.nrec = 1;
          model_apply(idx, entry);
        end else begin
          mismatches_seen++;
        end
      end else begin
        op.op = UpdHost;
        r.op = UpdHost;
        expected_rec[s].push_back(make_rec(JrHost, idx, old, entry));
        op.nrec = 1;
        model_apply(idx, entry);
      end
    end else if (s == UpdSrcCmd) begin
      int unsigned count;
      int unsigned first;
      op.op = UpdTrim;
      r.op = UpdTrim;
      count = ($urandom_range(0, 19) == 0) ? 0 : $urandom_range(1, trim_max);
      first = $urandom_range(0, NumIndexes - count);
      for (int unsigned i = first; i < first + count; i++) begin
        if (!index_free(s, i)) return 1'b0;
      end
      if (count == 0) empty_trims_seen++;
      r.map_idx = MapIdxWidth'(IndexBase + first);
      r.count = UnitCountWidth'(count);
      op.first = first;
      op.count = count;
      for (int unsigned i = first; i < first + count; i++) begin
        if (model_map[i] != '0) begin
          expected_rec[s].push_back(make_rec(JrTrim, i, model_map[i], '0));
          op.nrec++;
        end
        model_apply(i, '0);
      end
    end else if (s == UpdSrcGc) begin
      map_entry_t old;
      int unsigned pick;
      if (!found) return 1'b0;
      old = model_map[idx];
      op.op = UpdReloc;
      r.op = UpdReloc;
      r.lost = 1'b1;
      r.map_idx = MapIdxWidth'(IndexBase + idx);
      r.new_ppa = ppa_t'($urandom);
      op.first = idx;
      op.count = 1;
      pick = $urandom_range(0, 3);
      if (pick < 3) r.expected = old;
      else r.expected = '{valid: 1'b1, lost: 1'b0, ppa: ppa_t'($urandom)};
      op.ok = (r.expected == old);
      if (op.ok) begin
        expected_rec[s].push_back(make_rec(JrLost, idx, old, LostEntry));
        op.nrec = 1;
        model_apply(idx, LostEntry);
        lost_seen++;
      end else begin
        lost_failed_seen++;
      end
    end else begin
      int unsigned pick;
      map_entry_t entry;
      op.op = UpdReplay;
      r.op = UpdReplay;
      if (!found) return 1'b0;
      pick = $urandom_range(0, 10);
      r.record.map_idx = MapIdxWidth'(IndexBase + idx);
      r.record.old_loc = '{valid: model_map[idx].valid, ppa: model_map[idx].ppa};
      r.apply = '1;
      entry = '0;
      if (pick < 4) begin
        r.record.typ = JrHost;
        entry = '{valid: 1'b1, lost: 1'b0, ppa: fresh_ppa()};
      end else if (pick < 5) begin
        r.record.typ = JrReloc;
        entry = '{valid: 1'b1, lost: 1'b0, ppa: fresh_ppa()};
      end else if (pick < 8) begin
        r.record.typ = JrTrim;
      end else if (pick == 10) begin
        r.record.typ = JrLost;
        entry = LostEntry;
      end else begin
        r.record.typ = (pick == 8) ? JrSbOpen : JrPad;
      end
      r.record.new_loc = '{valid: entry.valid, ppa: entry.ppa};
      if (pick < 8 || pick == 10) begin
        op.first = idx;
        op.count = 1;
        model_apply(idx, entry);
      end else begin
        op.ok = 1'b0;
      end
    end
    claim(s, op.first, op.count);
    pending_ops[s].push_back(op);
    next_tag[s] = next_tag[s] + 1;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Request drivers
  // ---------------------------------------------------------------------------

  upd_req_t    directed_q [NumUpdSources][$];
  bit          drive_on = 1'b0;
  longint      first_accept = -1;
  int unsigned accepted = 0;

  for (genvar s = 0; s < NumUpdSources; s++) begin : g_drv
    always @(posedge clk) begin
      if (!rst_n || !drive_on) begin
        req_valid[s] <= 1'b0;
      end else if (!req_valid[s] || req_ready[s]) begin
        upd_req_t r;
        if (req_valid[s]) begin
          accepted++;
          if (first_accept < 0) first_accept = cycle;
        end
        req_valid[s] <= 1'b0;
        if (directed_q[s].size() != 0) begin
          req[s] <= directed_q[s].pop_front();
          req_valid[s] <= 1'b1;
        end else if (budget[s] > 0 && $urandom_range(0, 99) < gen_pct[s]) begin
          if (make_req(s, r)) begin
            req[s] <= r;
            req_valid[s] <= 1'b1;
            budget[s] = budget[s] - 1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Map cache responder: random latency, per-line order
  // ---------------------------------------------------------------------------

  logic [31:0] dram [logic [39:0]];

  typedef struct {
    longint    due;
    longint    seq;
    mapc_req_t req;
  } pend_t;

  pend_t  pend [$];
  longint line_due [logic [34:0]];
  longint req_seq = 0;
  longint stop_cycle = -1;
  int unsigned map_ops = 0;
  int unsigned bit_ops = 0;
  bit     mapc_prev_wait = 1'b0;
  int unsigned map_latency_q [$];
  logic [39:0] cas_watch_addr = '1;
  bit     cas_watch_seen = 1'b0;
  bit     bit_strict = 1'b1;

  function automatic logic [31:0] dram_rd(logic [39:0] addr);
    return dram.exists(addr) ? dram[addr] : 32'h0;
  endfunction

  function automatic int unsigned pick_latency();
    if (perf_latency) begin
      return ($urandom_range(0, 9) == 0) ? $urandom_range(40, 100) : 3;
    end
    return $urandom_range(3, 100);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pend.delete();
      line_due.delete();
      mapc_rsp_valid <= 1'b0;
      mapc_ready <= 1'b0;
      mapc_prev_wait = 1'b0;
    end else begin
      int best;

      // Accept one request
      if (mapc_valid && mapc_ready) begin
        longint due;
        logic [34:0] line;
        if (mapc_req.op == MapcCas && mapc_req.addr == cas_watch_addr) cas_watch_seen = 1'b1;
        if (mapc_req.addr[1:0] != 2'b00) $fatal(1, "unaligned map cache address");
        if (!mapc_req.id[MapcIdWidth-1]) begin
          logic [39:0] offset;
          offset = mapc_req.addr - map_addr(0);
          if (offset >= 40'(4 * NumIndexes)) $fatal(1, "map operation outside the map: %h", mapc_req.addr);
          if (mapc_req.op != MapcWrite && mapc_req.op != MapcCas) $fatal(1, "bad map operation");
          map_ops++;
        end else begin
          if (mapc_req.op != MapcSetBit && mapc_req.op != MapcClrBit) $fatal(1, "bad bitmap operation");
          if (mapc_req.addr < BitmapBase) $fatal(1, "bitmap operation outside the bitmap");
          bit_ops++;
        end
        line = mapc_req.addr[39:5];
        if (!mapc_req.id[MapcIdWidth-1] && map_latency_q.size() != 0) begin
          due = cycle + longint'(map_latency_q.pop_front()) - 1;
        end else begin
          due = cycle + longint'(pick_latency()) - 1;
        end
        if (line_due.exists(line) && line_due[line] > due) due = line_due[line];
        line_due[line] = due;
        pend.push_back('{due: due, seq: req_seq, req: mapc_req});
        req_seq++;
      end

      // Catch a map operation that starts after the stop took effect
      if (mapc_valid && !mapc_req.id[MapcIdWidth-1] && !mapc_prev_wait && stop_cycle >= 0 &&
          cycle > stop_cycle + 1) begin
        $fatal(1, "map operation started after stop");
      end
      mapc_prev_wait = mapc_valid && !mapc_ready && !mapc_req.id[MapcIdWidth-1];

      // Perform and answer the oldest due request
      best = -1;
      foreach (pend[i]) begin
        if (pend[i].due <= cycle) begin
          if (best < 0 || pend[i].due < pend[best].due ||
              (pend[i].due == pend[best].due && pend[i].seq < pend[best].seq)) begin
            best = i;
          end
        end
      end
      if (best >= 0) begin
        mapc_req_t r;
        logic [31:0] old;
        mapc_rsp_t rsp;
        r = pend[best].req;
        old = dram_rd(r.addr);
        rsp.id = r.id;
        rsp.rdata = old;
        rsp.ok = 1'b1;
        unique case (r.op)
          MapcWrite: dram[r.addr] = r.wdata;
          MapcCas: begin
            rsp.ok = (old == r.expected);
            if (rsp.ok) dram[r.addr] = r.wdata;
          end
          // A fresh location is never set twice and a live one is never cleared twice
          MapcSetBit: begin
            if (bit_strict && old[r.wdata[4:0]]) $fatal(1, "bitmap bit %h.%0d set twice", r.addr, r.wdata[4:0]);
            dram[r.addr] = old | (32'h1 << r.wdata[4:0]);
          end
          MapcClrBit: begin
            if (bit_strict && !old[r.wdata[4:0]]) $fatal(1, "bitmap bit %h.%0d cleared twice", r.addr, r.wdata[4:0]);
            dram[r.addr] = old & ~(32'h1 << r.wdata[4:0]);
          end
          default: $fatal(1, "unexpected map cache operation");
        endcase
        pend.delete(best);
        mapc_rsp <= rsp;
        mapc_rsp_valid <= 1'b1;
      end else begin
        mapc_rsp_valid <= 1'b0;
      end
      mapc_ready <= ($urandom_range(0, 99) < mapc_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Count and journal sinks, completion monitor
  // ---------------------------------------------------------------------------

  longint last_done = 0;
  bit     jrec_hold = 1'b0;
  bit     chain_on = 1'b0;
  map_entry_t chain_map [NumIndexes];
  int unsigned chain_checked = 0;

  // Journal space: credits granted and not yet used by a record
  int unsigned granted = 0;
  int unsigned appended = 0;
  int unsigned grant_limit = JrnlCreditMax;

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_ready <= 1'b0;
      jrec_ready <= 1'b0;
      space_grant <= 1'b0;
      granted = 0;
      appended = 0;
    end else begin
      // Every record must have been paid for by a credit
      if (space_grant) granted++;
      if (jrec_valid && jrec_ready) begin
        appended++;
        if (appended > granted) $fatal(1, "record %0d appended with only %0d credits granted", appended, granted);
      end
      space_grant <= !grant_hold && (granted - appended + 32'(space_grant) < grant_limit) &&
                     ($urandom_range(0, 99) < grant_pct);

      // Apply count updates
      if (cnt_valid && cnt_ready) begin
        if (!sink_cnt.exists(cnt.sb)) $fatal(1, "count update for unknown superblock %0d", cnt.sb);
        if (cnt.inc) begin
          sink_cnt[cnt.sb] = sink_cnt[cnt.sb] + 1;
        end else begin
          if (sink_cnt[cnt.sb] == 0) $fatal(1, "count of superblock %0d underflows", cnt.sb);
          sink_cnt[cnt.sb] = sink_cnt[cnt.sb] - 1;
        end
      end

      // Match journal records per source
      if (jrec_valid && jrec_ready) begin
        int unsigned s;
        jrec_t exp_rec;
        bit owned;
        s = (jrec.typ == JrTrim) ? UpdSrcCmd : (jrec.typ == JrLost) ? UpdSrcGc : UpdSrcAlloc;
        if (jrec.typ != JrTrim && jrec.typ != JrHost && jrec.typ != JrReloc && jrec.typ != JrLost) begin
          $fatal(1, "unexpected record type %0d", jrec.typ);
        end
        if (jrec.seq != '0) $fatal(1, "record sequence not left to the journal");
        if (expected_rec[s].size() == 0) $fatal(1, "unexpected record %p", jrec);
        exp_rec = expected_rec[s].pop_front();
        if (jrec != exp_rec) $fatal(1, "record mismatch\n got typ %0d idx %0d old %h new %h\n exp typ %0d idx %0d old %h new %h", jrec.typ, jrec.map_idx - IndexBase, jrec.old_loc, jrec.new_loc, exp_rec.typ, exp_rec.map_idx - IndexBase, exp_rec.old_loc, exp_rec.new_loc);
        owned = 1'b0;
        foreach (pending_ops[s][k]) begin
          if (!owned && pending_ops[s][k].seen < pending_ops[s][k].nrec) begin
            pending_ops[s][k].seen++;
            owned = 1'b1;
          end
        end
        if (!owned) $fatal(1, "record without an operation");
        if (chain_on) begin
          int unsigned idx;
          jr_loc_t had;
          idx = jrec.map_idx - IndexBase;
          had = '{valid: chain_map[idx].valid, ppa: chain_map[idx].ppa};
          if (jrec.old_loc != had) begin
            $fatal(1, "index %0d: record %p does not follow the record before it", idx, jrec);
          end
          chain_map[idx] = jrec.new_loc.valid ? '{valid: 1'b1, lost: 1'b0, ppa: jrec.new_loc.ppa} :
                           (jrec.typ == JrLost) ? LostEntry : '0;
          chain_checked++;
        end
        observed_rec.push_back(jrec);
        records_seen++;
      end

      // Match completions per source
      if (done_valid) begin
        int unsigned s;
        op_t op;
        s = done.src;
        if (pending_ops[s].size() == 0) $fatal(1, "unexpected done %p", done);
        op = pending_ops[s].pop_front();
        if (done.op != op.op || done.tag != op.tag || done.ok != op.ok) begin
          $fatal(1, "done mismatch: got op %0d tag %0d ok %0d, expected op %0d tag %0d ok %0d",
                 done.op, done.tag, done.ok, op.op, op.tag, op.ok);
        end
        if (op.seen != op.nrec) $fatal(1, "done before its %0d records (%0d seen)", op.nrec, op.seen);
        for (int unsigned i = op.first; i < op.first + op.count; i++) begin
          owner_cnt[i] = owner_cnt[i] - 1;
        end
        dones_seen++;
        last_done = cycle;
      end

      cnt_ready <= ($urandom_range(0, 99) < cnt_ready_pct);
      jrec_ready <= !jrec_hold && ($urandom_range(0, 99) < jrec_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function automatic map_entry_t dram_entry(int unsigned idx);
    return map_entry_t'(dram_rd(map_addr(idx)));
  endfunction

  function automatic bit dram_bit(ppa_t ppa);
    logic [31:0] word;
    word = dram_rd(bit_addr(ppa));
    return word[ppa[4:0]];
  endfunction

  // Compare map, counts and bitmap of DRAM and sink against one map
  task automatic check_against(input map_entry_t expect_map [NumIndexes], input string label);
    int derived [logic [SbWidth-1:0]];
    bit mapped [ppa_t];
    foreach (sb_list[k]) derived[sb_list[k]] = 0;
    for (int unsigned i = 0; i < NumIndexes; i++) begin
      map_entry_t got;
      got = dram_entry(i);
      if (got != expect_map[i]) begin
        $fatal(1, "%s: map index %0d holds %h, expected %h", label, i, got, expect_map[i]);
      end
      if (got.valid) begin
        derived[got.ppa.block] = derived[got.ppa.block] + 1;
        mapped[got.ppa] = 1'b1;
      end
    end
    foreach (sb_list[k]) begin
      if (sink_cnt[sb_list[k]] != derived[sb_list[k]]) begin
        $fatal(1, "%s: superblock %0d count %0d, map holds %0d", label, sb_list[k],
               sink_cnt[sb_list[k]], derived[sb_list[k]]);
      end
    end
    foreach (ppa_seen[p]) begin
      if (dram_bit(p) != mapped.exists(p)) begin
        $fatal(1, "%s: bitmap bit of %h is %0d", label, p, dram_bit(p));
      end
    end
    $display("[%0t] %s: map, counts and bitmap agree (%0d records, %0d done)", $time, label,
             records_seen, dones_seen);
  endtask

  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (mapc_valid || cnt_valid || jrec_valid || pend.size() != 0 || |req_valid) quiet = 0;
      else quiet++;
    end
  endtask

  task automatic wait_sources_done(input longint limit);
    longint start;
    start = cycle;
    while (budget[0] + budget[1] + budget[2] + budget[3] != 0 || pending_ops[0].size() != 0 ||
           pending_ops[1].size() != 0 || pending_ops[2].size() != 0 ||
           pending_ops[3].size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $fatal(1, "stalled: %0d %0d %0d %0d operations open", pending_ops[0].size(),
               pending_ops[1].size(), pending_ops[2].size(), pending_ops[3].size());
      end
    end
  endtask

  // Take the DRAM state as the new reference, as a mount would
  task automatic resync();
    bit mapped [ppa_t];
    foreach (sb_list[k]) begin
      model_cnt[sb_list[k]] = 0;
    end
    for (int unsigned i = 0; i < NumIndexes; i++) begin
      model_map[i] = dram_entry(i);
      prior_map[i] = model_map[i];
      owner_cnt[i] = 0;
      if (model_map[i].valid) begin
        model_cnt[model_map[i].ppa.block] = model_cnt[model_map[i].ppa.block] + 1;
        mapped[model_map[i].ppa] = 1'b1;
      end
    end
    foreach (sb_list[k]) sink_cnt[sb_list[k]] = model_cnt[sb_list[k]];
    foreach (ppa_seen[p]) begin
      logic [31:0] word;
      word = dram_rd(bit_addr(p));
      word[p[4:0]] = mapped.exists(p);
      dram[bit_addr(p)] = word;
    end
    for (int s = 0; s < NumUpdSources; s++) begin
      pending_ops[s].delete();
      expected_rec[s].delete();
    end
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed updates with the model kept in step
  // ---------------------------------------------------------------------------

  function automatic void directed_push(int unsigned s, upd_req_t r, op_t op);
    r.tag = next_tag[s];
    op.tag = next_tag[s];
    claim(s, op.first, op.count);
    pending_ops[s].push_back(op);
    next_tag[s] = next_tag[s] + 1;
    directed_q[s].push_back(r);
  endfunction

  function automatic map_entry_t directed_host(int unsigned idx);
    upd_req_t r;
    op_t op;
    map_entry_t entry;
    r = '0;
    entry = '{valid: 1'b1, lost: 1'b0, ppa: fresh_ppa()};
    r.op = UpdHost;
    r.map_idx = MapIdxWidth'(IndexBase + idx);
    r.new_ppa = entry.ppa;
    op = '{op: UpdHost, tag: 0, ok: 1'b1, nrec: 1, seen: 0, first: idx, count: 1};
    expected_rec[UpdSrcAlloc].push_back(make_rec(JrHost, idx, model_map[idx], entry));
    model_apply(idx, entry);
    directed_push(UpdSrcAlloc, r, op);
    return entry;
  endfunction

  function automatic map_entry_t directed_reloc(int unsigned idx, map_entry_t expected);
    upd_req_t r;
    op_t op;
    map_entry_t entry;
    r = '0;
    entry = '{valid: 1'b1, lost: 1'b0, ppa: fresh_ppa()};
    r.op = UpdReloc;
    r.map_idx = MapIdxWidth'(IndexBase + idx);
    r.new_ppa = entry.ppa;
    r.expected = expected;
    op = '{op: UpdReloc, tag: 0, ok: (expected == model_map[idx]), nrec: 0, seen: 0, first: idx,
           count: 1};
    if (op.ok) begin
      expected_rec[UpdSrcAlloc].push_back(make_rec(JrReloc, idx, model_map[idx], entry));
      op.nrec = 1;
      model_apply(idx, entry);
    end
    directed_push(UpdSrcAlloc, r, op);
    return entry;
  endfunction

  function automatic void directed_trim(int unsigned first, int unsigned count);
    upd_req_t r;
    op_t op;
    r = '0;
    r.op = UpdTrim;
    r.map_idx = MapIdxWidth'(IndexBase + first);
    r.count = UnitCountWidth'(count);
    op = '{op: UpdTrim, tag: 0, ok: 1'b1, nrec: 0, seen: 0, first: first, count: count};
    for (int unsigned i = first; i < first + count; i++) begin
      if (model_map[i] != '0) begin
        expected_rec[UpdSrcCmd].push_back(make_rec(JrTrim, i, model_map[i], '0));
        op.nrec++;
      end
      model_apply(i, '0);
    end
    directed_push(UpdSrcCmd, r, op);
  endfunction

  // The TRIM must reach the cache behind the CAS, because the sources are not ordered
  task automatic wait_cas_issued();
    longint start;
    start = cycle;
    while (!cas_watch_seen) begin
      @(posedge clk);
      if (cycle - start > 5000) $fatal(1, "CAS of the directed RELOC never issued");
    end
  endtask

  task automatic start_chain();
    for (int unsigned i = 0; i < NumIndexes; i++) chain_map[i] = dram_entry(i);
    chain_checked = 0;
    chain_on = 1'b1;
  endtask

  // Two updates of one index back to back, the first one a slow miss in the cache
  task automatic case_order_per_index();
    int unsigned idx;
    map_entry_t entry;
    int unsigned records;
    start_chain();
    records = records_seen;
    for (int round = 0; round < 24; round++) begin
      idx = 7 + 19 * round;
      if (model_map[idx] == '0) void'(directed_host(idx));
      wait_sources_done(20000);
      map_latency_q = '{90 - round, 3};
      jrec_hold = (round % 3 == 1);
      unique case (round % 4)
        // RELOC whose CAS succeeds, then a TRIM from the command source
        0, 1: begin
          cas_watch_addr = map_addr(idx);
          cas_watch_seen = 1'b0;
          void'(directed_reloc(idx, model_map[idx]));
          wait_cas_issued();
          directed_trim(idx - (round % 2), 2);
        end
        // HOST, then a RELOC expecting the HOST's entry
        2: begin
          entry = directed_host(idx);
          void'(directed_reloc(idx, entry));
        end
        // RELOC, then a WRITE of the same index
        default: begin
          void'(directed_reloc(idx, model_map[idx]));
          void'(directed_host(idx));
        end
      endcase
      repeat (60) @(posedge clk);
      jrec_hold = 1'b0;
      wait_sources_done(20000);
    end
    map_latency_q.delete();
    wait_idle();
    chain_on = 1'b0;
    check_against(model_map, "order per index");
    $display("[%0t] directed: %0d records of back-to-back updates followed the map order per index",
             $time, records_seen - records);
  endtask

  // Journal sink not ready while updates are in flight
  task automatic case_journal_hold();
    int unsigned ahead;
    int unsigned ahead_max;
    int unsigned map_start;
    int unsigned rec_start;
    longint held_since;
    start_chain();
    ahead_max = 0;
    for (int round = 0; round < 3; round++) begin
      map_start = map_ops;
      rec_start = records_seen;
      jrec_hold = 1'b1;
      held_since = cycle;
      for (int k = 0; k < 40; k++) begin
        void'(directed_host(3 + (k * 5 + round) % 64));
      end
      directed_trim(100 + 16 * round, 12);
      for (int k = 0; k < 8; k++) begin
        void'(directed_reloc(3 + (k * 5 + round) % 64, model_map[3 + (k * 5 + round) % 64]));
      end
      while (cycle - held_since < 600) begin
        @(posedge clk);
        if (records_seen != rec_start) $fatal(1, "record appended while the sink was not ready");
        ahead = map_ops - map_start;
        if (ahead > ahead_max) ahead_max = ahead;
      end
      jrec_hold = 1'b0;
      wait_sources_done(20000);
    end
    wait_idle();
    chain_on = 1'b0;
    check_against(model_map, "journal hold");
    $display("[%0t] directed: journal sink held for 600 cycles three times, no deadlock, %0d map operations issued while held at most",
             $time, ahead_max);
  endtask

  // Journal space used up: map operations stop at the credits held, records still flow
  task automatic case_space_hold();
    int unsigned credits;
    int unsigned map_start;
    int unsigned rec_start;
    wait_idle();
    grant_hold = 1'b1;
    repeat (4) @(posedge clk);
    credits = granted - appended;
    map_start = map_ops;
    rec_start = records_seen;
    for (int k = 0; k < credits + 12; k++) void'(directed_host(200 + k));
    repeat (1500) @(posedge clk);
    if (map_ops - map_start != credits) begin
      $fatal(1, "%0d map operations issued with %0d credits held", map_ops - map_start, credits);
    end
    if (records_seen - rec_start != credits) begin
      $fatal(1, "%0d records appended with %0d credits held", records_seen - rec_start, credits);
    end
    $display("[%0t] directed: %0d credits held, %0d map operations and records, the rest waits",
             $time, credits, map_ops - map_start);

    // A TRIM of unmapped units leaves no record and gives its credits back
    grant_hold = 1'b0;
    directed_trim(400, 96);
    wait_sources_done(20000);
    wait_idle();
    grant_hold = 1'b1;
    repeat (4) @(posedge clk);
    credits = granted - appended;
    if (credits == 0) $fatal(1, "no credit left for the unmapped TRIM");
    rec_start = records_seen;
    directed_trim(400, 96);
    wait_sources_done(20000);
    wait_idle();
    if (granted - appended != credits) begin
      $fatal(1, "credits %0d after an unmapped TRIM, %0d before", granted - appended, credits);
    end
    grant_hold = 1'b0;
    check_against(model_map, "space hold");
    if (records_seen != rec_start) $fatal(1, "records for a TRIM of unmapped units");
    $display("[%0t] directed: a TRIM of 96 unmapped units ran on %0d credits and kept them", $time,
             credits);
  endtask


  // ---------------------------------------------------------------------------
  // Replay against items taken at different J
  // ---------------------------------------------------------------------------

  localparam int unsigned ReplayRecords = 600;

  typedef map_entry_t map_image_t [NumIndexes];

  int unsigned map_item_j [int unsigned];
  int unsigned map_item_end [int unsigned];
  int unsigned sbt_item_j [int unsigned];
  int unsigned bitmap_item_j [int unsigned];
  int unsigned bitmap_item_end [int unsigned];

  function automatic int unsigned map_item(int unsigned idx);
    return (IndexBase + idx) >> 10;
  endfunction

  function automatic int unsigned bitmap_item(ppa_t ppa);
    return 16 * int'(ppa.block) + int'(ppa.page >> 7);
  endfunction

  function automatic int unsigned sbt_item(logic [SbWidth-1:0] sb);
    return int'(sb) >> 8;
  endfunction

  // Spread fresh locations over every bitmap segment of a superblock
  function automatic ppa_t spread_ppa();
    ppa_t ppa;
    do begin
      ppa = ppa_t'($urandom);
      ppa.block = sb_list[$urandom_range(0, NumSbs - 1)];
    end while (ppa_seen.exists(ppa));
    ppa_seen[ppa] = 1'b1;
    return ppa;
  endfunction

  // Pick a J for an item the first time it is seen, and for map and bitmap
  // segments an end E up to 24 records later, because those are copied while
  // updates go on
  function automatic void pick_j(ref int unsigned item_j[int unsigned],
                                 ref int unsigned item_end[int unsigned], input int unsigned item,
                                 input bit copied_live);
    int unsigned j;
    if (item_j.exists(item)) return;
    j = $urandom_range(0, ReplayRecords - 40);
    if ($urandom_range(0, 7) == 0) j = ReplayRecords;
    item_j[item] = j;
    item_end[item] = copied_live ? ((j + 24 > ReplayRecords) ? ReplayRecords : j + $urandom_range(0, 24)) : j;
  endfunction

  function automatic int unsigned count_in(const ref map_image_t image, input logic [SbWidth-1:0] sb);
    int unsigned total;
    total = 0;
    foreach (image[i]) if (image[i].valid && image[i].ppa.block == sb) total++;
    return total;
  endfunction

  function automatic bit maps_ppa(const ref map_image_t image, input ppa_t ppa);
    foreach (image[i]) if (image[i].valid && image[i].ppa == ppa) return 1'b1;
    return 1'b0;
  endfunction

  task automatic case_replay_items();
    map_image_t  history [$];
    map_image_t  image;
    jrec_t       journal [$];
    int unsigned oldest;
    int unsigned unused_end [int unsigned];
    int unsigned applied_map;
    int unsigned skipped;
    wait_idle();
    map_item_j.delete();
    map_item_end.delete();
    sbt_item_j.delete();
    bitmap_item_j.delete();
    bitmap_item_end.delete();

    // Run a journal forward from the present map, keeping the map after every record
    image = model_map;
    history.push_back(image);
    for (int unsigned k = 1; k <= ReplayRecords; k++) begin
      jrec_t rec;
      int unsigned idx;
      int unsigned pick;
      map_entry_t entry;
      idx = $urandom_range(0, NumIndexes - 1);
      pick = $urandom_range(0, 19);
      rec = '0;
      rec.seq = JrnlSeqWidth'(k);
      rec.map_idx = MapIdxWidth'(IndexBase + idx);
      rec.old_loc = '{valid: image[idx].valid, ppa: image[idx].ppa};
      entry = '{valid: 1'b1, lost: 1'b0, ppa: '0};
      if (pick == 19) begin
        rec.typ = JrSbOpen;
        rec.map_idx = MapIdxWidth'(sb_list[$urandom_range(0, NumSbs - 1)]);
        rec.old_loc = '0;
      end else if (pick >= 16 && image[idx].valid) begin
        rec.typ = (pick == 16) ? JrLost : JrTrim;
        entry = (pick == 16) ? LostEntry : '0;
      end else if (pick >= 12 && image[idx].valid) begin
        rec.typ = JrReloc;
        entry.ppa = spread_ppa();
      end else begin
        rec.typ = JrHost;
        entry.ppa = spread_ppa();
      end
      if (rec.typ != JrSbOpen) begin
        rec.new_loc = '{valid: entry.valid, ppa: entry.ppa};
        image[idx] = entry;
      end
      journal.push_back(rec);
      history.push_back(image);
    end

    // Choose the items' J, then build the checkpoint image of every item
    for (int unsigned i = 0; i < NumIndexes; i++) pick_j(map_item_j, map_item_end, map_item(i), 1'b1);
    foreach (sb_list[k]) pick_j(sbt_item_j, unused_end, sbt_item(sb_list[k]), 1'b0);
    foreach (ppa_seen[p]) pick_j(bitmap_item_j, bitmap_item_end, bitmap_item(p), 1'b1);
    oldest = ReplayRecords;
    foreach (map_item_j[i]) if (map_item_j[i] < oldest) oldest = map_item_j[i];
    foreach (sbt_item_j[i]) if (sbt_item_j[i] < oldest) oldest = sbt_item_j[i];
    foreach (bitmap_item_j[i]) if (bitmap_item_j[i] < oldest) oldest = bitmap_item_j[i];

    for (int unsigned i = 0; i < NumIndexes; i++) begin
      dram[map_addr(i)] = history[map_item_end[map_item(i)]][i];
    end
    foreach (sb_list[k]) begin
      image = history[sbt_item_j[sbt_item(sb_list[k])]];
      sink_cnt[sb_list[k]] = count_in(image, sb_list[k]);
    end
    foreach (ppa_seen[p]) dram[bit_addr(p)] = '0;
    foreach (ppa_seen[p]) begin
      logic [31:0] word;
      image = history[bitmap_item_end[bitmap_item(p)]];
      word = dram_rd(bit_addr(p));
      word[p[4:0]] = maps_ppa(image, p);
      dram[bit_addr(p)] = word;
    end
    $display("[%0t] replay: %0d records, %0d map, %0d table and %0d bitmap items, oldest J %0d",
             $time, ReplayRecords, map_item_j.num(), sbt_item_j.num(), bitmap_item_j.num(), oldest);

    // Replay every record above the oldest J, each effect filtered by its own item
    bit_strict = 1'b0;
    applied_map = 0;
    skipped = 0;
    foreach (journal[k]) begin
      jrec_t rec;
      upd_req_t r;
      op_t op;
      int unsigned idx;
      int unsigned seq;
      rec = journal[k];
      seq = int'(rec.seq);
      if (seq <= oldest) continue;
      idx = rec.map_idx - IndexBase;
      r = '0;
      r.op = UpdReplay;
      r.record = rec;
      if (rec.typ != JrSbOpen) begin
        r.apply.map = seq > map_item_j[map_item(idx)];
        r.apply.old_cnt = rec.old_loc.valid && (seq > sbt_item_j[sbt_item(rec.old_loc.ppa.block)]);
        r.apply.new_cnt = rec.new_loc.valid && (seq > sbt_item_j[sbt_item(rec.new_loc.ppa.block)]);
        r.apply.old_bit = rec.old_loc.valid && (seq > bitmap_item_j[bitmap_item(rec.old_loc.ppa)]);
        r.apply.new_bit = rec.new_loc.valid && (seq > bitmap_item_j[bitmap_item(rec.new_loc.ppa)]);
        if (r.apply.map) applied_map++;
        else skipped++;
        op = '{op: UpdReplay, tag: 0, ok: 1'b1, nrec: 0, seen: 0, first: idx, count: 1};
      end else begin
        r.apply = '1;
        op = '{op: UpdReplay, tag: 0, ok: 1'b0, nrec: 0, seen: 0, first: 0, count: 0};
      end
      directed_push(UpdSrcJrnl, r, op);
    end
    wait_sources_done(400000);
    wait_idle();
    bit_strict = 1'b1;
    model_map = history[ReplayRecords];
    check_against(model_map, "replay");
    $display("[%0t] replay: %0d map writes, %0d records held back by their map item", $time,
             applied_map, skipped);
    resync();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    longint stop_at;
    void'($urandom(32'h5eed_0001));
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.map_base = MapBase;
    cfg.bitmap_base = BitmapBase;
    stop = 1'b0;
    req = '0;
    foreach (next_tag[s]) next_tag[s] = 8'(16 * s);

    // Fill the map, about 5% lost entries
    foreach (sb_list[k]) begin
      sb_next_low[k] = $urandom_range(0, 40);
      model_cnt[sb_list[k]] = 0;
    end
    for (int unsigned i = 0; i < NumIndexes; i++) begin
      int unsigned pick;
      pick = $urandom_range(0, 19);
      model_map[i] = '0;
      if (pick < 10) model_map[i] = '{valid: 1'b1, lost: 1'b0, ppa: fresh_ppa()};
      else if (pick == 10) model_map[i] = '{valid: 1'b0, lost: 1'b1, ppa: fresh_ppa()};
      dram[map_addr(i)] = model_map[i];
    end
    resync();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drive_on = 1'b1;

    // Phase 1: every source at random, random latency and backpressure
    $display("[%0t] phase 1: HOST, RELOC, TRIM and REPLAY at random", $time);
    budget = '{3000, 150, 200, 150};
    wait_sources_done(400000);
    wait_idle();
    check_against(model_map, "phase 1");
    if (mismatches_seen == 0 || empty_trims_seen == 0 || lost_seen == 0 || lost_failed_seen == 0) begin
      $fatal(1, "phase 1 missed a case");
    end
    $display("[%0t] phase 1: %0d LOST commits, %0d LOST CAS failures", $time, lost_seen,
             lost_failed_seen);

    // Phase 2: a long TRIM interleaved with HOST traffic
    $display("[%0t] phase 2: long TRIM under HOST traffic", $time);
    trim_max = 400;
    gen_pct = '{70, 100, 0, 0};
    budget = '{1500, 3, 0, 0};
    wait_sources_done(400000);
    wait_idle();
    check_against(model_map, "phase 2");

    // Directed cases of the protocol model
    $display("[%0t] directed: updates of one index back to back", $time);
    case_order_per_index();
    $display("[%0t] directed: journal sink held with updates in flight", $time);
    case_journal_hold();
    $display("[%0t] directed: journal space used up", $time);
    case_space_hold();

    // Hold under traffic: the pipeline drains, reports idle, issues nothing,
    // and carries on after the release
    $display("[%0t] directed: hold under traffic", $time);
    gen_pct = '{60, 30, 0, 0};
    budget = '{400, 100, 0, 0};
    repeat ($urandom_range(200, 400)) @(posedge clk);
    hold <= 1'b1;
    begin
      int unsigned waited;
      waited = 0;
      while (!idle) begin
        @(posedge clk);
        waited++;
        if (waited > 2000) $fatal(1, "pipeline not idle %0d cycles into a hold", waited);
      end
      repeat (300) begin
        @(posedge clk);
        if (!idle || mapc_valid || cnt_valid || jrec_valid) $fatal(1, "work issued during a hold");
      end
      if (req_valid == '0) $fatal(1, "no request waited during the hold");
      $display("[%0t] idle %0d cycles into the hold, quiet for 300", $time, waited);
    end
    hold <= 1'b0;
    wait_sources_done(400000);
    wait_idle();
    check_against(model_map, "hold");

    // Phase 3: stop in traffic, then check the journal against the map
    $display("[%0t] phase 3: stop at a unit boundary", $time);
    observed_rec.delete();
    snapshot_map = model_map;
    trim_max = 64;
    gen_pct = '{60, 30, 0, 10};
    budget = '{100000, 100000, 0, 100000};
    stop_at = cycle + $urandom_range(800, 1600);
    while (cycle < stop_at) @(posedge clk);
    stop <= 1'b1;
    stop_cycle = cycle;
    drive_on = 1'b0;
    budget = '{0, 0, 0, 0};
    wait_idle();
    begin
      map_entry_t journal_map [NumIndexes];
      journal_map = snapshot_map;
      foreach (observed_rec[k]) begin
        int unsigned idx;
        jr_loc_t had;
        idx = observed_rec[k].map_idx - IndexBase;
        had = '{valid: journal_map[idx].valid, ppa: journal_map[idx].ppa};
        if (observed_rec[k].old_loc != had) $fatal(1, "record %0d old location breaks the chain", k);
        journal_map[idx] = observed_rec[k].new_loc.valid ?
                           '{valid: 1'b1, lost: 1'b0, ppa: observed_rec[k].new_loc.ppa} :
                           (observed_rec[k].typ == JrLost) ? LostEntry : '0;
      end
      check_against(journal_map, "phase 3 journal replay");
    end
    if (pending_ops[UpdSrcCmd].size() == 0) $display("[%0t] note: no TRIM was cut", $time);

    // Reset after the stop and start again in the first cycle
    reset_dut();
    stop <= 1'b0;
    stop_cycle = -1;
    resync();
    drive_on = 1'b1;

    // Phase 4: reset in the middle of traffic
    $display("[%0t] phase 4: reset under traffic", $time);
    gen_pct = '{60, 10, 10, 10};
    budget = '{100000, 100000, 100000, 100000};
    repeat ($urandom_range(500, 900)) @(posedge clk);
    drive_on = 1'b0;
    budget = '{0, 0, 0, 0};
    reset_dut();
    resync();
    drive_on = 1'b1;
    budget = '{1500, 60, 60, 60};
    wait_sources_done(400000);
    wait_idle();
    check_against(model_map, "phase 4");

    // Replay over items taken at different J, three times with fresh J
    for (int round = 0; round < 3; round++) begin
      $display("[%0t] replay round %0d: records filtered by the J of every item", $time, round);
      case_replay_items();
    end

    // Phase 5: throughput at a 90% hit rate
    $display("[%0t] phase 5: HOST throughput, 10%% of answers 40..100 cycles late", $time);
    perf_latency = 1'b1;
    mapc_ready_pct = 100;
    cnt_ready_pct = 100;
    jrec_ready_pct = 100;
    grant_pct = 100;
    reloc_pct = 0;
    gen_pct = '{100, 0, 0, 0};
    first_accept = -1;
    accepted = 0;
    budget = '{3000, 0, 0, 0};
    wait_sources_done(400000);
    begin
      real per_unit;
      per_unit = real'(last_done - first_accept) / 3000.0;
      $display("[%0t] throughput: %0d units in %0d cycles, %.2f cycles per unit (target %0d)",
               $time, 3000, last_done - first_accept, per_unit, TargetCycles);
      if (per_unit > real'(TargetCycles)) $fatal(1, "update pipeline misses its target");
    end
    wait_idle();
    check_against(model_map, "phase 5");

    $display("map operations %0d, bitmap operations %0d", map_ops, bit_ops);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "timeout");
  end

endmodule


