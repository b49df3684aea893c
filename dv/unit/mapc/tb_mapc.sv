// Map cache testbench

module tb_mapc;
  import mw_pkg::*;

  localparam int unsigned Clients = NumMapcClients;
  localparam int unsigned Ids = 1 << MapcIdWidth;
  localparam int unsigned LatencyMin = 40;
  localparam int unsigned LatencyMax = 100;
  localparam int unsigned HitLatency = 3;
  localparam int unsigned QuiesceLimit = 50000;
  localparam int unsigned WorkingLines = 1024;

  typedef logic [37:0] waddr_t;
  typedef logic [MapcLineWidth-1:0] line_t;

  typedef enum int {
    AddrFewSets = 0,
    AddrHit90   = 1,
    AddrWorking = 2,
    AddrStream  = 3
  } addr_mode_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and the cache
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic invalidate = 1'b0;
  mapc_req_t [Clients-1:0] req;
  logic [Clients-1:0] req_valid;
  logic [Clients-1:0] req_ready;
  mapc_rsp_t [Clients-1:0] rsp;
  logic [Clients-1:0] rsp_valid;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  always #5 clk = !clk;

  mw_mapc u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .invalidate_i(invalidate),
      .req_i       (req),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .rsp_o       (rsp),
      .rsp_valid_o (rsp_valid),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp)
  );

  longint cycle = 0;

  // ---------------------------------------------------------------------------
  // DRAM model: reads sample memory at AR acceptance, writes land with their B
  // ---------------------------------------------------------------------------

  logic [31:0] dram[waddr_t];

  function automatic logic [31:0] dram_init(input waddr_t waddr);
    logic [31:0] x;
    x = waddr[31:0] ^ {waddr[37:32], 26'h2b5_a3c1};
    x = x * 32'h9e37_79b1;
    x = x ^ (x >> 15);
    return x;
  endfunction

  function automatic logic [31:0] dram_read(input waddr_t waddr);
    return dram.exists(waddr) ? dram[waddr] : dram_init(waddr);
  endfunction

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    line_t                 line;
    logic [255:0]          data;
    longint                due;
    longint                start;
    int                    beat;
  } txn_t;

  txn_t read_queue[16][$];
  txn_t write_queue[16][$];
  line_t aw_queue[$];
  logic [AxiIdWidth-1:0] aw_id_queue[$];
  logic [255:0] w_data;
  int w_beat;
  int ar_ready_pct = 70;
  int aw_ready_pct = 70;
  int w_ready_pct = 80;
  int r_valid_pct = 85;
  int reads_issued = 0;
  longint read_latency_sum = 0;
  longint read_latency_count = 0;
  int writes_done = 0;

  // Directed holds on the DRAM model
  logic r_hold = 1'b0;
  logic b_hold_on = 1'b0;
  line_t b_hold_line;
  longint b_hold_until = 0;
  logic wb_watch_on = 1'b0;
  line_t wb_watch_line;
  logic wb_watch_evicted = 1'b0;
  logic wb_watch_landed = 1'b0;
  longint wb_evict_cycle = 0;
  longint wb_land_cycle = 0;
  longint wb_fill_cycle = 0;

  function automatic longint due_time();
    return cycle + longint'($urandom_range(LatencyMax, LatencyMin));
  endfunction

  function automatic int dram_pending();
    int n;
    n = aw_queue.size();
    for (int i = 0; i < 16; i++) begin
      n += read_queue[i].size() + write_queue[i].size();
    end
    return n;
  endfunction

  task automatic dram_flush();
    for (int i = 0; i < 16; i++) begin
      read_queue[i].delete();
      write_queue[i].delete();
    end
    aw_queue.delete();
    aw_id_queue.delete();
    w_beat = 0;
    axi_rsp <= '0;
  endtask

  task automatic dram_tick();
    txn_t t;
    int candidates[$];
    int pick;
    axi_rsp_t next;

    next = axi_rsp;

    // Accept read addresses
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      if ((axi_req.ar.len != 8'd1) || (axi_req.ar.size != 3'd4) || (axi_req.ar.burst != AxiBurstIncr)
          || (axi_req.ar.addr[4:0] != 5'd0)) begin
        $fatal(1, "bad read burst addr %h len %0d size %0d", axi_req.ar.addr, axi_req.ar.len,
               axi_req.ar.size);
      end
      t.id   = axi_req.ar.id;
      t.line = axi_req.ar.addr[AddrWidth-1:5];
      if (wb_watch_on && wb_watch_evicted && (t.line == wb_watch_line)) begin
        if (!wb_watch_landed) begin
          $fatal(1, "fill of line %h issued before its write-back response", t.line);
        end
        wb_fill_cycle = cycle;
      end
      for (int k = 0; k < 8; k++) begin
        t.data[k*32+:32] = dram_read({t.line, 3'(k)});
      end
      t.due   = due_time();
      t.start = cycle;
      t.beat  = 0;
      read_queue[t.id].push_back(t);
      reads_issued++;
    end

    // Send read beats, any due ID, one burst interleaving with another
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      read_queue[axi_rsp.r.id][0].beat++;
      if (axi_rsp.r.last) begin
        read_latency_sum += cycle - read_queue[axi_rsp.r.id][0].start;
        read_latency_count++;
        void'(read_queue[axi_rsp.r.id].pop_front());
      end
    end
    if (!(axi_rsp.r_valid && !axi_req.r_ready)) begin
      next.r_valid = 1'b0;
      for (int i = 0; i < 16; i++) begin
        if (!r_hold && (read_queue[i].size() != 0) && (read_queue[i][0].due <= cycle)) begin
          candidates.push_back(i);
        end
      end
      if ((candidates.size() != 0) && ($urandom_range(99, 0) < r_valid_pct)) begin
        pick = candidates[$urandom_range(candidates.size()-1, 0)];
        t = read_queue[pick][0];
        next.r_valid = 1'b1;
        next.r.id = AxiIdWidth'(pick);
        next.r.data = t.beat[0] ? t.data[255:128] : t.data[127:0];
        next.r.last = (t.beat == 1);
        next.r.resp = AxiRespOkay;
      end
    end

    // Accept write addresses and data
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      if ((axi_req.aw.len != 8'd1) || (axi_req.aw.size != 3'd4) || (axi_req.aw.burst != AxiBurstIncr)
          || (axi_req.aw.addr[4:0] != 5'd0)) begin
        $fatal(1, "bad write burst addr %h", axi_req.aw.addr);
      end
      aw_queue.push_back(axi_req.aw.addr[AddrWidth-1:5]);
      aw_id_queue.push_back(axi_req.aw.id);
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      if (aw_queue.size() == 0) begin
        $fatal(1, "write data clean_count its address");
      end
      if (axi_req.w.strb != '1) begin
        $fatal(1, "partial write strobe");
      end
      if (w_beat == 0) begin
        w_data[127:0] = axi_req.w.data;
      end else begin
        w_data[255:128] = axi_req.w.data;
      end
      if (axi_req.w.last != (w_beat == 1)) begin
        $fatal(1, "write last on beat %0d", w_beat);
      end
      w_beat++;
      if (axi_req.w.last) begin
        t.id   = aw_id_queue.pop_front();
        t.line = aw_queue.pop_front();
        t.data = w_data;
        t.due  = due_time();
        t.beat = 0;
        write_queue[t.id].push_back(t);
        w_beat = 0;
      end
    end

    // Apply a write when its response goes out
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      t = write_queue[axi_rsp.b.id].pop_front();
      for (int k = 0; k < 8; k++) begin
        dram[{t.line, 3'(k)}] = t.data[k*32+:32];
      end
      if (wb_watch_on && wb_watch_evicted && (t.line == wb_watch_line)) begin
        wb_watch_landed = 1'b1;
        wb_land_cycle = cycle;
      end
      writes_done++;
    end
    if (!(axi_rsp.b_valid && !axi_req.b_ready)) begin
      candidates.delete();
      next.b_valid = 1'b0;
      for (int i = 0; i < 16; i++) begin
        if ((write_queue[i].size() != 0) && (write_queue[i][0].due <= cycle)
            && !(b_hold_on && (write_queue[i][0].line == b_hold_line) && (cycle < b_hold_until))) begin
          candidates.push_back(i);
        end
      end
      if ((candidates.size() != 0) && ($urandom_range(99, 0) < 80)) begin
        pick = candidates[$urandom_range(candidates.size()-1, 0)];
        next.b_valid = 1'b1;
        next.b.id = AxiIdWidth'(pick);
        next.b.resp = AxiRespOkay;
      end
    end

    next.ar_ready = ($urandom_range(99, 0) < ar_ready_pct);
    next.aw_ready = ($urandom_range(99, 0) < aw_ready_pct);
    next.w_ready  = ($urandom_range(99, 0) < w_ready_pct);
    axi_rsp <= next;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: each operation applies at its handshake
  // ---------------------------------------------------------------------------

  logic [31:0] model[waddr_t];

  function automatic logic [31:0] model_read(input waddr_t waddr);
    return model.exists(waddr) ? model[waddr] : dram_read(waddr);
  endfunction

  logic outstanding[Clients][Ids];
  logic [31:0] expect_rdata[Clients][Ids];
  logic expect_ok[Clients][Ids];
  logic expect_clean[Clients][Ids];
  longint issue_cycle[Clients][Ids];
  int outstanding_count[Clients];
  line_t issue_line[Clients][Ids];
  longint issue_order[Clients][Ids];
  logic order_on = 1'b0;
  line_t order_line;
  longint order_last = -1;
  int order_checked = 0;
  longint accept_log[$];
  logic accept_log_on = 1'b0;

  // One CLEAN at a time, with every value each word of its range may hold
  logic clean_active = 1'b0;
  waddr_t clean_low;
  waddr_t clean_high;
  logic [31:0] clean_allowed[waddr_t][$];
  int cleans_checked = 0;

  longint accepted = 0;
  longint responses = 0;
  int latency_max = 0;
  int latency_min = 1000;
  logic check_hit_latency = 1'b0;
  int hit_latency_max = 0;
  longint hit_latency_count = 0;

  function automatic void apply_request(input int c, input mapc_req_t r);
    waddr_t waddr;
    logic [31:0] old;
    logic [31:0] new_word;
    logic ok;
    logic write;

    if (outstanding[c][r.id]) begin
      $fatal(1, "client %0d reused id %0d", c, r.id);
    end
    outstanding[c][r.id] = 1'b1;
    outstanding_count[c]++;
    issue_cycle[c][r.id] = cycle;
    issue_line[c][r.id] = r.addr[AddrWidth-1:5];
    issue_order[c][r.id] = accepted;
    if (accept_log_on) begin
      accept_log.push_back(cycle);
    end
    accepted++;

    if (r.op == MapcClean) begin
      if (clean_active) begin
        $fatal(1, "second CLEAN while one is active");
      end
      expect_clean[c][r.id] = 1'b1;
      expect_ok[c][r.id] = 1'b1;
      clean_active = 1'b1;
      clean_low = {r.addr[AddrWidth-1:5], 3'd0};
      clean_high = clean_low + waddr_t'(r.wdata) * 8;
      clean_allowed.delete();
      for (waddr_t a = clean_low; a < clean_high; a++) begin
        clean_allowed[a].push_back(model_read(a));
      end
      return;
    end

    expect_clean[c][r.id] = 1'b0;
    waddr = r.addr[AddrWidth-1:2];
    old = model_read(waddr);
    ok = 1'b1;
    write = 1'b1;
    new_word = old;
    case (r.op)
      MapcRead: write = 1'b0;
      MapcWrite: new_word = r.wdata;
      MapcCas: begin
        ok = (old == r.expected);
        write = ok;
        new_word = r.wdata;
      end
      MapcSetBit: new_word = old | (32'd1 << r.wdata[4:0]);
      MapcClrBit: new_word = old & ~(32'd1 << r.wdata[4:0]);
      default: $fatal(1, "unknown op %0d", r.op);
    endcase
    expect_rdata[c][r.id] = old;
    expect_ok[c][r.id] = ok;
    if (write) begin
      model[waddr] = new_word;
      if (clean_active && (waddr >= clean_low) && (waddr < clean_high)) begin
        clean_allowed[waddr].push_back(new_word);
      end
    end
  endfunction

  function automatic void check_clean(input int c, input int id);
    logic found;
    logic [31:0] value;
    if (!clean_active) begin
      $fatal(1, "CLEAN response without an active CLEAN");
    end
    for (waddr_t a = clean_low; a < clean_high; a++) begin
      value = dram_read(a);
      found = 1'b0;
      for (int k = 0; k < clean_allowed[a].size(); k++) begin
        if (clean_allowed[a][k] == value) begin
          found = 1'b1;
        end
      end
      if (!found) begin
        $fatal(1, "CLEAN client %0d id %0d: DRAM word %h holds %h, expected %h", c, id, a, value,
               clean_allowed[a][0]);
      end
    end
    clean_active = 1'b0;
    cleans_checked++;
  endfunction

  function automatic void check_response(input int c);
    int id;
    int latency;
    id = int'(rsp[c].id);
    if (!outstanding[c][id]) begin
      $fatal(1, "client %0d: response for id %0d that is not outstanding", c, id);
    end
    latency = int'(cycle - issue_cycle[c][id]);
    if (expect_clean[c][id]) begin
      if (rsp[c].ok !== 1'b1) begin
        $fatal(1, "client %0d id %0d: CLEAN ok=%b", c, id, rsp[c].ok);
      end
      check_clean(c, id);
    end else begin
      if ((rsp[c].rdata !== expect_rdata[c][id]) || (rsp[c].ok !== expect_ok[c][id])) begin
        $fatal(1, "client %0d id %0d: got rdata %h ok %b, expected %h ok %b (cycle %0d)", c, id,
               rsp[c].rdata, rsp[c].ok, expect_rdata[c][id], expect_ok[c][id], cycle);
      end
      if (check_hit_latency) begin
        if (latency > int'(HitLatency)) begin
          $fatal(1, "client %0d id %0d: hit answered after %0d cycles", c, id, latency);
        end
        hit_latency_max = (latency > hit_latency_max) ? latency : hit_latency_max;
        hit_latency_count++;
      end
    end
    if (order_on && !expect_clean[c][id] && (issue_line[c][id] == order_line)) begin
      if (issue_order[c][id] <= order_last) begin
        $fatal(1, "client %0d id %0d: line %h answered out of arrival order", c, id, order_line);
      end
      order_last = issue_order[c][id];
      order_checked++;
    end
    latency_max = (latency > latency_max) ? latency : latency_max;
    latency_min = (latency < latency_min) ? latency : latency_min;
    outstanding[c][id] = 1'b0;
    outstanding_count[c]--;
    responses++;
  endfunction

  // ---------------------------------------------------------------------------
  // Clients
  // ---------------------------------------------------------------------------

  addr_mode_e addr_mode = AddrFewSets;
  int issue_pct = 50;
  int outstanding_limit = 8;
  logic random_on = 1'b0;
  logic reads_only = 1'b0;
  int stream_next = 0;
  int few_set_base = 37;
  int few_sets = 4;
  int few_tags = 10;
  mapc_req_t directed[Clients][$];

  function automatic line_t working_line(input int i);
    return {MapcTagWidth'(26'h100 + i / MapcSets), MapcSetWidth'(i % MapcSets)};
  endfunction

  function automatic line_t pick_line();
    int r;
    case (addr_mode)
      AddrFewSets: begin
        return {
          MapcTagWidth'(26'h200 + $urandom_range(few_tags - 1, 0)),
          MapcSetWidth'(few_set_base + $urandom_range(few_sets - 1, 0))
        };
      end
      AddrHit90: begin
        r = $urandom_range(99, 0);
        if (r < 90) begin
          return working_line($urandom_range(WorkingLines - 1, 0));
        end
        return {
          MapcTagWidth'(26'h4000 + $urandom_range(8191, 0)),
          MapcSetWidth'($urandom_range(MapcSets - 1, 0))
        };
      end
      AddrStream: begin
        stream_next++;
        return {
          MapcTagWidth'(26'h8000) + MapcTagWidth'(stream_next / MapcSets),
          MapcSetWidth'(stream_next % MapcSets)
        };
      end
      default: return working_line($urandom_range(WorkingLines - 1, 0));
    endcase
  endfunction

  function automatic mapc_req_t random_request(input int c);
    mapc_req_t r;
    int k;
    line_t line;
    waddr_t waddr;
    r = '0;
    line = pick_line();
    r.addr = {line, 3'($urandom_range(7, 0)), 2'b00};
    waddr = r.addr[AddrWidth-1:2];
    k = $urandom_range(99, 0);
    if (reads_only || ((c == MapcClientLookup) && (k < 80))) begin
      r.op = MapcRead;
    end else if (k < 35) begin
      r.op = MapcRead;
    end else if (k < 60) begin
      r.op = MapcWrite;
    end else if (k < 78) begin
      r.op = MapcCas;
    end else if (k < 89) begin
      r.op = MapcSetBit;
    end else begin
      r.op = MapcClrBit;
    end
    r.wdata = $urandom();
    if (r.op == MapcCas) begin
      r.expected = ($urandom_range(1, 0) == 1) ? model_read(waddr) : $urandom();
    end else begin
      r.expected = $urandom();
    end
    return r;
  endfunction

  function automatic int free_id(input int c);
    int start;
    start = $urandom_range(Ids - 1, 0);
    for (int k = 0; k < int'(Ids); k++) begin
      if (!outstanding[c][(start+k)%Ids]) begin
        return (start + k) % Ids;
      end
    end
    return -1;
  endfunction

  task automatic clients_tick();
    mapc_req_t next_req[Clients];
    logic [Clients-1:0] next_valid;
    int id;

    // Check answers
    for (int c = 0; c < int'(Clients); c++) begin
      if (rsp_valid[c]) begin
        check_response(c);
      end
    end

    // Apply accepted requests in handshake order
    if ($countones(req_valid & req_ready) > 1) begin
      $fatal(1, "more than one request accepted in a cycle");
    end
    for (int c = 0; c < int'(Clients); c++) begin
      next_req[c]   = req[c];
      next_valid[c] = req_valid[c];
      if (req_valid[c] && req_ready[c]) begin
        apply_request(c, req[c]);
        next_valid[c] = 1'b0;
      end
    end

    // Offer new requests
    for (int c = 0; c < int'(Clients); c++) begin
      if (!next_valid[c]) begin
        id = free_id(c);
        if ((directed[c].size() != 0) && (id >= 0)) begin
          next_req[c] = directed[c].pop_front();
          next_req[c].id = MapcIdWidth'(id);
          next_valid[c] = 1'b1;
        end else if (random_on && (id >= 0) && (outstanding_count[c] < outstanding_limit)
                     && ($urandom_range(
                99, 0
            ) < issue_pct)) begin
          next_req[c] = random_request(c);
          next_req[c].id = MapcIdWidth'(id);
          next_valid[c] = 1'b1;
        end
      end
    end

    // Drive the next cycle
    for (int c = 0; c < int'(Clients); c++) begin
      req[c] <= next_req[c];
    end
    req_valid <= next_valid;
  endtask

  // ---------------------------------------------------------------------------
  // Clock process
  // ---------------------------------------------------------------------------

  longint hits = 0;
  longint misses = 0;
  longint appends = 0;
  longint dirty_evictions = 0;
  longint writeback_waits = 0;
  longint victim_retries = 0;
  longint clean_retries = 0;
  longint mshr_busy_sum = 0;

  // Collisions of the directed cases, seen inside the cache
  line_t watch_line;
  logic watch_on = 1'b0;
  int tag_forward_hits = 0;
  int miss_behind_writeback = 0;
  int victim_collisions = 0;
  int replay_waits = 0;
  int entry_stalls = 0;
  logic stale_read = 1'b0;
  int stale_idle_cycles = 0;
  logic trigger_armed = 1'b0;
  logic trigger_fired = 1'b0;
  int trigger_delay = 0;
  int trigger_count = 0;
  mapc_req_t trigger_req;

  task automatic collision_tick();
    line_t s0_line;
    s0_line = u_dut.u_front.grant_req.addr[AddrWidth-1:MapcOffsetWidth];

    // Check that stage 1 reports no hit while it holds no operation. Its RAM read
    // registers then keep an old read, undefined if that read met a write.
    if (!u_dut.s1_valid_q && (u_dut.tag_hit != '0)) begin
      $fatal(1, "set %0d: hit on ways %b with stage 1 empty", u_dut.set1, u_dut.tag_hit);
    end

    // Check that no victim way has a replay entering or a write in stage 2
    if (u_dut.evict && u_dut.replay_take
        && (u_dut.u_mshr.line_q[u_dut.replay_index][MapcSetWidth-1:0] == u_dut.set1)
        && (u_dut.u_mshr.way_q[u_dut.replay_index] == u_dut.victim_way)) begin
      $fatal(1, "set %0d: way %0d evicted while its replay enters", u_dut.set1, u_dut.victim_way);
    end
    if (u_dut.evict && u_dut.s2_write && (u_dut.s2_q.set == u_dut.set1)
        && (u_dut.s2_q.way == u_dut.victim_way)) begin
      $fatal(1, "set %0d: way %0d evicted under a stage 2 write", u_dut.set1, u_dut.victim_way);
    end

    if (watch_on) begin
      if (u_dut.evict && (u_dut.victim_line == watch_line) && u_dut.u_front.grant_any
          && !u_dut.u_front.grant_clean && (s0_line == watch_line)) begin
        tag_forward_hits++;
      end
      if (u_dut.client_miss && (u_dut.s1_q.line == watch_line)
          && ((u_dut.wb_match & ~u_dut.wb_done) != '0)) begin
        miss_behind_writeback++;
      end
      if (u_dut.client_miss && (u_dut.set1 == watch_line[MapcSetWidth-1:0]) && u_dut.replay_valid
          && (u_dut.u_mshr.line_q[u_dut.replay_index] == watch_line)) begin
        victim_collisions++;
      end
      if (u_dut.replay_take && (u_dut.u_mshr.line_q[u_dut.replay_index] == watch_line) && ((req_valid & ~req_ready) != '0)) begin
        replay_waits++;
      end
      if ((req_valid != '0) && (req_ready == '0) && (u_dut.entry_free_count == '0)) begin
        entry_stalls++;
      end

      // Count empty stage 1 cycles after a state read of the watched set that met a write
      if (u_dut.u_set.read_i) begin
        stale_read = (u_dut.u_set.read_set_i == watch_line[MapcSetWidth-1:0]) && u_dut.u_set.state_we
                     && (u_dut.u_set.state_waddr == u_dut.u_set.read_set_i);
      end
      if (stale_read && !u_dut.s1_valid_q && !(u_dut.u_set.forward_valid_q
                                               && (u_dut.u_set.forward_set_q == u_dut.set1))) begin
        stale_idle_cycles++;
      end
    end

    // Arm the write-back watch and hold the response of the evicted line
    if (wb_watch_on && !wb_watch_evicted && u_dut.evict_dirty && (u_dut.victim_line == wb_watch_line)) begin
      wb_watch_evicted = 1'b1;
      wb_watch_landed = 1'b0;
      wb_evict_cycle = cycle;
      b_hold_on = 1'b1;
      b_hold_line = wb_watch_line;
      b_hold_until = cycle + 100;
    end

    // Offer a request a set number of cycles after the last fill beat of the watched line
    if (trigger_armed && !trigger_fired && u_dut.beat_last_take
        && (u_dut.u_mshr.line_q[u_dut.beat_index] == watch_line)) begin
      trigger_fired = 1'b1;
      trigger_count = trigger_delay;
    end
    if (trigger_armed && trigger_fired) begin
      if (trigger_count == 0) begin
        directed[2].push_back(trigger_req);
        trigger_armed = 1'b0;
      end else begin
        trigger_count--;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      dram_flush();
      req_valid <= '0;
    end else begin
      if (u_dut.client_hit) hits++;
      if (u_dut.client_miss) misses++;
      if (u_dut.client_append) appends++;
      if (u_dut.evict_dirty) dirty_evictions++;
      if (u_dut.mshr_alloc && ((u_dut.wb_match & ~u_dut.wb_done) != '0)) writeback_waits++;
      if (u_dut.mshr_victim) victim_retries++;
      if (u_dut.clean_retry) clean_retries++;
      mshr_busy_sum += longint'(MapcMshrs) - longint'(u_dut.mshr_free_count);
      collision_tick();
      clients_tick();
      dram_tick();
    end
  end

  // ---------------------------------------------------------------------------
  // Phase helpers
  // ---------------------------------------------------------------------------

  function automatic int total_outstanding();
    int n;
    n = 0;
    for (int c = 0; c < int'(Clients); c++) begin
      n += outstanding_count[c];
    end
    return n;
  endfunction

  function automatic int directed_left();
    int n;
    n = 0;
    for (int c = 0; c < int'(Clients); c++) begin
      n += directed[c].size();
    end
    return n;
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every request has been answered and DRAM is idle
  task automatic quiesce(input string what);
    int waited;
    random_on = 1'b0;
    waited = 0;
    while ((total_outstanding() != 0) || (directed_left() != 0) || (req_valid != '0)
           || (dram_pending() != 0)) begin
      @(posedge clk);
      waited++;
      if (waited > int'(QuiesceLimit)) begin
        $fatal(1, "%s: %0d requests never answered", what, total_outstanding());
      end
    end
    wait_cycles(4);
  endtask

  task automatic push(input int c, input mapc_op_e op, input line_t line, input int word,
                      input logic [31:0] wdata, input logic [31:0] expected);
    mapc_req_t r;
    r = '0;
    r.op = op;
    r.addr = {line, 3'(word), 2'b00};
    r.wdata = wdata;
    r.expected = expected;
    directed[c].push_back(r);
  endtask

  // Clean a range through one client and check DRAM at the answer
  task automatic clean_range(input int c, input line_t first, input int lines);
    int clean_count;
    clean_count = cleans_checked;
    push(c, MapcClean, first, 0, 32'(lines), 0);
    while (cleans_checked == clean_count) begin
      @(posedge clk);
    end
  endtask

  task automatic clean_all_used();
    clean_range(3, {MapcTagWidth'(26'h200), MapcSetWidth'(0)}, 16 * MapcSets);
    clean_range(2, working_line(0), WorkingLines);
    quiesce("clean");
  endtask

  // Check that DRAM holds the model value for every cleaned word the model knows
  task automatic check_dram_matches(input string what);
    int n;
    waddr_t few_low;
    waddr_t work_low;
    n = 0;
    few_low = {MapcTagWidth'(26'h200), MapcSetWidth'(0), 3'd0};
    work_low = {working_line(0), 3'd0};
    foreach (model[a]) begin
      if (!(((a >= few_low) && (a < few_low + 16 * MapcSets * 8))
            || ((a >= work_low) && (a < work_low + WorkingLines * 8)))) begin
        continue;
      end
      if (dram_read(a) !== model[a]) begin
        $fatal(1, "%s: DRAM word %h holds %h, model %h", what, a, dram_read(a), model[a]);
      end
      n++;
    end
    $display("[%0d] %s: DRAM matches the model on %0d words", cycle, what, n);
  endtask

  task automatic run_random(input string what, input int requests);
    longint start;
    start = accepted;
    random_on = 1'b1;
    while (accepted - start < longint'(requests)) begin
      @(posedge clk);
    end
    quiesce(what);
    $display("[%0d] %s: %0d requests, hits %0d misses %0d queued %0d, reads %0d writes %0d", cycle,
             what, accepted - start, hits, misses, appends, reads_issued, writes_done);
  endtask

  // Reset: every ready and valid low, DRAM response channels open one edge after release
  int reset_checks = 0;
  bit released = 1'b0;
  bit release_checked = 1'b0;

  always @(posedge clk) begin
    released = rst_n;
  end

  // Sample a step after the edge, because do_reset lowers rst_n on the falling edge
  always @(negedge clk) begin
    #1;
    if (!rst_n) begin
      if (axi_req.r_ready || axi_req.b_ready || axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid) begin
        $fatal(1, "DRAM ready or valid high in reset: r %b b %b ar %b aw %b w %b", axi_req.r_ready, axi_req.b_ready,
               axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid);
      end
      if (req_ready != '0 || rsp_valid != '0) $fatal(1, "client ready or valid high in reset");
      reset_checks++;
      release_checked = 1'b0;
    end else if (released && !release_checked) begin
      release_checked = 1'b1;
      if (!axi_req.r_ready || !axi_req.b_ready) $fatal(1, "DRAM response channels closed after reset");
    end
  end

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    for (int c = 0; c < int'(Clients); c++) begin
      for (int id = 0; id < int'(Ids); id++) begin
        outstanding[c][id] = 1'b0;
      end
      outstanding_count[c] = 0;
      directed[c].delete();
    end
    clean_active = 1'b0;
    model = dram;
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  task automatic case_cas_race();
    line_t cold;
    line_t warm;
    cold = {MapcTagWidth'(26'h3001), MapcSetWidth'(200)};
    warm = working_line(201);
    push(1, MapcRead, warm, 2, 0, 0);
    quiesce("cas race warm-up");
    push(1, MapcCas, cold, 5, 32'h1111_0001, dram_read({cold, 3'd5}));
    push(2, MapcCas, cold, 5, 32'h2222_0002, dram_read({cold, 3'd5}));
    quiesce("cas race on a miss");
    push(1, MapcCas, warm, 2, 32'h1111_0003, model_read({warm, 3'd2}));
    push(3, MapcCas, warm, 2, 32'h3333_0004, model_read({warm, 3'd2}));
    push(2, MapcCas, warm, 2, 32'h2222_0005, 32'h1111_0003);
    quiesce("cas race");
    if ((model_read(
            {cold, 3'd5}
        ) != 32'h1111_0001) || (model_read(
            {warm, 3'd2}
        ) != 32'h2222_0005)) begin
      $fatal(1, "CAS race did not resolve in arbiter order");
    end
    $display("[%0d] directed: same-line CAS race passed", cycle);
  endtask

  task automatic case_miss_then_hits();
    line_t line;
    line = {MapcTagWidth'(26'h3100), MapcSetWidth'(300)};
    push(1, MapcWrite, line, 0, 32'hAAAA_0000, 0);
    wait_cycles(2);
    push(0, MapcRead, line, 0, 0, 0);
    push(2, MapcSetBit, line, 0, 32'd7, 0);
    push(3, MapcCas, line, 0, 32'hBBBB_0000, 32'hAAAA_0080);
    push(0, MapcRead, line, 0, 0, 0);
    push(2, MapcRead, line, 3, 0, 0);
    quiesce("miss then hits");
    if (model_read({line, 3'd0}) != 32'hBBBB_0000) begin
      $fatal(1, "miss then hits: model ordering broke");
    end
    $display("[%0d] directed: miss followed by hits from other clients passed", cycle);
  endtask

  task automatic case_evict_then_request();
    line_t victim;
    int set;
    for (int round = 0; round < 8; round++) begin
      set = 400 + round;
      victim = {MapcTagWidth'(26'h3200), MapcSetWidth'(set)};
      push(1, MapcWrite, victim, round % 8, 32'hC0DE_0000 + 32'(round), 0);
      quiesce("evict setup");
      for (int k = 1; k <= 4 + (round % 3); k++) begin
        push(1, MapcRead, {MapcTagWidth'(26'h3200 + k), MapcSetWidth'(set)}, 0, 0, 0);
      end
      push(1, MapcRead, victim, round % 8, 0, 0);
      push(2, MapcWrite, victim, (round + 1) % 8, 32'hD00D_0000 + 32'(round), 0);
      wait_cycles(round);
      push(3, MapcRead, victim, round % 8, 0, 0);
      quiesce("evict then request");
    end
    $display("[%0d] directed: dirty eviction followed by a request for the line passed", cycle);
  endtask

  task automatic case_clean_race();
    line_t first;
    first = {MapcTagWidth'(26'h3300), MapcSetWidth'(100)};
    for (int k = 0; k < 8; k++) begin
      push(1, MapcWrite, first + line_t'(k), k, 32'hE000_0000 + 32'(k), 0);
    end
    quiesce("clean race setup");
    push(3, MapcClean, first, 0, 32'd8, 0);
    push(1, MapcWrite, first + line_t'(3), 3, 32'hF000_0003, 0);
    push(2, MapcWrite, first + line_t'(5), 5, 32'hF000_0005, 0);
    push(0, MapcRead, first + line_t'(6), 6, 0, 0);
    push(2, MapcWrite, first + line_t'(9), 1, 32'hF000_0009, 0);
    quiesce("clean race");
    push(1, MapcWrite, first + line_t'(2), 2, 32'hF100_0002, 0);
    push(3, MapcClean, first, 0, 32'd8, 0);
    push(1, MapcWrite, first + line_t'(2), 2, 32'hF200_0002, 0);
    quiesce("clean race on a hit");
    push(1, MapcWrite, {MapcTagWidth'(26'h3301), MapcSetWidth'(120)}, 4, 32'hF300_0004, 0);
    push(3, MapcClean, {MapcTagWidth'(26'h3301), MapcSetWidth'(120)}, 0, 32'd1, 0);
    quiesce("clean race on a miss");
    if (dram_read({MapcTagWidth'(26'h3301), MapcSetWidth'(120), 3'd4}) != 32'hF300_0004) begin
      $fatal(1, "CLEAN behind a miss left DRAM stale");
    end
    $display("[%0d] directed: CLEAN racing with WRITE passed", cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Counterexamples of the pipeline model
  // ---------------------------------------------------------------------------

  function automatic line_t set_line(input int tag, input int set);
    return {MapcTagWidth'(tag), MapcSetWidth'(set)};
  endfunction

  // Fill a cold set: the first line dirty in way 0, three clean lines behind it
  task automatic fill_set(input int tag, input int set);
    push(1, MapcWrite, set_line(tag, set), 1, 32'hA000_0000 + 32'(set), 0);
    quiesce("set fill");
    for (int k = 1; k < int'(MapcWays); k++) begin
      push(1, MapcRead, set_line(tag + k, set), 0, 0, 0);
      quiesce("set fill");
    end
  endtask

  task automatic wait_accepted(input longint count, input string what);
    int waited;
    waited = 0;
    while (accepted < count) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "%s: requests never accepted", what);
    end
  endtask

  // A request to the evicted line right behind the evicting miss
  task automatic case_tag_forward();
    line_t line_a;
    line_t line_c;
    int tag;
    int set;
    for (int variant = 0; variant < 2; variant++) begin
      tag = 'h3400 + variant * 16;
      set = 450 + variant;
      line_a = set_line(tag, set);
      line_c = set_line(tag + 8, set);
      fill_set(tag, set);
      watch_line = line_a;
      watch_on = 1'b1;
      tag_forward_hits = 0;
      miss_behind_writeback = 0;
      wb_watch_line = line_a;
      wb_watch_evicted = 1'b0;
      wb_watch_on = 1'b1;
      if (variant == 0) begin
        push(1, MapcRead, line_c, 0, 0, 0);
      end else begin
        push(1, MapcCas, line_c, 0, 32'h5C00_0001, model_read({line_c, 3'd0}));
      end
      push(1, MapcCas, line_a, 1, 32'h5A00_0001 + 32'(variant), model_read({line_a, 3'd1}));
      quiesce("tag forward");
      push(1, MapcRead, line_a, 1, 0, 0);
      push(1, MapcRead, line_c, 0, 0, 0);
      quiesce("tag forward read back");
      watch_on = 1'b0;
      wb_watch_on = 1'b0;
      b_hold_on = 1'b0;
      if (!wb_watch_evicted) $fatal(1, "tag forward: line A was not the victim");
      if (miss_behind_writeback == 0) begin
        $fatal(1, "tag forward: the request to A did not miss behind its write-back");
      end
      if ((variant == 0) && (tag_forward_hits == 0)) begin
        $fatal(1, "tag forward: A never read its tags in the cycle of the eviction");
      end
      if (model_read({line_a, 3'd1}) != 32'h5A00_0001 + 32'(variant)) begin
        $fatal(1, "tag forward: the CAS on A did not take effect in the reference");
      end
      if (variant == 0) begin
        $display("[%0d] directed: tag forward after a READ eviction passed (%0d same-cycle lookups)",
                 cycle, tag_forward_hits);
      end else begin
        $display("[%0d] directed: tag forward after a CAS eviction passed", cycle);
      end
    end
  endtask

  // Back-to-back modify and CAS on one word of a present line
  task automatic case_data_forward();
    line_t line;
    logic [31:0] start;
    line = set_line('h3440, 452);
    push(1, MapcWrite, line, 3, 32'h1234_0000, 0);
    quiesce("data forward setup");
    $display("[%0d] data forward setup done", cycle);
    start = model_read({line, 3'd3});

    // SETBIT then CAS on the new value, a CAS on the old value, and a read
    accept_log.delete();
    accept_log_on = 1'b1;
    push(1, MapcSetBit, line, 3, 32'd3, 0);
    push(1, MapcCas, line, 3, 32'h5555_0001, start | 32'h8);
    push(1, MapcCas, line, 3, 32'h6666_0002, start | 32'h8);
    push(1, MapcRead, line, 3, 0, 0);

    // WRITE then CAS, and the same pair from two clients in one cycle
    push(1, MapcWrite, line, 3, 32'h7777_0000, 0);
    push(1, MapcCas, line, 3, 32'h8888_0000, 32'h7777_0000);
    quiesce("data forward");
    accept_log_on = 1'b0;
    // Only the READ at position 3 lets the next request in without a bubble
    for (int k = 1; k < accept_log.size(); k++) begin
      if ((k != 4) && (accept_log[k] - accept_log[k-1] != 2)) begin
        $fatal(1, "data forward: request %0d accepted %0d cycles after the one before", k,
               accept_log[k] - accept_log[k-1]);
      end
    end
    push(1, MapcClrBit, line, 3, 32'd31, 0);
    push(2, MapcCas, line, 3, 32'h9999_0000, 32'h0888_0000);
    quiesce("data forward across clients");
    push(1, MapcRead, line, 3, 0, 0);
    quiesce("data forward read back");
    if (model_read({line, 3'd3}) != 32'h9999_0000) begin
      $fatal(1, "data forward: reference ended at %h", model_read({line, 3'd3}));
    end
    $display("[%0d] directed: CAS right behind a modify of the same word passed", cycle);
  endtask

  // Dirty victim whose write-back response is held while the line is requested again
  task automatic case_fill_after_writeback();
    line_t line_a;
    line_t line_c;
    line_a = set_line('h3460, 454);
    line_c = set_line('h3468, 454);
    fill_set('h3460, 454);
    wb_watch_line = line_a;
    wb_watch_evicted = 1'b0;
    wb_watch_on = 1'b1;
    wb_fill_cycle = 0;
    push(1, MapcCas, line_c, 2, 32'hFC00_0001, model_read({line_c, 3'd2}));
    push(1, MapcCas, line_a, 1, 32'hFA00_0001, model_read({line_a, 3'd1}));
    quiesce("fill after write-back");
    push(1, MapcRead, line_a, 1, 0, 0);
    quiesce("fill after write-back read back");
    wb_watch_on = 1'b0;
    b_hold_on = 1'b0;
    if (!wb_watch_evicted || !wb_watch_landed || (wb_fill_cycle == 0)) begin
      $fatal(1, "fill after write-back: A was not evicted and refilled");
    end
    if (wb_fill_cycle - wb_evict_cycle < 100) begin
      $fatal(1, "fill after write-back: fill %0d cycles after the eviction",
             wb_fill_cycle - wb_evict_cycle);
    end
    $display("[%0d] directed: refill of A issued %0d cycles after its write-back landed", cycle,
             wb_fill_cycle - wb_land_cycle);
  endtask

  // A miss in the set while the replay of a filled line enters
  task automatic case_victim_in_use();
    line_t line_a;
    line_t line_b;
    line_t line_c;
    int set;
    int tag;
    int total;
    total = 0;
    for (int round = 0; round < 12; round++) begin
      set = 460 + round;
      tag = 'h3500 + round * 16;
      line_a = set_line(tag + 8, set);
      line_b = set_line(tag + 9, set);
      line_c = set_line(tag + 10, set);
      for (int k = 0; k < int'(MapcWays) - 1; k++) begin
        push(1, MapcRead, set_line(tag + k, set), 0, 0, 0);
      end
      quiesce("victim setup");

      // Miss on A with a merged SETBIT, and a miss on B, all fills held
      r_hold = 1'b1;
      push(1, MapcCas, line_a, 0, 32'hCA00_0000 + 32'(round), model_read({line_a, 3'd0}));
      push(1, MapcSetBit, line_a, 0, 32'd2, 0);
      push(1, MapcWrite, line_b, 4, 32'hB000_0000 + 32'(round), 0);
      wait_accepted(accepted + 3, "victim in use");
      wait_cycles(20);

      // Offer C after A's last fill beat, a little later each round
      watch_line = line_a;
      watch_on = 1'b1;
      victim_collisions = 0;
      trigger_req = '0;
      trigger_req.op = MapcRead;
      trigger_req.addr = {line_c, 3'd5, 2'b00};
      trigger_delay = round % 4;
      trigger_fired = 1'b0;
      trigger_armed = 1'b1;
      r_hold = 1'b0;
      quiesce("victim in use");
      if (trigger_armed) $fatal(1, "victim in use: the fill of A never came");
      push(1, MapcRead, line_a, 0, 0, 0);
      push(1, MapcRead, line_c, 5, 0, 0);
      quiesce("victim in use read back");
      watch_on = 1'b0;
      total += victim_collisions;
    end
    if (total == 0) begin
      $fatal(1, "victim in use: no miss of C met the first replay of A");
    end
    $display("[%0d] directed: miss in the set of a replaying line passed (%0d collisions)", cycle,
             total);
  endtask

  // A full merge queue stalls a client while the filled line replays
  task automatic case_replay_priority();
    line_t line;
    longint start;
    int count;
    line = set_line('h3600, 480);
    count = int'(MapcEntries) + 4;
    r_hold = 1'b1;
    watch_line = line;
    watch_on = 1'b1;
    replay_waits = 0;
    entry_stalls = 0;
    order_line = line;
    order_last = -1;
    order_checked = 0;
    order_on = 1'b1;
    start = accepted;
    for (int k = 0; k < count; k++) begin
      case (k % 4)
        0: push(1, MapcSetBit, line, k % 8, 32'(k), 0);
        1: push(1, MapcClrBit, line, (k + 3) % 8, 32'(k * 7), 0);
        2: push(1, MapcWrite, line, k % 8, 32'hE000_0000 + 32'(k), 0);
        default: push(1, MapcRead, line, (k + 1) % 8, 0, 0);
      endcase
    end
    while (entry_stalls < 20) begin
      @(posedge clk);
      if (cycle > 2_000_000) $fatal(1, "replay priority: the merge queue never filled");
    end
    if (accepted - start >= longint'(count)) begin
      $fatal(1, "replay priority: every request was accepted before the fill");
    end
    r_hold = 1'b0;
    quiesce("replay priority");
    order_on = 1'b0;
    watch_on = 1'b0;
    if (order_checked != count) begin
      $fatal(1, "replay priority: %0d of %0d answers on the line", order_checked, count);
    end
    if (replay_waits == 0) begin
      $fatal(1, "replay priority: no replay went ahead of a waiting request");
    end
    $display("[%0d] directed: %0d requests on one line with a full merge queue passed (%0d replays ahead of a waiting request)",
             cycle, count, replay_waits);
  endtask

  // Stale copies of a line's tag in every way, then an idle stage 1 after a state
  // read that met a stage 2 write of the same set
  task automatic case_stale_tags();
    line_t line;
    int set;
    set = 490;
    line = set_line('h3700, set);

    // Load the line into way 3, 2, 1 and 0 in turn, dropping the cache in between
    for (int way = int'(MapcWays) - 1; way >= 0; way--) begin
      for (int k = 0; k < way; k++) begin
        push(1, MapcRead, set_line('h3701 + k, set), 0, 0, 0);
        quiesce("stale tags setup");
      end
      push(1, MapcRead, line, 0, 0, 0);
      quiesce("stale tags setup");
      if (way > 0) invalidate_cache();
    end
    if ({u_dut.g_tag[0].u_tag.mem[set], u_dut.g_tag[1].u_tag.mem[set], u_dut.g_tag[2].u_tag.mem[set],
         u_dut.g_tag[3].u_tag.mem[set]} != {MapcWays{line[MapcLineWidth-1:MapcSetWidth]}}) begin
      $fatal(1, "stale tags: the ways of set %0d do not all hold the line's tag", set);
    end

    // A READ right behind a WRITE reads the set state while the WRITE marks it dirty
    watch_line = line;
    watch_on = 1'b1;
    stale_read = 1'b0;
    stale_idle_cycles = 0;
    push(1, MapcWrite, line, 2, 32'h5EED_0002, 0);
    push(1, MapcRead, line, 2, 0, 0);
    quiesce("stale tags");
    watch_on = 1'b0;
    if (stale_idle_cycles == 0) begin
      $fatal(1, "stale tags: stage 1 never idled after a state read that met a write");
    end
    if (model_read({line, 3'd2}) != 32'h5EED_0002) begin
      $fatal(1, "stale tags: the WRITE did not take effect in the reference");
    end
    $display("[%0d] directed: idle lookup over four copies of one tag passed (%0d idle cycles)",
             cycle, stale_idle_cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------

  task automatic warm_working_set();
    addr_mode = AddrWorking;
    for (int i = 0; i < int'(WorkingLines); i++) begin
      push(i % 4, MapcRead, working_line(i), 0, 0, 0);
    end
    quiesce("warm-up");
  endtask

  task automatic measure_hit_latency();
    longint start_cycle;
    longint start_accepted;
    warm_working_set();
    issue_pct = 100;
    outstanding_limit = 64;
    check_hit_latency = 1'b1;
    start_cycle = cycle;
    start_accepted = accepted;
    random_on = 1'b1;
    wait_cycles(4000);
    $display("[%0d] all-hit phase, mixed operations: accept rate %0.3f per cycle", cycle,
             real'(accepted - start_accepted) / real'(cycle - start_cycle));
    reads_only = 1'b1;
    start_cycle = cycle;
    start_accepted = accepted;
    wait_cycles(2000);
    reads_only = 1'b0;
    random_on  = 1'b0;
    $display("[%0d] all-hit phase, reads only: accept rate %0.3f per cycle", cycle,
             real'(accepted - start_accepted) / real'(cycle - start_cycle));
    quiesce("all hits");
    check_hit_latency = 1'b0;
    $display("[%0d] all-hit phase: %0d answers, hit latency %0d cycles at most", cycle,
             hit_latency_count, hit_latency_max);
  endtask

  task automatic measure_hit90();
    longint start_cycle;
    longint start_accepted;
    longint start_hits;
    longint start_misses;
    longint start_appends;
    real rate;
    warm_working_set();
    addr_mode = AddrHit90;
    issue_pct = 100;
    outstanding_limit = 64;
    start_cycle = cycle;
    start_accepted = accepted;
    start_hits = hits;
    start_misses = misses;
    start_appends = appends;
    random_on = 1'b1;
    wait_cycles(20000);
    random_on = 1'b0;
    rate = real'(accepted - start_accepted) / real'(cycle - start_cycle);
    $display(
        "[%0d] 90%% hit phase: accept rate %0.3f per cycle, hit rate %0.3f (%0d hits, %0d misses, %0d queued)",
        cycle, rate,
        real'(hits - start_hits) / real'(hits - start_hits + misses - start_misses + appends - start_appends),
        hits - start_hits, misses - start_misses, appends - start_appends);
    quiesce("90% hits");
  endtask

  // Drop every line, then take DRAM as the reference because dirty data is gone
  task automatic invalidate_cache();
    @(negedge clk);
    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
    model = dram;
  endtask

  // Every request misses on a new line
  task automatic measure_miss_rate(input string what, input logic check);
    longint start_cycle;
    longint start_misses;
    real rate;
    addr_mode = AddrStream;
    reads_only = 1'b1;
    issue_pct = 100;
    outstanding_limit = 64;
    random_on = 1'b1;
    wait_cycles(500);
    start_cycle = cycle;
    start_misses = misses;
    read_latency_sum = 0;
    read_latency_count = 0;
    mshr_busy_sum = 0;
    wait_cycles(6000);
    random_on = 1'b0;
    reads_only = 1'b0;
    rate = real'(misses - start_misses) / real'(cycle - start_cycle);
    $display(
        "[%0d] miss stream, %s: one miss per %0.2f cycles, %0.1f MSHRs busy, DRAM read latency %0.1f",
        cycle, what, 1.0 / rate, real'(mshr_busy_sum) / real'(cycle - start_cycle),
        real'(read_latency_sum) / real'(read_latency_count));
    if (check && (rate < 1.0 / 6.0)) begin
      $display("[%0d] miss stream, %s: below the target of one miss per 6 cycles", cycle, what);
    end
    quiesce("miss stream");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    w_beat = 0;
    for (int c = 0; c < int'(Clients); c++) begin
      outstanding_count[c] = 0;
      for (int id = 0; id < int'(Ids); id++) begin
        outstanding[c][id] = 1'b0;
      end
    end

    do_reset(5);
    $display("[%0d] reset released", cycle);

    // Directed cases first, on a cold cache
    case_cas_race();
    case_miss_then_hits();
    case_evict_then_request();
    case_clean_race();
    case_tag_forward();
    case_data_forward();
    case_fill_after_writeback();
    case_victim_in_use();
    case_replay_priority();
    case_stale_tags();

    // Random traffic on a few sets
    addr_mode = AddrFewSets;
    issue_pct = 50;
    outstanding_limit = 8;
    run_random("few sets", 15000);
    few_sets = 2;
    few_tags = 16;
    issue_pct = 90;
    outstanding_limit = 24;
    run_random("two sets", 8000);

    // Clean everything, check DRAM, then drop the cache
    clean_all_used();
    check_dram_matches("after CLEAN");
    invalidate_cache();

    // Change DRAM behind the cache so that a stale line would show
    foreach (model[a]) begin
      dram[a] = dram_read(a) ^ 32'h0F0F_F0F0;
    end
    model = dram;
    addr_mode = AddrFewSets;
    few_sets = 4;
    few_tags = 10;
    issue_pct = 60;
    outstanding_limit = 12;
    run_random("after invalidate", 6000);

    // Measurements
    measure_hit_latency();
    measure_hit90();
    measure_miss_rate("dirty victims", 1'b0);
    invalidate_cache();
    measure_miss_rate("empty cache", 1'b1);

    // Reset in the middle of traffic, then a fresh phase from the first cycle
    addr_mode = AddrFewSets;
    issue_pct = 80;
    outstanding_limit = 16;
    random_on = 1'b1;
    wait_cycles(3000);
    random_on = 1'b0;
    do_reset(3);
    random_on = 1'b1;
    $display("[%0d] reset in traffic, fresh phase starts", cycle);
    run_random("after reset", 8000);
    clean_all_used();
    check_dram_matches("final CLEAN");

    $display("[%0d] %0d requests, %0d answers, %0d CLEAN checks, latency %0d..%0d cycles", cycle,
             accepted, responses, cleans_checked, latency_min, latency_max);
    $display(
        "[%0d] internal events: %0d dirty evictions, %0d fills behind a write-back, %0d victim retries, %0d CLEAN retries",
        cycle, dirty_evictions, writeback_waits, victim_retries, clean_retries);
    if ((dirty_evictions == 0) || (writeback_waits == 0) || (victim_retries == 0)
        || (clean_retries == 0) || (appends == 0)) begin
      $fatal(1, "traffic missed an internal case the test is meant to reach");
    end
    if (reset_checks < 8) $fatal(1, "reset check ran only %0d times", reset_checks);
    $display("TEST PASSED");
    $finish;
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle > 2_000_000) begin
      $fatal(1, "timeout");
    end
  end

endmodule

