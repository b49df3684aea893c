// Parity unit testbench

module tb_par;
  import mw_pkg::*;

  localparam int unsigned Beats = UnitBytes / (ParDataWidth / 8);
  localparam int unsigned Rounds = 90;
  localparam int unsigned ResetRound = 40;
  localparam logic [AddrWidth-1:0] ScratchBase = 40'h10_0000_0000;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  par_src_t                 src;
  logic                     src_valid;
  logic                     src_ready;
  logic                     src_done_valid;
  logic [ProgSlotWidth-1:0] src_done_slot;
  par_close_t               close;
  logic                     close_valid;
  logic                     close_ready;
  par_close_done_t          close_done;
  logic                     close_done_valid;
  par_req_t                 axi_req;
  par_rsp_t                 axi_rsp;

  mw_par u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .src_i              (src),
    .src_valid_i        (src_valid),
    .src_ready_o        (src_ready),
    .src_done_valid_o   (src_done_valid),
    .src_done_slot_o    (src_done_slot),
    .close_i            (close),
    .close_valid_i      (close_valid),
    .close_ready_o      (close_ready),
    .close_done_o       (close_done),
    .close_done_valid_o (close_done_valid),
    .axi_req_o          (axi_req),
    .axi_rsp_i          (axi_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Source contents are a fixed function of the beat address
  function automatic logic [ParDataWidth-1:0] source_beat(input longint unsigned beat_addr);
    logic [ParDataWidth-1:0] value;
    for (int w = 0; w < ParDataWidth / 32; w++) begin
      value[w*32+:32] = 32'(beat_addr * 64'h9E37_79B1) ^ 32'(w * 32'h85EB_CA77) ^
                        32'(beat_addr >> 7);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM model on the 256-bit master
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int              len;
    longint unsigned due;
  } burst_t;

  logic [ParDataWidth-1:0] mem [longint unsigned];
  burst_t ar_queue [$];
  burst_t aw_queue [$];
  longint unsigned b_due [$];
  int r_beat;
  int w_beat;
  int reads_outstanding_max;

  function automatic logic [ParDataWidth-1:0] mem_read(input longint unsigned beat_addr);
    if (mem.exists(beat_addr)) begin
      return mem[beat_addr];
    end
    return source_beat(beat_addr);
  endfunction

  task automatic dram_clear();
    ar_queue.delete();
    aw_queue.delete();
    b_due.delete();
    r_beat = 0;
    w_beat = 0;
  endtask

  // Accept requests and data at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        burst_t b;
        if (32'(axi_req.ar.addr[11:0]) + (32'(axi_req.ar.len) + 1) * 32 > 4096) begin
          $fatal(1, "read burst crosses 4 KiB at %h len %0d", axi_req.ar.addr, axi_req.ar.len);
        end
        if (axi_req.ar.size != 3'd5 || axi_req.ar.burst != AxiBurstIncr) begin
          $fatal(1, "read burst size or type wrong");
        end
        b.addr = longint'(axi_req.ar.addr);
        b.len = int'(axi_req.ar.len);
        b.due = cycle + 5 + longint'($urandom_range(0, 40));
        ar_queue.push_back(b);
        if (ar_queue.size() > reads_outstanding_max) begin
          reads_outstanding_max = ar_queue.size();
        end
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (r_beat == ar_queue[0].len) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t b;
        if (32'(axi_req.aw.addr[11:0]) + (32'(axi_req.aw.len) + 1) * 32 > 4096) begin
          $fatal(1, "write burst crosses 4 KiB");
        end
        b.addr = longint'(axi_req.aw.addr);
        b.len = int'(axi_req.aw.len);
        b.due = 0;
        aw_queue.push_back(b);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (aw_queue.size() == 0) begin
          $fatal(1, "write data ahead of its address");
        end
        if (axi_req.w.strb != '1) begin
          $fatal(1, "partial write strobe");
        end
        mem[(aw_queue[0].addr >> 5) + longint'(w_beat)] = axi_req.w.data;
        if ((w_beat == aw_queue[0].len) != axi_req.w.last) begin
          $fatal(1, "write last flag wrong at beat %0d", w_beat);
        end
        if (w_beat == aw_queue[0].len) begin
          void'(aw_queue.pop_front());
          b_due.push_back(cycle + 3 + longint'($urandom_range(0, 30)));
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        void'(b_due.pop_front());
      end
    end
  end

  // Drive responses between edges with random stalls
  always @(negedge clk) begin
    axi_rsp.ar_ready = ($urandom_range(0, 3) != 0);
    axi_rsp.aw_ready = ($urandom_range(0, 3) != 0);
    axi_rsp.w_ready = ($urandom_range(0, 4) != 0);
    axi_rsp.ar_ready = axi_rsp.ar_ready && rst_n;
    if (!(axi_rsp.r_valid && !axi_req.r_ready)) begin
      axi_rsp.r_valid = rst_n && (ar_queue.size() != 0) && (ar_queue[0].due <= cycle) &&
                        ($urandom_range(0, 7) != 0);
    end
    if (ar_queue.size() != 0) begin
      axi_rsp.r.id = '0;
      axi_rsp.r.data = mem_read((ar_queue[0].addr >> 5) + longint'(r_beat));
      axi_rsp.r.resp = AxiRespOkay;
      axi_rsp.r.last = (r_beat == ar_queue[0].len);
    end
    axi_rsp.b_valid = rst_n && (b_due.size() != 0) && (b_due[0] <= cycle);
    axi_rsp.b.id = ParIdWidth'(1);
    axi_rsp.b.resp = AxiRespOkay;
  end

  // ---------------------------------------------------------------------------
  // Reference accumulators
  // ---------------------------------------------------------------------------

  logic [ParDataWidth-1:0] ref_data [NumAccumulators][UnitsPerPlanePage][Beats];
  oob_t                    ref_oob [NumAccumulators][UnitsPerPlanePage];
  bit                      ref_used [NumAccumulators][UnitsPerPlanePage];
  int                      slot_expect [NumProgSlots];
  int                      closes_done;
  int                      srcs_sent;
  bit                      acc_closing [NumAccumulators];
  logic [ProgSlotWidth-1:0] acc_close_slot [NumAccumulators];

  task automatic ref_clear();
    for (int a = 0; a < NumAccumulators; a++) begin
      for (int u = 0; u < UnitsPerPlanePage; u++) begin
        ref_used[a][u] = 1'b0;
        ref_oob[a][u] = '0;
      end
      acc_closing[a] = 1'b0;
    end
    for (int s = 0; s < NumProgSlots; s++) begin
      slot_expect[s] = 0;
    end
  endtask

  task automatic ref_add(input par_src_t s);
    longint unsigned base;
    base = longint'(s.addr) >> 5;
    for (int b = 0; b < Beats; b++) begin
      if (!ref_used[s.acc][s.position]) begin
        ref_data[s.acc][s.position][b] = source_beat(base + longint'(b));
      end else begin
        ref_data[s.acc][s.position][b] ^= source_beat(base + longint'(b));
      end
    end
    ref_oob[s.acc][s.position] = ref_used[s.acc][s.position] ?
                                 (ref_oob[s.acc][s.position] ^ s.oob) : s.oob;
    ref_used[s.acc][s.position] = 1'b1;
  endtask

  // Check source completions and parity pages
  always @(posedge clk) begin
    if (rst_n && src_done_valid) begin
      if (slot_expect[src_done_slot] == 0) begin
        $fatal(1, "unexpected src_done for slot %0d", src_done_slot);
      end
      slot_expect[src_done_slot]--;
    end
    if (rst_n && close_done_valid) begin
      int a;
      a = int'(close_done.acc);
      if (!acc_closing[a] || acc_close_slot[a] != close_done.slot) begin
        $fatal(1, "close_done for acc %0d slot %0d not expected", a, close_done.slot);
      end
      for (int u = 0; u < UnitsPerPlanePage; u++) begin
        oob_t expected_oob;
        longint unsigned base;
        expected_oob = ref_used[a][u] ? ref_oob[a][u] : '0;
        expected_oob.kind = OobParity;
        if (close_done.oob[u] != expected_oob) begin
          $fatal(1, "acc %0d position %0d OOB %h, expected %h", a, u, close_done.oob[u],
                 expected_oob);
        end
        base = (64'(ScratchBase) + 64'(ScratchParityOffset) +
                longint'(close_done.slot) * 16384 + longint'(u) * 4096) >> 5;
        for (int b = 0; b < Beats; b++) begin
          logic [ParDataWidth-1:0] expected_beat;
          expected_beat = ref_used[a][u] ? ref_data[a][u][b] : '0;
          if (!mem.exists(base + longint'(b)) || mem[base + longint'(b)] != expected_beat) begin
            $fatal(1, "acc %0d position %0d beat %0d of the parity page differs", a, u, b);
          end
        end
        ref_used[a][u] = 1'b0;
      end
      acc_closing[a] = 1'b0;
      closes_done++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  par_src_t plan [NumAccumulators][$];
  logic [ProgSlotWidth-1:0] next_slot;

  // Build one row of sources for an accumulator, grouped into programs
  task automatic plan_row(input int a);
    int programs;
    programs = $urandom_range(1, 4);
    for (int p = 0; p < programs; p++) begin
      int units;
      units = $urandom_range(0, 5);
      for (int i = 0; i < units; i++) begin
        par_src_t s;
        s.acc = AccWidth'(a);
        s.slot = next_slot;
        s.position = UnitWidth'($urandom_range(0, 3));
        s.last = (i == units - 1);
        s.addr = {8'h0, $urandom_range(0, 32'h0fff_ffff)} & ~40'h1f;
        if ($urandom_range(0, 2) == 0) begin
          s.addr[11:0] = '0;
        end
        s.oob = {$urandom(), $urandom(), $urandom(), $urandom()};
        plan[a].push_back(s);
      end
      if (units != 0) begin
        next_slot = next_slot + 1'b1;
      end
    end
  endtask

  int rounds_started;
  int close_after = -1;
  logic src_taken;
  logic close_taken;

  // Record handshakes at the edge where they happen
  always @(posedge clk) begin
    src_taken <= src_valid && src_ready;
    close_taken <= close_valid && close_ready;
  end

  task automatic run_traffic(input int target_rounds);
    while (closes_done < target_rounds) begin
      int a;
      @(negedge clk);
      close_valid = close_valid && !close_taken;
      if (src_valid && !src_taken) begin
        continue;
      end
      src_valid = 1'b0;
      // Close right behind the last source so the unit must wait for it
      if (close_after >= 0 && !close_valid) begin
        close.acc = AccWidth'(close_after);
        close.slot = next_slot;
        next_slot = next_slot + 1'b1;
        close_valid = 1'b1;
        acc_closing[close_after] = 1'b1;
        acc_close_slot[close_after] = close.slot;
        close_after = -1;
      end
      if (close_valid) begin
        continue;
      end
      a = $urandom_range(0, NumAccumulators - 1);
      if (acc_closing[a] || close_after == a) begin
        continue;
      end
      if (plan[a].size() == 0 && rounds_started < target_rounds) begin
        plan_row(a);
        rounds_started++;
        // Close rows with no source as well
        if (plan[a].size() == 0) begin
          close.acc = AccWidth'(a);
          close.slot = next_slot;
          next_slot = next_slot + 1'b1;
          close_valid = 1'b1;
          acc_closing[a] = 1'b1;
          acc_close_slot[a] = close.slot;
          continue;
        end
      end
      if (plan[a].size() == 0) begin
        continue;
      end
      if ($urandom_range(0, 5) == 0) begin
        continue;
      end
      src = plan[a].pop_front();
      src_valid = 1'b1;
      ref_add(src);
      srcs_sent++;
      if (src.last) begin
        slot_expect[src.slot]++;
      end
      if (plan[a].size() == 0) begin
        close_after = a;
      end
    end
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.scratch_base = ScratchBase;
    src = '0;
    src_valid = 1'b0;
    close = '0;
    close_valid = 1'b0;
    axi_rsp = '0;
    cycle = 0;
    next_slot = '0;
    closes_done = 0;
    srcs_sent = 0;
    rounds_started = 0;
    reads_outstanding_max = 0;
    dram_clear();
    ref_clear();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_par: first phase, %0d rows", ResetRound);
    run_traffic(ResetRound);
    $display("tb_par: %0d rows checked, %0d sources, reset in traffic", closes_done, srcs_sent);

    // Reset while sources and a close are in flight
    rounds_started = 0;
    closes_done = 0;
    for (int a = 0; a < NumAccumulators; a++) begin
      if (plan[a].size() == 0) begin
        plan_row(a);
      end
    end
    fork
      run_traffic(1_000_000);
      repeat (400) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    src_valid = 1'b0;
    close_valid = 1'b0;
    close_after = -1;
    repeat (3) @(negedge clk);
    dram_clear();
    ref_clear();
    for (int a = 0; a < NumAccumulators; a++) begin
      plan[a].delete();
    end
    rst_n = 1'b1;

    $display("tb_par: second phase, %0d rows", Rounds - ResetRound);
    rounds_started = 0;
    closes_done = 0;
    run_traffic(Rounds - ResetRound);
    repeat (20) @(posedge clk);
    for (int s = 0; s < NumProgSlots; s++) begin
      if (slot_expect[s] != 0) begin
        $fatal(1, "slot %0d missed its src_done", s);
      end
    end
    $display("tb_par: %0d rows checked, %0d sources in total, up to %0d reads outstanding",
             closes_done, srcs_sent, reads_outstanding_max);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "timeout");
  end

endmodule
