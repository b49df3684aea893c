// GC, space and window tests on superblocks of 48 units

localparam int unsigned GlitchHold = 1_500;
localparam int unsigned GlitchWatch = 20_000;
localparam int unsigned GlitchArmLimit = 3_000_000;
localparam int unsigned GlitchScanGap = 32;
localparam int unsigned GlitchScanCycles = 400;

// Victims at the warning, and GC reads of any other superblock once it is latched
bit          glitch_watching;
bit          glitch_running;
bit          glitch_victims[int];
int unsigned glitch_stray_reads;
int unsigned glitch_reads[int];
int unsigned glitch_erase_headers;

task automatic glitch_monitor();
  forever begin
    @(negedge clk);
    if (!hif.rst_n) continue;
    for (int c = 0; c < MaxChannels; c++)
      if (die_req_valid[c] && die_req_ready[c] && die_req[c].op == DieErase && is_data_block(int'(die_req[c].block)))
        glitch_erase_headers++;
    if (!glitch_watching) continue;
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c] && die_req[c].op == DieRead &&
          is_gc_buffer(longint'(die_req[c].first.addr)) && is_data_block(int'(die_req[c].block)))
        glitch_reads[int'(die_req[c].block)] += int'(die_req[c].count);
      if (die_req_valid[c] && die_req_ready[c] && die_req[c].op == DieRead &&
          is_gc_buffer(longint'(die_req[c].first.addr)) && is_data_block(int'(die_req[c].block)) &&
          !glitch_victims.exists(int'(die_req[c].block))) begin
        glitch_stray_reads++;
        tb_error($sformatf("ch%0d die%0d: GC read of superblock %0d page %0d, %0d cycles after pwr_fail_i, not a victim at the warning",
                           c, die_req[c].die, die_req[c].block, die_req[c].page, cycle - pf_edge_cycle));
      end
    end
  end
endtask

task automatic glitch_monitor_start();
  glitch_watching = 0;
  glitch_victims.delete();
  glitch_stray_reads = 0;
  glitch_erase_headers = 0;
  if (glitch_running) return;
  glitch_running = 1;
  fork
    glitch_monitor();
  join_none
endtask

// Read the state of every superblock of partition 0, its free count and the
// CLOSED superblocks that meet MIN_GAIN. Back to back, the lookups kept the
// whole block from moving in this geometry, so each scan starts after a short
// pause.
task automatic glitch_scan(ref int states[int], output int victims, output int free, output int eligible);
  victims = 0;
  eligible = 0;
  wait_cycles(GlitchScanGap);
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++) begin
    logic [31:0] state;
    logic [31:0] count;
    logic [31:0] capacity;
    regs.wr(RegSbInfoSel, sb);
    regs.rd(RegSbInfoState, state);
    states[sb] = int'(state[2:0]);
    if (state[2:0] == SbVictim) victims++;
    if (state[2:0] == SbClosed) begin
      regs.rd(RegSbInfoCount, count);
      regs.rd(RegSbInfoCapacity, capacity);
      if (int'(capacity[19:0]) - int'(count[19:0]) >= min_gain_of(cfg)) eligible++;
    end
  end
  read_free(0, free);
endtask

// Superblocks erased at the die ports since bring-up, one ERASE per die
function automatic int glitch_erased();
  return int'(glitch_erase_headers) / (cfg.channels * cfg.dies);
endfunction

function automatic string glitch_list(bit set[int]);
  string text = "";
  foreach (set[sb]) text = {text, $sformatf(" %0d", sb)};
  return text == "" ? " none" : text;
endfunction

// Metadata in superblocks 0 to 9 and one partition of 14 superblocks of 48 units.
// The disabled partition sits on superblock 24, outside both ranges.
function automatic tb_cfg_t glitch_cfg();
  tb_cfg_t c = small_cfg();
  c.dies = 1;
  c.pages = 4;
  c.blocks = 25;
  c.meta_first = 0;
  c.meta_last = 9;
  c.part_enable = '{1, 0};
  c.part_first = '{10, 24};
  c.part_last = '{23, 24};
  c.part_op = '{0, 0};
  c.gc_start = 4;
  c.gc_reserve = 1;
  c.pad_timeout = 256;
  c.ckpt_rate = 8;
  return c;
endfunction

// Overwrites of 1 to 4 units with a FLUSH every 16, until stop is set
task automatic glitch_traffic(int capacity, ref bit stop);
  int n = 0;
  while (!stop) begin
    int units = 1 + $urandom % 4;
    hst.write(0, $urandom % (capacity - units + 1), units);
    n++;
    if (n % 16 == 0 && !stop) hst.flush();
  end
endtask

// A power-fail warning that ends before the reset. GC must choose no victim
// after it, neither while pwr_fail_i is high nor after it falls, and the cut
// that follows must still restore every flushed write. Each attempt raises the
// warning a little later after a choice, so that the bitmap pass of the new
// victim ends at some point of the hold in one of them.
localparam int unsigned GlitchAttempts = 4;
localparam int unsigned GlitchDelayStep = 1_000;

task automatic test_pf_glitch_no_victim();
  tb_cfg_t c = glitch_cfg();
  int capacity;
  int new_victims = 0;
  int stray_reads = 0;
  int late_erases = 0;
  int attempts = 0;
  bit ok;
  strict_rule["write_seq"] = 1;
  strict_rule["pf_erase"] = 1;
  gc_fast_flash();
  pf_monitor_clear();
  bring_up(c);
  glitch_monitor_start();
  capacity = int'(hst.part_capacity[0]);
  tb_note($sformatf("pf_glitch_no_victim: %0d superblocks of %0d units, OP_PCT %0d, capacity %0d, GC_START %0d",
                    cfg.part_last[0] - cfg.part_first[0] + 1, sb_units_of(cfg), cfg.part_op[0], capacity,
                    cfg.gc_start));

  // Fill the capacity and put a whole checkpoint round on flash
  fill_range(0, 0, capacity);
  hst.flush();
  gc_drain();
  complete_round();

  for (int attempt = 0; attempt < GlitchAttempts && errors == 0; attempt++) begin
    int found;
    int reads;
    int erases;
    glitch_attempt(attempt, capacity, attempt * GlitchDelayStep, found, reads, erases);
    attempts++;
    new_victims += found;
    stray_reads += reads;
    late_erases += erases;

    // Cut, mount and read back every flushed unit
    power_cut(-1, $sformatf("attempt %0d, after a warning that ended", attempt));
    cut_mount_round(capacity, $sformatf("pf_glitch_no_victim attempt %0d", attempt), ok, 0);
    if (!ok) return;
  end
  $display("MEASURE pf_glitch_no_victim: %0d attempts, %0d new victims, %0d GC reads outside the victim sets, %0d erase headers after the warnings",
           attempts, new_victims, stray_reads, late_erases);
endtask

// One warning: overwrite until GC has erased two victims and has just chosen
// another with room for one more, wait delay cycles, raise pwr_fail_i for
// GlitchHold cycles and watch GlitchWatch cycles after it falls
task automatic glitch_attempt(int attempt, int capacity, int delay, output int found, output int reads,
                              output int erases);
  int states[int];
  int earlier[int];
  int victims;
  int free;
  int eligible;
  int chosen = -1;
  int scans = 0;
  int erases_base = int'(pf_late_erases);
  bit stop = 0;
  logic [31:0] value;
  longint unsigned start;
  found = 0;
  hst.max_in_flight = 16;
  glitch_victims.delete();
  glitch_stray_reads = 0;
  glitch_reads.delete();

  // Overwrite until the choice, then on for the delay
  glitch_scan(earlier, victims, free, eligible);
  start = cycle;
  fork
    glitch_traffic(capacity, stop);
    begin
      while (chosen < 0 && cycle - start < GlitchArmLimit && errors == 0) begin
        glitch_scan(states, victims, free, eligible);
        scans++;
        if (glitch_erased() >= 2 && victims < 4 && free >= 2 && eligible != 0)
          foreach (states[sb])
            if (states[sb] == int'(SbVictim) && earlier[sb] != int'(SbVictim)) chosen = sb;
        earlier = states;
        if (scans % 200 == 0)
          tb_note($sformatf("attempt %0d: %0d scans, %0d superblocks erased, %0d victims, PART_FREE %0d, %0d CLOSED meet MIN_GAIN",
                            attempt, scans, glitch_erased(), victims, free, eligible));
      end
      if (chosen >= 0) begin
        tb_note($sformatf("attempt %0d: superblock %0d just chosen, %0d victims, PART_FREE %0d, %0d CLOSED meet MIN_GAIN, %0d superblocks erased, warning in %0d cycles",
                          attempt, chosen, victims, free, eligible, glitch_erased(), delay));
        wait_cycles(delay);
        raise_power_fail();
      end

      // Let the traffic thread return, since nothing completes after the warning
      stop = 1;
      hst.max_in_flight = 0;
    end
  join
  if (chosen < 0) begin
    tb_error($sformatf("attempt %0d: GC never chose a victim with room for another (%0d scans)", attempt, scans));
    return;
  end

  // Take the victim set while the warning is high
  glitch_scan(states, victims, free, eligible);
  foreach (states[sb]) if (states[sb] == int'(SbVictim)) glitch_victims[sb] = 1;
  glitch_watching = 1;
  tb_note($sformatf("attempt %0d: victims at the warning:%s, PART_FREE %0d, %0d CLOSED superblocks meet MIN_GAIN",
                    attempt, glitch_list(glitch_victims), free, eligible));

  // Hold the warning, then let it fall without a reset
  while (cycle - pf_edge_cycle + GlitchScanCycles < GlitchHold) glitch_check(states, "rose", found);
  if (cycle - pf_edge_cycle < GlitchHold) wait_cycles(int'(GlitchHold - (cycle - pf_edge_cycle)));
  hif.pwr_fail = 1'b0;
  tb_note($sformatf("attempt %0d: pwr_fail_i falls %0d cycles after it rose, no reset", attempt, cycle - pf_edge_cycle));

  // Watch the window and the die ports while the block stays in the power-fail state
  start = cycle;
  scans = 0;
  while (cycle - start < GlitchWatch) begin
    glitch_check(states, "fell", found);
    scans++;
  end
  regs.rd(RegStatus, value);
  if (value[StatusPowerFail]) tb_error($sformatf("STATUS=%h with POWER_FAIL set after pwr_fail_i fell", value));
  regs.rd(RegIrqStatus, value);
  if (!value[IrqPowerFail]) tb_error($sformatf("IRQ_STATUS=%h without POWER_FAIL", value));
  foreach (glitch_reads[sb])
    tb_note($sformatf("attempt %0d: %0d GC read units of superblock %0d after the warning", attempt, glitch_reads[sb],
                      sb));
  glitch_watching = 0;
  reads = int'(glitch_stray_reads);
  erases = int'(pf_late_erases) - erases_base;
  $display("MEASURE pf_glitch_no_victim: attempt %0d, warning %0d cycles after the choice, %0d scans over %0d cycles after the fall, %0d new victims, %0d GC reads outside the victim set, %0d erase headers after the warning",
           attempt, delay, scans, cycle - start, found, reads, erases);
endtask

// One scan after the warning: no superblock may have become a victim
task automatic glitch_check(ref int states[int], input string moment, inout int found);
  int victims;
  int free;
  int eligible;
  glitch_scan(states, victims, free, eligible);
  foreach (states[sb])
    if (states[sb] == int'(SbVictim) && !glitch_victims.exists(sb)) begin
      tb_error($sformatf("superblock %0d chosen as a victim after pwr_fail_i %s (%0d cycles after it rose)", sb, moment,
                         cycle - pf_edge_cycle));
      glitch_victims[sb] = 1;
      found++;
    end
endtask

// Show the window once, when no command has completed for limit cycles with
// commands in flight, ahead of the stall watchdog
task automatic stall_dump(longint unsigned limit);
  longint unsigned since = cycle;
  int unsigned seen = hst.completions;
  forever begin
    wait_cycles(1000);
    if (hst.completions != seen || hst.in_flight == 0) begin
      seen = hst.completions;
      since = cycle;
    end else if (cycle - since > limit) begin
      tb_note($sformatf("no completion for %0d cycles with %0d commands in flight, failed programs host %0d GC %0d metadata %0d",
                        cycle - since, hst.in_flight, class_fails[ProgClassHost], class_fails[ProgClassGc], class_fails[ProgClassMeta]));
      foreach (hst.pending[i])
        if (i < 8)
          tb_note($sformatf("  pending %0d %s lba %0d units %0d since cycle %0d", hst.pending[i].id,
                            hst.pending[i].opcode.name(), hst.pending[i].lba, hst.pending[i].units,
                            hst.pending[i].submit_cycle));
      dump_superblocks(0);
      return;
    end
  end
endtask

// A host program, the first GC program and a later metadata program fail on
// a partition of eight superblocks at the bound's OP_PCT. Every command must
// complete with SUCCESS or NO_SPACE, reads return the last acknowledged data
// and the valid counts follow the journal.
localparam int unsigned StallCommands = 1_000;
localparam int unsigned StallDrain = 150_000;

task automatic test_gc_fail_stall_repro();
  tb_cfg_t c = tiny_cfg();
  int capacity;
  int meta_later;
  int writes = 0;
  int reads = 0;
  c.pad_timeout = 256;
  c.ckpt_rate = 8;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  dram_lat_min = 20;
  dram_lat_max = 60;
  t_prog = 40;
  t_prog_max = 150;
  bring_up(c);
  capacity = int'(hst.part_capacity[0]);

  // Arm the failures: the third host program, the first GC program and a
  // metadata program a few after the GC failure
  meta_later = 1 + int'($urandom % 8);
  class_programs = '{default: 0};
  class_fail_at[ProgClassHost].push_back(3);
  class_fail_at[ProgClassGc].push_back(1);
  tb_note($sformatf("gc_fail_stall_repro: %0d superblocks of %0d units, OP_PCT %0d, capacity %0d, metadata program %0d after the GC failure fails",
                    cfg.part_last[0] - cfg.part_first[0] + 1, sb_units_of(cfg), cfg.part_op[0], capacity, meta_later));
  fork
    begin
      wait (class_fails[ProgClassGc] != 0);
      class_fail_at[ProgClassMeta].push_back(class_programs[ProgClassMeta] + meta_later);
    end
    stall_dump(StallDrain);
  join_none

  // Fill the capacity with WRITEs of up to 8 units
  for (int lba = 0; lba < capacity; lba += 8) hst.write(0, lba, (capacity - lba) < 8 ? (capacity - lba) : 8);
  gc_drain(StallDrain);
  tb_note($sformatf("gc_fail_stall_repro: fill done at cycle %0d, failed programs host %0d GC %0d metadata %0d",
                    cycle, class_fails[ProgClassHost], class_fails[ProgClassGc], class_fails[ProgClassMeta]));

  // Overwrite 1 to 4 units with random hints and read among them, 16 commands in flight
  hst.max_in_flight = 16;
  for (int i = 0; i < StallCommands && errors == 0; i++) begin
    int units = 1 + $urandom % 4;
    int lba = $urandom % (capacity - units + 1);
    if ($urandom % 100 < 70) begin
      hst.write(0, lba, units, $urandom % 3);
      writes++;
    end else begin
      hst.read(0, lba, units);
      reads++;
    end
    if (i % 200 == 199)
      tb_note($sformatf("gc_fail_stall_repro: %0d commands, %0d in flight, failed programs host %0d GC %0d metadata %0d",
                        i + 1, hst.in_flight, class_fails[ProgClassHost], class_fails[ProgClassGc], class_fails[ProgClassMeta]));
  end
  hst.flush();
  gc_drain(StallDrain);
  tb_note($sformatf("gc_fail_stall_repro: %0d WRITEs and %0d READs done at cycle %0d, failed programs host %0d GC %0d metadata %0d",
                    writes, reads, cycle, class_fails[ProgClassHost], class_fails[ProgClassGc], class_fails[ProgClassMeta]));
  if (hst.in_flight != 0) return;

  // Every failure must have happened, and every status be SUCCESS or NO_SPACE
  for (int k = 0; k < 3; k++)
    if (class_fails[k] != 1)
      tb_error($sformatf("class %0d: %0d programs failed, 1 expected (%0d programs seen)", k, class_fails[k],
                         class_programs[k]));
  foreach (hst.status_seen[st])
    if (st != StSuccess && st != StNoSpace) tb_error($sformatf("%0d completions with status %02h", hst.status_seen[st], st));
  $display("MEASURE gc_fail_stall_repro: %0d completions, %0d NO_SPACE, %0d victims", hst.completions,
           hst.status_seen.exists(StNoSpace) ? hst.status_seen[StNoSpace] : 0, victim_log.size());

  // Counts against the journal, then every unit read back
  wait_gc_idle(30_000, 1_000_000);
  check_superblocks(0, 0);
  check_map_dram();
  for (int lba = 0; lba < capacity; lba += 32) hst.read(0, lba, (capacity - lba) < 32 ? (capacity - lba) : 32);
  gc_drain(StallDrain);
endtask

// Both partitions of eight superblocks at the bound's OP_PCT, filled and then
// written at random. The data never exceeds either capacity, so every WRITE
// must succeed.
localparam int unsigned NoSpaceCommands = 150;

task automatic test_open_sb_nospace_repro();
  tb_cfg_t c = tiny_cfg();
  int capacity[2];
  int counts[4];
  c.part_enable = '{1, 1};
  c.part_policy = '{0, 1};
  c.pad_timeout = 256;
  c.ckpt_rate = 8;
  c = tiny_cfg_fit(c);
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(c);
  for (int p = 0; p < 2; p++) capacity[p] = int'(hst.part_capacity[p]);
  tb_note($sformatf("open_sb_nospace_repro: OP_PCT %0d and %0d, capacities %0d and %0d, GC_START %0d",
                    cfg.part_op[0], cfg.part_op[1], capacity[0], capacity[1], cfg.gc_start));

  // Fill both capacities with WRITEs of 16 units and random hints
  hst.max_in_flight = 48;
  for (int p = 0; p < 2; p++)
    for (int lba = 0; lba < capacity[p]; lba += 16)
      hst.write(p, lba, (capacity[p] - lba) < 16 ? (capacity[p] - lba) : 16, $urandom % 3, StSuccess);
  gc_drain(1_000_000);
  tb_note($sformatf("open_sb_nospace_repro: fill done at cycle %0d", cycle));

  // Short WRITEs, READs and a few TRIMs across both partitions
  counts = '{default: 0};
  for (int i = 0; i < NoSpaceCommands; i++) begin
    int p = $urandom % 2;
    int r = $urandom % 100;
    int units = r < 40 ? 1 : 1 + $urandom % 4;
    int lba = $urandom % (capacity[p] - units + 1);
    if (r < 65) begin
      hst.write(p, lba, units, $urandom % 3, StSuccess);
      counts[0]++;
    end else if (r < 93) begin
      hst.read(p, lba, units);
      counts[1]++;
    end else begin
      hst.trim(p, lba, units);
      counts[2]++;
    end
  end
  hst.flush();
  gc_drain(1_000_000);
  $display("MEASURE open_sb_nospace_repro: %0d WRITEs, %0d READs and %0d TRIMs, %0d NO_SPACE completions", counts[0],
           counts[1], counts[2], hst.status_seen.exists(StNoSpace) ? hst.status_seen[StNoSpace] : 0);

  // Counts against the journal
  wait_gc_idle(30_000, 1_000_000);
  check_superblocks(0, 0);
  check_map_dram();
endtask

// The superblock window read back to back while overwrites run. The window
// can be used at any time, so every command must still complete, and each
// lookup must still answer within its 16 cycles.
localparam int unsigned PollWrites = 400;
localparam int unsigned PollDrain = 150_000;

task automatic test_window_poll_traffic();
  tb_cfg_t c = glitch_cfg();
  int capacity;
  int lookups = 0;
  bit stop = 0;
  longint unsigned start;
  gc_fast_flash();
  bring_up(c);
  capacity = int'(hst.part_capacity[0]);
  fill_range(0, 0, capacity);
  hst.flush();
  gc_drain();
  hst.max_in_flight = 16;

  // Overwrite 1 to 4 units while a second thread reads every superblock's state in turn
  start = cycle;
  window_check = 1'b1;
  window_worst = 0;
  fork
    begin
      for (int i = 0; i < PollWrites && errors == 0; i++) begin
        int units = 1 + $urandom % 4;
        hst.write(0, $urandom % (capacity - units + 1), units);
        if (i % 100 == 99) tb_note($sformatf("window_poll_traffic: %0d WRITEs, %0d lookups", i + 1, lookups));
      end
      hst.flush();
      gc_drain(PollDrain);
      stop = 1;
    end
    while (!stop) begin
      int free;
      for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0] && !stop; sb++) begin
        logic [31:0] state;
        regs.wr(RegSbInfoSel, sb);
        regs.rd(RegSbInfoState, state);
        lookups++;
      end
      read_free(0, free);
    end
  join
  window_check = 1'b0;
  $display("MEASURE window_poll_traffic: %0d WRITEs completed with %0d window lookups in %0d cycles, longest lookup %0d cycles",
           PollWrites, lookups, cycle - start, window_worst);
  check_superblocks(0, 0);
endtask

task automatic run_gc_pf_test(string name, output bit found);
  found = 1;
  case (name)
    "pf_glitch_no_victim", "pf_glitch_no_victim_strict": test_pf_glitch_no_victim();
    "gc_fail_stall_repro": test_gc_fail_stall_repro();
    "open_sb_nospace_repro": test_open_sb_nospace_repro();
    "window_poll_traffic": test_window_poll_traffic();
    default: found = 0;
  endcase
endtask
