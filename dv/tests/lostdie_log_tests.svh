// Metadata log with a die lost in every metadata superblock

localparam int unsigned LostDieRounds = 4;
localparam int unsigned LostDieMountCuts = 3;
localparam int unsigned LostDieCutPercent = 70;
localparam int unsigned LostDieCutSpan = 1_500;
localparam int unsigned LostDieTailSpread = 30_000;
localparam int unsigned LostDieRoundLimit = 2_000_000;

// Cuts of the running test, for the report of a stop
string lostdie_cuts;

function automatic void lostdie_note_cut(string what);
  lostdie_cuts = {lostdie_cuts, lostdie_cuts == "" ? "" : ", ", $sformatf("%s at cycle %0d", what, cycle)};
  ml3_case = $sformatf("seed %0d, %s", seed, lostdie_cuts);
endfunction

// Terms of the format rule for the running configuration
function automatic string lostdie_rule_text(tb_cfg_t c);
  longint dies = c.channels * c.dies;
  longint kept = dies - (c.planes == 1 ? 2 : 1);
  longint per_sb = kept * c.pages;
  longint items = ml2_round(c);
  longint programs = 2 * ((items + 8 + 3) / 4) + 2;
  return $sformatf("N %0d, per_sb %0d, programs %0d, K %0d", items, per_sb, programs, ml2_round_sbs(c));
endfunction

// Random commands of 1 to 4 units in batches of 40 to 79
task automatic lostdie_traffic(int unsigned window);
  forever random_traffic(40 + int'($urandom % 40), int'(window), 4, 45, 25, 15, 15);
endtask

// Format at the smallest range, then fail the first program of the die of
// channel 0 in every metadata superblock and fill the window
task automatic lostdie_start(output int unsigned window, output bit ok);
  tb_cfg_t c;
  ok = 0;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  dram_lat_min = 20;
  dram_lat_max = 60;
  ml2_pick_range(0, c);
  if (ml2_range == 0) return;
  track_start();
  pf_monitor_clear();
  cut_monitor_start();
  ml2_monitor_start();
  tb_note($sformatf("configuration: %s", ml2_describe(fit_space_bound(c))));
  tb_note($sformatf("format rule: %s, metadata 0 to %0d", lostdie_rule_text(fit_space_bound(c)), ml2_range - 1));
  bring_up(c);
  fail_meta_channel = 0;
  tb_note("the first program of the die of channel 0 in each metadata superblock fails from now on");
  hst.max_in_flight = 24;
  window = hst.part_capacity[0] / 3;
  fill_window(window);
  ok = 1;
endtask

// Traffic until a whole round of copies is on flash, then on for a seeded
// while, and a cut
task automatic lostdie_round_traffic(int unsigned window, string label, output bit ok);
  int unsigned round_size = int'(ml2_round(cfg));
  int unsigned base = track_copies_done;
  int unsigned tail = $urandom % LostDieTailSpread;
  longint unsigned start = cycle;
  fork
    begin
      fork
        lostdie_traffic(window);
      join_none
      while (track_copies_done - base < round_size && cycle - start < LostDieRoundLimit) @(negedge clk);
      if (track_copies_done - base >= round_size) wait_cycles(int'(tail));
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  ok = track_copies_done - base >= round_size;
  if (!ok) begin
    tb_error($sformatf("%s: %0d of %0d copies of a round on flash after %0d cycles", label, track_copies_done - base,
                       round_size, LostDieRoundLimit));
    return;
  end
  tb_note($sformatf("%s: round of %0d copies on flash after %0d cycles, cut %0d cycles later, %0d completions, stream in superblock %0d with %0d erased ahead",
                    label, round_size, cycle - start - tail, tail, hst.completions, track_meta_block,
                    meta_free_count()));
  lostdie_note_cut($sformatf("%s cut in traffic", label));
  power_cut(-1, {label, ", in traffic"});
endtask

// Start a mount and cut it within LostDieCutSpan cycles of its first metadata program
task automatic lostdie_cut_mount(string label, output bit ok);
  bit seen;
  mount_start();
  cut_arm(CutOnMetaProgram);
  cut_wait_event(int'($urandom % LostDieCutSpan), CutMountLimit, label, seen);
  ok = seen;
  if (!seen) begin
    tb_error($sformatf("%s: no metadata program within %0d cycles of the mount start", label, CutMountLimit));
    return;
  end
  tb_note($sformatf("%s: cut %0d cycles into the mount, %s", label, cycle - mount_start_cycle,
                    mount_irq_armed ? "READY still low" : "after READY"));
  mount_irq_armed = 0;
  lostdie_note_cut(label);
  power_cut(-1, label);
endtask

// Let a mount run to READY and read both partitions back against the model
task automatic lostdie_settle(int unsigned window, string label, output bit ok);
  cut_mount(ok);
  if (!ok) return;
  read_back_all = 1;
  read_back(window, label);
  check_replay_prefix(label);
  restore_models(label);
  read_back_all = 0;
  $display("MEASURE %s: %s took %0d cycles, %0d units read back", test_name, label, mount_cycles, back_gen.size());
endtask

// Rounds of traffic through a whole checkpoint round, a cut, up to three
// cuts early in the mounts after it, a mount left alone and a read-back.
// Every metadata superblock loses the die of channel 0 in its first program
// after the format, which the format rule allows. LOSTDIE_ROUNDS sets the
// number of rounds.
task automatic test_lostdie_log();
  int unsigned window;
  int unsigned rounds = LostDieRounds;
  int unsigned mount_cuts = 0;
  bit ok;
  void'($value$plusargs("LOSTDIE_ROUNDS=%d", rounds));
  lostdie_cuts = "";
  ml3_case = $sformatf("seed %0d, before the first cut", seed);

  // Let the forked threads start before the first reset
  wait_cycles(1);
  fork
    ml3_stop_report();
  join_none
  lostdie_start(window, ok);
  if (!ok) return;

  for (int unsigned round = 1; round <= rounds; round++) begin
    string label = $sformatf("round %0d", round);
    int unsigned in_row = 0;
    tb_note($sformatf("%s starts, %0d completions so far", label, hst.completions));
    lostdie_round_traffic(window, label, ok);
    if (!ok) return;

    // Cut early in each mount with a chance of 0.7, up to three in a row
    while (in_row < LostDieMountCuts && ($urandom % 100) < LostDieCutPercent) begin
      in_row++;
      lostdie_cut_mount($sformatf("%s, mount cut %0d", label, in_row), ok);
      if (!ok) return;
    end
    mount_cuts += in_row;
    tb_note($sformatf("%s: %0d mounts cut early, the next one runs to READY", label, in_row));
    lostdie_settle(window, $sformatf("%s, mount after %0d cuts", label, in_row + 1), ok);
    if (!ok) return;
    tb_note($sformatf("%s done: %0d metadata programs failed so far (%s)", label, fail_meta_taken.size(), ml3_case));
  end

  // Traffic after the last mount must complete, and the log must reclaim
  ml2_traffic_after(window, "after the last round", ok);
  if (!ok) return;
  if (fail_meta_taken.size() == 0) tb_error("no metadata program failed, the test lost no die");
  if (errors == 0)
    $display("MEASURE %s: metadata 0 to %0d, die of channel 0 lost in %0d metadata superblocks, %0d rounds with %0d mount cuts, every command completed and every flushed write read back",
             test_name, ml2_range - 1, fail_meta_taken.size(), rounds, mount_cuts);
endtask

task automatic run_lostdie_log_test(string name, output bit found);
  found = 1;
  if (ml2_named(name, "lostdie_log_")) test_lostdie_log();
  else found = 0;
endtask
