// Superblock table testbench

module tb_blk;
  import mw_pkg::*;

  localparam int unsigned NumBlocks = 94;
  localparam int unsigned Part0First = 0;
  localparam int unsigned Part0Last = 39;
  localparam int unsigned Part1First = 40;
  localparam int unsigned Part1Last = 79;
  localparam int unsigned MetaFirst = 80;
  localparam int unsigned MetaLast = 89;
  localparam int unsigned BucketShift = 2;
  localparam int unsigned WatchdogCycles = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  cfg_t                        cfg;
  cnt_upd_t                    cnt;
  logic                        cnt_valid;
  logic                        cnt_ready;
  sb_set_t [NumSetSources-1:0] set;
  logic    [NumSetSources-1:0] set_valid;
  logic    [NumSetSources-1:0] set_ready;
  logic                        free_req_valid;
  logic                        free_req_part;
  logic                        free_req_ready;
  logic                        free_rsp_valid;
  logic [SbWidth-1:0]          free_rsp_sb;
  logic                        free_rsp_empty;
  logic [1:0][SbWidth:0]       free_count;
  logic                        victim_req_valid;
  logic                        victim_req_part;
  logic                        victim_req_ready;
  logic                        victim_rsp_valid;
  logic [SbWidth-1:0]          victim_rsp_sb;
  logic                        victim_rsp_empty;
  logic                        scan_req_valid;
  logic [SbWidth-1:0]          scan_req_start;
  logic                        scan_req_ready;
  sb_scan_t                    scan;
  logic                        scan_valid;
  logic                        zero_valid;
  logic [SbWidth-1:0]          zero_sb;
  logic                        info_req_valid;
  logic [SbWidth-1:0]          info_req_sb;
  logic                        info_rsp_valid;
  sb_entry_t                   info_rsp;

  mw_blk dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .cnt_i              (cnt),
    .cnt_valid_i        (cnt_valid),
    .cnt_ready_o        (cnt_ready),
    .set_i              (set),
    .set_valid_i        (set_valid),
    .set_ready_o        (set_ready),
    .free_req_valid_i   (free_req_valid),
    .free_req_part_i    (free_req_part),
    .free_req_ready_o   (free_req_ready),
    .free_rsp_valid_o   (free_rsp_valid),
    .free_rsp_sb_o      (free_rsp_sb),
    .free_rsp_empty_o   (free_rsp_empty),
    .free_count_o       (free_count),
    .victim_req_valid_i (victim_req_valid),
    .victim_req_part_i  (victim_req_part),
    .victim_req_ready_o (victim_req_ready),
    .victim_rsp_valid_o (victim_rsp_valid),
    .victim_rsp_sb_o    (victim_rsp_sb),
    .victim_rsp_empty_o (victim_rsp_empty),
    .scan_req_valid_i   (scan_req_valid),
    .scan_req_start_i   (scan_req_start),
    .scan_req_ready_o   (scan_req_ready),
    .scan_o             (scan),
    .scan_valid_o       (scan_valid),
    .zero_valid_o       (zero_valid),
    .zero_sb_o          (zero_sb),
    .info_req_valid_i   (info_req_valid),
    .info_req_sb_i      (info_req_sb),
    .info_rsp_valid_o   (info_rsp_valid),
    .info_rsp_o         (info_rsp)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    sb_entry_t entry;
    bit        listed;
  } model_sb_t;

  model_sb_t   model [MaxSuperblocks];
  int unsigned free_list [2][$];
  int unsigned bucket_list [2][NumBuckets][$];
  int          bucket_total = NumBuckets;  // a variable bound keeps the loops rolled
  int unsigned zero_expected [$];
  int          pop_expected [$];
  int          victim_expected [$];
  int unsigned counts_applied = 0;
  int unsigned sets_applied = 0;
  int unsigned pops_applied = 0;
  int unsigned victims_applied = 0;
  int unsigned moves_seen = 0;
  int unsigned zeros_seen = 0;

  function automatic int unsigned bucket_of(int unsigned count);
    int unsigned scaled;
    scaled = count >> BucketShift;
    return (scaled > 31) ? 31 : scaled;
  endfunction

  function automatic void model_reset();
    foreach (model[i]) begin
      model[i].entry = '0;
      model[i].entry.state = SbBad;
      model[i].listed = 1'b0;
    end
    for (int p = 0; p < 2; p++) begin
      free_list[p].delete();
      for (int b = 0; b < bucket_total; b++) bucket_list[p][b].delete();
    end
    zero_expected.delete();
    pop_expected.delete();
    victim_expected.delete();
  endfunction

  function automatic void unlink(int unsigned sb);
    for (int p = 0; p < 2; p++) begin
      foreach (free_list[p][k]) begin
        if (free_list[p][k] == sb) begin
          free_list[p].delete(k);
          return;
        end
      end
      for (int b = 0; b < bucket_total; b++) begin
        foreach (bucket_list[p][b][k]) begin
          if (bucket_list[p][b][k] == sb) begin
            bucket_list[p][b].delete(k);
            return;
          end
        end
      end
    end
    $fatal(1, "model: superblock %0d listed but in no list", sb);
  endfunction

  function automatic void model_set(sb_set_t s);
    bit in_meta;
    bit in_first;
    bit in_second;
    bit wants;
    bit keeps;
    bit part;
    model_sb_t m;
    m = model[s.sb];
    in_meta = (s.sb >= MetaFirst) && (s.sb <= MetaLast);
    in_first = (s.sb >= Part0First) && (s.sb <= Part0Last);
    in_second = (s.sb >= Part1First) && (s.sb <= Part1Last);
    part = in_first ? 1'b0 : in_second ? 1'b1 : s.part;
    wants = !in_meta && (in_first || in_second) && (s.state == SbFree || s.state == SbClosed);
    keeps = m.listed && wants && (m.entry.state == s.state) && (m.entry.part == part);
    if (m.listed && !keeps) unlink(s.sb);
    if (s.state == SbFree || s.state == SbBad) m.entry.count = '0;
    if (wants && !keeps) begin
      if (s.state == SbFree) free_list[part].push_back(s.sb);
      else bucket_list[part][bucket_of(m.entry.count)].push_back(s.sb);
    end
    m.listed = wants;
    m.entry.was_retiring = (s.state == SbVictim) && (m.entry.state == SbRetiring);
    m.entry.state = s.state;
    m.entry.part = part;
    m.entry.capacity = s.capacity;
    m.entry.owner = s.owner;
    m.entry.close_seq = s.close_seq;
    m.entry.erase_count = m.entry.erase_count + EraseCountWidth'(s.bump_erase);
    model[s.sb] = m;
    sets_applied++;
  endfunction

  function automatic void model_cnt(cnt_upd_t c);
    int unsigned old_count;
    int unsigned new_count;
    old_count = model[c.sb].entry.count;
    if (model[c.sb].entry.state inside {SbFree, SbBad}) $fatal(1, "testbench counted a dead superblock");
    if (!c.inc && old_count == 0) $fatal(1, "testbench underflowed a count");
    new_count = c.inc ? old_count + 1 : old_count - 1;
    model[c.sb].entry.count = ValidCountWidth'(new_count);
    if (!c.inc && new_count == 0) zero_expected.push_back(c.sb);
    if (model[c.sb].entry.state == SbClosed && model[c.sb].listed &&
        bucket_of(old_count) != bucket_of(new_count)) begin
      unlink(c.sb);
      bucket_list[model[c.sb].entry.part][bucket_of(new_count)].push_back(c.sb);
      moves_seen++;
    end
    counts_applied++;
  endfunction

  function automatic void model_pop(bit part);
    if (free_list[part].size() == 0) begin
      pop_expected.push_back(-1);
    end else begin
      int unsigned sb;
      sb = free_list[part].pop_front();
      model[sb].listed = 1'b0;
      pop_expected.push_back(sb);
    end
    pops_applied++;
  endfunction

  function automatic void model_victim(bit part);
    int found;
    found = -1;
    for (int b = 0; b < bucket_total && found < 0; b++) begin
      if (bucket_list[part][b].size() != 0) found = bucket_list[part][b][0];
    end
    victim_expected.push_back(found);
    victims_applied++;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor and drivers
  // ---------------------------------------------------------------------------

  bit          traffic = 1'b0;
  int unsigned cnt_pct = 80;
  int unsigned set_pct = 3;
  int unsigned pop_pct = 3;
  int unsigned victim_pct = 2;
  int unsigned last_cnt_sb = 0;
  int          focus_sb = -1;
  int unsigned cnt_handshakes = 0;
  int          shown_cnt_sb = -1;
  int          shown_set_sb [NumSetSources] = '{-1, -1, -1};

  function automatic bit busy_elsewhere(int unsigned sb, int self);
    if (self >= 0 && shown_cnt_sb == int'(sb)) return 1'b1;
    for (int s = 0; s < NumSetSources; s++) begin
      if (s != self && shown_set_sb[s] == int'(sb)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic sb_set_t random_set(int unsigned sb);
    sb_set_t s;
    int unsigned pick;
    s = '0;
    s.sb = SbWidth'(sb);
    pick = $urandom_range(0, 99);
    s.state = (pick < 25) ? SbFree : (pick < 45) ? SbOpen : (pick < 80) ? SbClosed :
              (pick < 88) ? SbVictim : (pick < 95) ? SbRetiring : SbBad;
    s.part = 1'($urandom_range(0, 1));
    s.owner = StreamWidth'($urandom_range(0, 6));
    s.capacity = ValidCountWidth'($urandom);
    s.close_seq = {16'($urandom), 32'($urandom)};
    s.bump_erase = ($urandom_range(0, 4) == 0);
    return s;
  endfunction

  // Apply handshakes in cycle order, check answers, then pick new stimulus
  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_valid <= 1'b0;
      set_valid <= '0;
      free_req_valid <= 1'b0;
      victim_req_valid <= 1'b0;
      shown_cnt_sb = -1;
      shown_set_sb = '{-1, -1, -1};
    end else begin
      if (cnt_valid && cnt_ready) begin
        model_cnt(cnt);
        cnt_handshakes++;
        cnt_valid <= 1'b0;
        shown_cnt_sb = -1;
      end
      for (int s = 0; s < NumSetSources; s++) begin
        if (set_valid[s] && set_ready[s]) begin
          model_set(set[s]);
          set_valid[s] <= 1'b0;
          shown_set_sb[s] = -1;
        end
      end
      if (free_req_valid && free_req_ready) begin
        model_pop(free_req_part);
        free_req_valid <= 1'b0;
      end
      if (victim_req_valid && victim_req_ready) begin
        model_victim(victim_req_part);
        victim_req_valid <= 1'b0;
      end

      if (zero_valid) begin
        if (zero_expected.size() == 0) $fatal(1, "unexpected zero pulse for %0d", zero_sb);
        if (zero_sb != SbWidth'(zero_expected[0])) begin
          $fatal(1, "zero pulse for %0d, expected %0d", zero_sb, zero_expected[0]);
        end
        void'(zero_expected.pop_front());
        zeros_seen++;
      end
      if (free_rsp_valid) begin
        int want;
        if (pop_expected.size() == 0) $fatal(1, "unexpected free answer");
        want = pop_expected.pop_front();
        if (free_rsp_empty != (want < 0) || (want >= 0 && free_rsp_sb != SbWidth'(want))) begin
          $fatal(1, "free pop gave %0d (empty %0d), expected %0d", free_rsp_sb, free_rsp_empty, want);
        end
      end
      if (victim_rsp_valid) begin
        int want;
        if (victim_expected.size() == 0) $fatal(1, "unexpected victim answer");
        want = victim_expected.pop_front();
        if (victim_rsp_empty != (want < 0) || (want >= 0 && victim_rsp_sb != SbWidth'(want))) begin
          $fatal(1, "victim %0d (empty %0d), expected %0d", victim_rsp_sb, victim_rsp_empty, want);
        end
      end

      if (traffic) begin
        // Count updates, often several in a row on one superblock
        if (shown_cnt_sb < 0 && $urandom_range(0, 99) < cnt_pct) begin
          for (int t = 0; t < 8; t++) begin
            int unsigned sb;
            sb = ($urandom_range(0, 1) == 0) ? last_cnt_sb : $urandom_range(0, NumBlocks - 1);
            if (focus_sb >= 0) sb = focus_sb;
            if (!(model[sb].entry.state inside {SbFree, SbBad}) && !busy_elsewhere(sb, -1)) begin
              bit inc;
              inc = (model[sb].entry.count == 0) ||
                    (model[sb].entry.count < 160 && $urandom_range(0, 99) < 55);
              cnt_valid <= 1'b1;
              cnt <= '{sb: SbWidth'(sb), inc: inc};
              last_cnt_sb = sb;
              shown_cnt_sb = sb;
              break;
            end
          end
        end

        // Sets from every source
        for (int g = 0; g < NumSetSources; g++) begin
          if (shown_set_sb[g] < 0 && $urandom_range(0, 99) < set_pct) begin
            int unsigned sb;
            sb = $urandom_range(0, NumBlocks - 1);
            if (!busy_elsewhere(sb, g)) begin
              set_valid[g] <= 1'b1;
              set[g] <= random_set(sb);
              shown_set_sb[g] = sb;
            end
          end
        end

        // Free pops and victim queries
        if (!free_req_valid || free_req_ready) begin
          free_req_valid <= ($urandom_range(0, 99) < pop_pct);
          free_req_part <= 1'($urandom_range(0, 1));
        end
        if (!victim_req_valid || victim_req_ready) begin
          victim_req_valid <= ($urandom_range(0, 99) < victim_pct);
          victim_req_part <= 1'($urandom_range(0, 1));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Directed helpers
  // ---------------------------------------------------------------------------

  // Directed requests drive on the falling edge; the monitor clears valid on the handshake
  task automatic do_set(int unsigned src, sb_set_t s);
    @(negedge clk);
    set_valid[src] = 1'b1;
    set[src] = s;
    do @(posedge clk); while (!set_ready[src]);
  endtask

  task automatic do_pop(bit part);
    @(negedge clk);
    free_req_valid = 1'b1;
    free_req_part = part;
    do @(posedge clk); while (!free_req_ready);
    repeat (2) @(posedge clk);
  endtask

  task automatic do_victim(bit part, output int found);
    @(negedge clk);
    victim_req_valid = 1'b1;
    victim_req_part = part;
    do @(posedge clk); while (!victim_req_ready);
    @(posedge clk);
    @(negedge clk);
    found = victim_rsp_empty ? -1 : int'(victim_rsp_sb);
  endtask

  task automatic quiesce();
    traffic = 1'b0;
    repeat (30) @(posedge clk);
    if (zero_expected.size() != 0 || pop_expected.size() != 0 || victim_expected.size() != 0) begin
      $fatal(1, "answers missing after traffic");
    end
  endtask

  function automatic bit entry_matches(sb_entry_t got, sb_entry_t want);
    return got == want;
  endfunction

  // Read every entry through info and compare all fields
  task automatic check_info(int unsigned first, int unsigned last);
    for (int unsigned sb = first; sb <= last; sb++) begin
      info_req_valid <= 1'b1;
      info_req_sb <= SbWidth'(sb);
      @(posedge clk);
      info_req_valid <= 1'b0;
      while (!info_rsp_valid) @(posedge clk);
      if (info_rsp != model[sb].entry) begin
        $fatal(1, "info %0d: got %p\n expected %p", sb, info_rsp, model[sb].entry);
      end
    end
  endtask

  // Run a scan from start and compare every beat
  task automatic check_scan(int unsigned start, int unsigned table_end, bit exact);
    int unsigned base;
    int unsigned beats;
    scan_req_valid <= 1'b1;
    scan_req_start <= SbWidth'(start);
    @(posedge clk);
    while (!scan_req_ready) @(posedge clk);
    scan_req_valid <= 1'b0;
    base = start;
    beats = 0;
    while (base < table_end) begin
      int unsigned wait_cycles;
      wait_cycles = 0;
      @(posedge clk);
      while (!scan_valid) begin
        @(posedge clk);
        wait_cycles++;
        if (wait_cycles > 50) $fatal(1, "scan stalls at %0d", base);
      end
      if (scan.base != SbWidth'(base)) $fatal(1, "scan beat base %0d, expected %0d", scan.base, base);
      for (int j = 0; j < ScanWidth; j++) begin
        if (exact && base + j < table_end && scan.entry[j] != model[base + j].entry) begin
          $fatal(1, "scan entry %0d: got %p\n expected %p", base + j, scan.entry[j],
                 model[base + j].entry);
        end
      end
      base += ScanWidth;
      beats++;
    end
    repeat (5) @(posedge clk);
    if (scan_valid) $fatal(1, "scan runs past the end of the table");
  endtask

  // Check the free counts, then empty every list in order
  task automatic audit_lists();
    for (int p = 0; p < 2; p++) begin
      if (free_count[p] != (SbWidth + 1)'(free_list[p].size())) begin
        $fatal(1, "free count %0d: %0d, expected %0d", p, free_count[p], free_list[p].size());
      end
    end
    for (int p = 0; p < 2; p++) begin
      while (free_list[p].size() != 0) do_pop(1'(p));
      do_pop(1'(p));
      forever begin
        int found;
        sb_set_t s;
        do_victim(1'(p), found);
        if (found < 0) break;
        s = random_set(found);
        s.state = SbVictim;
        do_set(2, s);
      end
    end
    repeat (10) @(posedge clk);
    if (free_count != '0) $fatal(1, "free counts not zero after the audit");
  endtask

  // Set every entry of the table FREE or BAD, as format does
  task automatic format_table();
    for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
      sb_set_t s;
      s = random_set(sb);
      s.state = ($urandom_range(0, 9) == 0) ? SbBad : SbFree;
      do_set(1, s);
    end
  endtask

  // A victim taken from RETIRING keeps the mark through info and scan, and the
  // next set of any other state clears it
  task automatic check_retiring_victims();
    sb_set_t     s;
    int unsigned first;
    first = 12;
    $display("[%0t] victims taken from RETIRING and from CLOSED", $time);
    for (int unsigned k = 0; k < 4; k++) begin
      s = random_set(first + k);
      s.state = (k[0] == 1'b0) ? SbRetiring : SbClosed;
      do_set(0, s);
      s.state = SbVictim;
      do_set(2, s);
    end
    repeat (5) @(posedge clk);
    for (int unsigned k = 0; k < 4; k++) begin
      if (model[first+k].entry.was_retiring != (k[0] == 1'b0)) begin
        $fatal(1, "model: victim %0d has the RETIRING mark %0b", first + k,
               model[first+k].entry.was_retiring);
      end
    end
    check_info(first, first + 3);
    check_scan(first, NumBlocks, 1'b1);

    // Clear the mark with SET_ASIDE and with the erase to FREE
    s = random_set(first);
    s.state = SbSetAside;
    do_set(2, s);
    s = random_set(first + 2);
    s.state = SbFree;
    s.bump_erase = 1'b1;
    do_set(1, s);
    repeat (5) @(posedge clk);
    check_info(first, first + 3);
    $display("[%0t] the mark is kept under VICTIM only", $time);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  // Measure count updates per cycle on one superblock in a given state
  task automatic measure_counts(int unsigned sb, sb_state_e state, output real rate);
    sb_set_t s;
    int unsigned start_count;
    s = random_set(sb);
    s.state = state;
    do_set(0, s);
    repeat (10) @(posedge clk);
    cnt_pct = 100;
    set_pct = 0;
    pop_pct = 0;
    victim_pct = 0;
    focus_sb = sb;
    traffic = 1'b1;
    repeat (20) @(posedge clk);
    start_count = cnt_handshakes;
    repeat (2000) @(posedge clk);
    rate = real'(cnt_handshakes - start_count) / 2000.0;
    quiesce();
    focus_sb = -1;
    cnt_pct = 80;
    set_pct = 3;
    pop_pct = 3;
    victim_pct = 2;
  endtask

  // Info and scan reads of a superblock whose count is written in the same cycle.
  // Each answer must show one of the counts the model held while the read was open.
  int unsigned count_history[$];
  bit          recording = 1'b0;

  always @(negedge clk) begin
    if (recording) count_history.push_back(model[focus_sb].entry.count);
  end

  function automatic void check_seen(string what, int unsigned first, sb_entry_t got);
    sb_entry_t want;
    bit seen;
    want = model[focus_sb].entry;
    seen = 1'b0;
    for (int k = first; k < count_history.size(); k++) begin
      if (got.count == ValidCountWidth'(count_history[k])) seen = 1'b1;
    end
    if (!seen || got.state != want.state || got.part != want.part) begin
      $fatal(1, "%s of %0d under count writes: got %p\n expected count from %p, state %s", what,
             focus_sb, got, count_history[first:$], want.state.name());
    end
  endfunction

  task automatic check_reads_under_counts(int unsigned sb, int unsigned reads);
    sb_set_t s;
    s = random_set(sb);
    s.state = SbOpen;
    do_set(0, s);
    repeat (10) @(posedge clk);
    cnt_pct = 100;
    set_pct = 0;
    pop_pct = 0;
    victim_pct = 0;
    focus_sb = sb;
    count_history.delete();
    recording = 1'b1;
    traffic = 1'b1;
    repeat (20) @(posedge clk);

    for (int r = 0; r < reads; r++) begin
      int unsigned first;
      @(negedge clk);
      first = count_history.size() - 1;
      info_req_valid = 1'b1;
      info_req_sb = SbWidth'(sb);
      @(posedge clk);
      #1 info_req_valid = 1'b0;
      while (!info_rsp_valid) @(posedge clk);
      check_seen("info", first, info_rsp);
    end

    for (int r = 0; r < reads / 4; r++) begin
      int unsigned first;
      int unsigned start;
      start = $urandom_range(0, 7);
      @(negedge clk);
      first = count_history.size() - 1;
      scan_req_valid = 1'b1;
      scan_req_start = SbWidth'(start);
      do @(posedge clk); while (!scan_req_ready);
      #1 scan_req_valid = 1'b0;
      forever begin
        @(posedge clk);
        if (scan_valid && (int'(scan.base) <= int'(sb)) && (int'(sb) < int'(scan.base) + ScanWidth)) begin
          check_seen("scan", first, scan.entry[sb-scan.base]);
          break;
        end
      end
      repeat (30) @(posedge clk);
    end

    quiesce();
    recording = 1'b0;
    focus_sb = -1;
    cnt_pct = 80;
    set_pct = 3;
    pop_pct = 3;
    victim_pct = 2;
  endtask

  // Info reads under set, pop and victim traffic answer within four cycles
  task automatic check_info_latency(int unsigned reads);
    int unsigned worst;
    worst = 0;
    traffic = 1'b1;
    for (int r = 0; r < reads; r++) begin
      int unsigned waited;
      @(negedge clk);
      info_req_valid = 1'b1;
      info_req_sb = SbWidth'($urandom_range(0, NumBlocks - 1));
      @(posedge clk);
      #1 info_req_valid = 1'b0;
      waited = 0;
      while (!info_rsp_valid) begin
        @(posedge clk);
        #1 waited++;
        if (waited > 4) $fatal(1, "info read of %0d not answered within 4 cycles", info_req_sb);
      end
      if (waited > worst) worst = waited;
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    quiesce();
    $display("[%0t] %0d info reads under traffic, longest wait %0d cycles", $time, reads, worst);
  endtask

  task automatic run_traffic(int unsigned cycles);
    traffic = 1'b1;
    repeat (cycles) @(posedge clk);
    quiesce();
  endtask

  initial begin
    $display("[%0t] watchdog at %0d cycles", $time, WatchdogCycles);
    void'($urandom(32'h5eed_0002));
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.blocks = (BlockWidth + 1)'(NumBlocks);
    cfg.part[0].enable = 1'b1;
    cfg.part[0].sb_first = SbWidth'(Part0First);
    cfg.part[0].sb_last = SbWidth'(Part0Last);
    cfg.part[1].enable = 1'b1;
    cfg.part[1].sb_first = SbWidth'(Part1First);
    cfg.part[1].sb_last = SbWidth'(Part1Last);
    cfg.meta_sb_first = SbWidth'(MetaFirst);
    cfg.meta_sb_last = SbWidth'(MetaLast);
    cfg.bucket_shift = 5'(BucketShift);
    scan_req_valid = 1'b0;
    info_req_valid = 1'b0;
    model_reset();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // After the sweep every entry reads BAD and empty
    $display("[%0t] sweep", $time);
    cfg.blocks = '0;
    check_scan(0, MaxSuperblocks, 1'b1);
    cfg.blocks = (BlockWidth + 1)'(NumBlocks);
    $display("[%0t] all %0d entries read BAD after the sweep", $time, MaxSuperblocks);

    for (int round = 0; round < 3; round++) begin
      $display("[%0t] round %0d: format", $time, round);
      format_table();
      check_info(0, NumBlocks - 1);
      if (round == 0) check_retiring_victims();

      $display("[%0t] round %0d: random count, set, pop and victim traffic", $time, round);
      run_traffic(6000);
      check_info(0, NumBlocks - 1);
      check_scan($urandom_range(0, 7), NumBlocks, 1'b1);
      check_scan(5, NumBlocks, 1'b1);

      // Scan while traffic runs: beats and order only
      traffic = 1'b1;
      check_scan(0, NumBlocks, 1'b0);
      run_traffic(3000);
      check_scan(2, NumBlocks, 1'b1);
      $display("[%0t] round %0d: %0d counts, %0d sets, %0d pops, %0d victims, %0d moves, %0d zeros",
               $time, round, counts_applied, sets_applied, pops_applied, victims_applied,
               moves_seen, zeros_seen);

      // Count throughput on one superblock
      if (round == 0) begin
        real open_rate;
        real closed_rate;
        measure_counts(7, SbOpen, open_rate);
        measure_counts(8, SbClosed, closed_rate);
        $display("[%0t] count updates per cycle on one superblock: %.3f open, %.3f closed (shift %0d)",
                 $time, open_rate, closed_rate, BucketShift);
        if (open_rate < 0.99) $fatal(1, "count pipeline does not sustain one update per cycle");
        check_info(0, NumBlocks - 1);

        set_pct = 30;
        check_info_latency(400);
        set_pct = 3;
        check_reads_under_counts(9, 64);
        $display("[%0t] info and scan reads agree with count writes in the same cycle", $time);
        check_info(0, NumBlocks - 1);
      end

      // Heavy count runs with few sets
      cnt_pct = 100;
      set_pct = 1;
      run_traffic(3000);
      cnt_pct = 80;
      set_pct = 3;
      check_info(0, NumBlocks - 1);

      $display("[%0t] round %0d: list audit", $time, round);
      audit_lists();
      check_info(0, NumBlocks - 1);

      // Reset in the middle of traffic
      if (round < 2) begin
        traffic = 1'b1;
        repeat ($urandom_range(200, 800)) @(posedge clk);
        traffic = 1'b0;
        rst_n <= 1'b0;
        @(posedge clk);
        model_reset();
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
        $display("[%0t] reset under traffic", $time);
      end
    end

    if (moves_seen < 50 || zeros_seen < 20 || victims_applied < 50) $fatal(1, "too few list events");
    $display("[%0t] %0d counts, %0d sets, %0d pops, %0d victims, %0d moves, %0d zeros", $time,
             counts_applied, sets_applied, pops_applied, victims_applied, moves_seen, zeros_seen);
    $display("[%0t] %0d cycles", $time, cycles);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "timeout");
  end

  // Stop a stuck run after about twice the cycles of a passing one
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule
