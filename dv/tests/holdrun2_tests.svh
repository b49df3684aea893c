// Runs of cuts early in mount holds

localparam int unsigned Hold2Attempts = 6;
localparam int unsigned Hold2EarlyFrom = 20;
localparam int unsigned Hold2EarlySpan = 500;
localparam int unsigned Hold2LateMargin = 3;
localparam int unsigned Hold2OpenWait = 4_000_000;
localparam int unsigned Hold2SmallWindow = 1_024;
localparam int unsigned Hold2CkptRate = 8;

typedef enum int {
  Hold2Early,
  Hold2Late
} hold2_cut_e;

bit          hold2_small;
int unsigned hold2_run_length;
int unsigned hold2_longest;
int unsigned hold2_breaks;
int unsigned hold2_in_hold;
string       hold2_cuts_text;

// ---------------------------------------------------------------------------
// Configuration and start
// ---------------------------------------------------------------------------

// The small test geometry with CKPT_RATE 8 at its smallest range of five
// metadata superblocks, or the two-die, four-page shape of ml2_cfg at the
// smallest range that FORMAT accepts
task automatic hold2_pick_range(bit small_geometry, output tb_cfg_t c, output bit ok);
  logic [31:0] status;
  bit accepted;
  ok = 0;
  if (!small_geometry) begin
    holdrun_pick_range(0, c, ok);
    return;
  end
  c = small_cfg();
  c.ckpt_rate = Hold2CkptRate;
  ml2_format_answer(c, accepted, status);
  if (!accepted) begin
    tb_error($sformatf("FORMAT refused metadata %0d to %0d of the small test geometry: STATUS=%h", c.meta_first,
                       c.meta_last, status));
    return;
  end
  ml2_range = c.meta_last - c.meta_first + 1;
  c = fit_space_bound(c);
  tb_note($sformatf("metadata %0d to %0d, round of %0d items", c.meta_first, c.meta_last, round_items(c)));
  ok = 1;
endtask

// Format, arm the metadata program failure, fill the window and run traffic
// through the first round
task automatic hold2_setup(bit small_geometry, bit lose, output int unsigned window, output bit ok);
  tb_cfg_t c;
  longint unsigned start;
  int unsigned round_size;
  hold2_small = small_geometry;
  holdrun_case = $sformatf("seed %0d", seed);

  // Let the forked threads of the testbench start before the first reset
  wait_cycles(1);
  fork
    ml3_stop_report();
  join_none
  hold2_pick_range(small_geometry, c, ok);
  if (!ok) return;
  ok = 0;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  track_start();
  pf_monitor_clear();
  cut_monitor_start();
  ml2_monitor_start();
  holdrun_monitor_start();
  tb_note($sformatf("configuration: %s", ml2_describe(c)));
  bring_up(c);

  // Fail the first program of each metadata superblock on die 0 of channel 0
  if (lose) begin
    fail_meta_channel = 0;
    tb_note($sformatf("the first program on die 0 of channel 0 in each of metadata superblocks %0d to %0d fails",
                      cfg.meta_first, cfg.meta_last));
  end
  ml3_cut_cycles.delete();
  hst.max_in_flight = 24;
  window = hst.part_capacity[0] / 3;
  if (small_geometry && window > Hold2SmallWindow) window = Hold2SmallWindow;
  fill_window(window);

  // Run traffic through the first round
  round_size = round_items(cfg);
  start = cycle;
  fork
    begin
      fork
        ml2_traffic(window);
      join_none
      while (ckpt_on_flash.size() < round_size && cycle - start < Ml2RoundWait) @(negedge clk);
      wait_cycles(int'($urandom % Ml3RoundSpread));
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  tb_note($sformatf("%0d of %0d checkpoint items on flash, %0d metadata programs, window of %0d units",
                    ckpt_on_flash.size(), round_size, ml2_meta_programs, window));
  if (ckpt_on_flash.size() < round_size) begin
    tb_error("the first checkpoint round never reached flash");
    return;
  end
  strict_rule["journal_slot"] = 1;
  ok = 1;
endtask

// ---------------------------------------------------------------------------
// Steps
// ---------------------------------------------------------------------------

// Traffic until the metadata stream opens a superblock, then a cut once its
// first program has been answered. The superblock before it then still waits
// for its round, so the next mount finds two superblocks in use.
task automatic hold2_cut_open(int unsigned window, string label);
  longint unsigned start = cycle;
  int unsigned opens = track_meta_opens;
  bit seen = 0;
  fork
    begin
      fork
        ml2_traffic(window);
      join_none
      while (!seen && cycle - start < Hold2OpenWait) begin
        @(negedge clk);
        seen = track_meta_opens != opens;
      end
      if (seen) wait_cycles(int'(t_prog + 200 + $urandom % 3_000));
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  tb_note($sformatf("%s: %s, stream in superblock %0d with %0d erased ahead", label,
                    seen ? "metadata superblock opened" : "no metadata superblock opened", track_meta_block,
                    meta_free_count()));
  holdrun_note_case($sformatf("%s at cycle %0d", label, cycle));
  holdrun_mounting = 0;
  power_cut(-1, label);
endtask

// Start a mount and follow it until it holds, restarts without a hold
// (plain) or ends
task automatic hold2_watch(string label, output bit held, output bit plain);
  logic [31:0] status;
  held = 0;
  plain = 0;
  holdrun_restart_cycle = 0;
  holdrun_restart_block = -1;
  holdrun_ring_cycle = 0;
  holdrun_ready_cycle = 0;
  holdrun_copies = 0;
  holdrun_copies_done = 0;
  holdrun_blocks.delete();
  holdrun_epoch = -1;
  holdrun_close_reads = 0;
  holdrun_epoch_low = holdrun_intact_epoch() + 1;
  holdrun_epoch_high = holdrun_epoch_sent + 1;
  mount_start();
  holdrun_mounting = 1;
  while (holdrun_mounting && cycle - mount_start_cycle < HoldrunWatchLimit) begin
    wait_cycles(20);
    if (holdrun_ring_cycle != 0) begin
      plain = 1;
      break;
    end
    if (!holdrun_holding()) continue;
    regs.rd(RegStatus, status);
    if (holdrun_ring_cycle != 0) begin
      plain = 1;
      break;
    end
    if (status[StatusReady] || !status[StatusMountBusy]) begin
      tb_error($sformatf("%s: STATUS=%h with copies of the hold on the die ports and no journal record", label,
                         status));
      return;
    end
    held = 1;
    break;
  end
  if (held)
    tb_note($sformatf("%s: hold seen %0d cycles into the mount, restart in superblock %0d at cycle %0d, copies of epoch %0d labelled %0d",
                      label, cycle - mount_start_cycle, holdrun_restart_block, holdrun_restart_cycle, holdrun_epoch,
                      holdrun_label));
  else if (plain)
    tb_note($sformatf("%s: journal restarted without a hold %0d cycles into the mount", label,
                      cycle - mount_start_cycle));
  else if (holdrun_mounting)
    tb_error($sformatf("%s: mount neither held nor ended in %0d cycles", label, HoldrunWatchLimit));
endtask

// Cut a mount that restarted without a hold a seeded few hundred cycles
// after its first metadata program has been answered. Its restart superblock
// then joins the superblocks in use, so the next mount has less room.
task automatic hold2_cut_plain(string label);
  longint unsigned start = cycle;
  longint unsigned first = holdrun_restart_cycle;
  longint unsigned at;
  int unsigned programs = ml2_meta_programs;

  // The EPOCH record can wait in its unit past READY, so take the first
  // metadata program from the counts of the port monitor as well
  while (first == 0 && cycle - start < HoldrunWatchLimit) begin
    @(negedge clk);
    if (holdrun_restart_cycle != 0) first = holdrun_restart_cycle;
    else if (ml2_meta_programs != programs) first = cycle;
  end
  at = first + t_prog + Hold2EarlyFrom + $urandom % Hold2EarlySpan;
  while (cycle < at) @(negedge clk);
  tb_note($sformatf("%s: cut %0d cycles after the first metadata program of a mount without a hold, %s", label,
                    cycle - first, mount_irq_armed ? "READY low" : "after READY"));
  holdrun_note_case($sformatf("%s at cycle %0d", label, cycle));
  holdrun_mounting = 0;
  mount_irq_armed = 0;
  power_cut(-1, label);
endtask

// Cut power until a mount holds: first in traffic, then early in each mount
// that restarts without a hold
task automatic hold2_reach_hold(int unsigned window, string label, output bit ok);
  bit held;
  bit plain = 0;
  ok = 0;
  for (int attempt = 1; attempt <= Hold2Attempts; attempt++) begin
    string what = $sformatf("%s, try %0d", label, attempt);
    if (plain) hold2_cut_plain({what, ", cut early in a mount"});
    else if (hold2_small) hold2_cut_open(window, {what, ", cut after an open"});
    else holdrun_cut_short(window, {what, ", cut while short"}, attempt % 2 == 1);
    hold2_watch({what, ", mount"}, held, plain);
    if (held) begin
      ok = 1;
      return;
    end
    if (plain) continue;
    if (holdrun_mounting) return;
    holdrun_settle(window, {what, ", mount without a hold"}, ok);
    if (!ok) return;
    ok = 0;
  end
  tb_error($sformatf("%s: no mount held in %0d tries", label, Hold2Attempts));
endtask

// Cut a hold that has been seen: early, a seeded few hundred cycles after its
// first metadata program, or late, a few copies before the number that the
// last whole hold sent. Returns whether the cut fell in the hold.
task automatic hold2_cut(hold2_cut_e kind, int unsigned round_size, string label, output bit in_hold);
  int unsigned expected = holdrun_last_copies != 0 ? holdrun_last_copies : round_size;
  int unsigned target = expected > Hold2LateMargin + 1 ? expected - 1 - $urandom % Hold2LateMargin : 1;
  longint unsigned at = holdrun_restart_cycle + Hold2EarlyFrom + $urandom % Hold2EarlySpan;
  longint unsigned start = cycle;
  string where;

  // Wait for the point in the hold
  if (kind == Hold2Early) begin
    while (holdrun_holding() && cycle < at) @(negedge clk);
  end else begin
    while (holdrun_holding() && holdrun_copies < target && cycle - start < HoldrunWatchLimit) @(negedge clk);
  end
  in_hold = holdrun_mounting && holdrun_ring_cycle == 0;
  if (!mount_irq_armed) where = "after READY";
  else if (holdrun_ring_cycle != 0) where = $sformatf("%0d cycles after the first journal record", cycle - holdrun_ring_cycle);
  else where = "in the hold";
  tb_note($sformatf("%s: %s cut %s, %0d cycles after the first metadata program, %0d copies sent (%0d answered%s) to superblocks %s",
                    label, kind == Hold2Early ? "early" : "late", where, cycle - holdrun_restart_cycle, holdrun_copies,
                    holdrun_copies_done, kind == Hold2Late ? $sformatf(", target %0d of about %0d", target, expected) : "",
                    holdrun_blocks_text()));
  holdrun_note_case($sformatf("%s at cycle %0d (%s %s, +%0d cycles, %0d copies sent, %0d answered)", label, cycle,
                              kind == Hold2Early ? "early" : "late", where, cycle - holdrun_restart_cycle,
                              holdrun_copies, holdrun_copies_done));
  hold2_cuts_text = {hold2_cuts_text, hold2_cuts_text == "" ? "" : " ",
                     $sformatf("%s+%0d/%0d", kind == Hold2Early ? "E" : "L", cycle - holdrun_restart_cycle,
                               holdrun_copies)};
  holdrun_cut_answered = holdrun_copies_done;
  holdrun_mounting = 0;
  mount_irq_armed = 0;
  power_cut(-1, label);
endtask

// ---------------------------------------------------------------------------
// Test
// ---------------------------------------------------------------------------

// A run of HOLD2_CUTS cuts (3 to 8 when not given), each in the hold of the
// mount before it, then a mount left alone that must reach READY, restore
// every flushed write and complete traffic. HOLD2_WHERE picks the cuts: early
// (every cut early), late (every cut near the end of its hold) or mixed (early
// cuts and a late last one). A mount after a cut that ends without a hold
// breaks the run, which then goes on from a new hold.
task automatic test_hold2_run(bit small_geometry, bit lose);
  int unsigned window;
  int unsigned round_size;
  int wanted = 3 + int'($urandom % 6);
  string placing = "early";
  hold2_cut_e kinds[$];
  string plan = "";
  bit late = 0;
  bit held;
  bit plain;
  bit in_hold;
  bit ok;
  void'($value$plusargs("HOLD2_CUTS=%d", wanted));
  void'($value$plusargs("HOLD2_WHERE=%s", placing));
  hold2_run_length = 0;
  hold2_longest = 0;
  hold2_breaks = 0;
  hold2_in_hold = 0;
  hold2_cuts_text = "";
  for (int i = 0; i < wanted; i++) begin
    hold2_cut_e kind = Hold2Early;
    if (placing == "late" || (placing == "mixed" && i == wanted - 1)) kind = Hold2Late;
    late = late || kind == Hold2Late;
    kinds.push_back(kind);
    plan = {plan, i == 0 ? "" : ", ", kind.name()};
  end
  tb_note($sformatf("run of %0d cuts in holds, %s geometry, %s: %s", wanted, small_geometry ? "small" : "two-die",
                    lose ? "die 0 of channel 0 fails its first program in each metadata superblock" : "every die good",
                    plan));
  hold2_setup(small_geometry, lose, window, ok);
  if (!ok) return;
  round_size = round_items(cfg);

  // Let one hold run to its end, to learn how many copies it sends
  if (late) begin
    hold2_reach_hold(window, "first hold", ok);
    if (!ok) return;
    holdrun_settle(window, "first hold left alone", ok);
    if (!ok) return;
  end

  hold2_reach_hold(window, "run", ok);
  if (!ok) return;
  foreach (kinds[i]) begin
    string label = $sformatf("cut %0d of the run", i + 1);
    if (i != 0) begin
      hold2_watch($sformatf("mount after cut %0d", i), held, plain);
      if (!held && !plain && holdrun_mounting) return;
      if (!held) begin
        tb_note($sformatf("mount after cut %0d ended without a hold, the run of %0d cuts in holds breaks", i,
                          hold2_run_length));
        hold2_breaks++;
        hold2_run_length = 0;
        holdrun_settle(window, $sformatf("mount after cut %0d", i), ok);
        if (!ok) return;
        hold2_reach_hold(window, $sformatf("hold for cut %0d", i + 1), ok);
        if (!ok) return;
      end
    end
    hold2_cut(kinds[i], round_size, label, in_hold);
    if (in_hold) begin
      hold2_in_hold++;
      hold2_run_length++;
      if (hold2_run_length > hold2_longest) hold2_longest = hold2_run_length;
    end else begin
      tb_note($sformatf("%s fell after the hold had ended", label));
      hold2_run_length = 0;
    end
  end

  // The mount after the run is left alone
  hold2_watch("mount after the run", held, plain);
  if (!held && !plain && holdrun_mounting) return;
  holdrun_settle(window, "mount after the run", ok);
  if (!ok) return;
  $display("MEASURE %s: metadata %0d to %0d, %s, %0d cuts (%s) with %0d in holds, longest run %0d, %0d breaks, failed metadata programs %0d, superblocks that lost die 0 of channel 0 %0d (%s)",
           test_name, cfg.meta_first, cfg.meta_last, lose ? "die 0 of channel 0 failing" : "every die good", wanted,
           hold2_cuts_text, hold2_in_hold, hold2_longest, hold2_breaks, stat_prog_fails, fail_meta_taken.size(),
           holdrun_case);
  if (hold2_longest < wanted)
    tb_error($sformatf("the longest run of cuts each in the hold of the mount before it was %0d, %0d wanted",
                       hold2_longest, wanted));
endtask

task automatic run_holdrun2_test(string name, output bit found);
  found = 1;
  if (ml2_named(name, "hold2_small_fail_")) test_hold2_run(1, 1);
  else if (ml2_named(name, "hold2_small_")) test_hold2_run(1, 0);
  else if (ml2_named(name, "hold2_pair_fail_")) test_hold2_run(0, 1);
  else if (ml2_named(name, "hold2_pair_")) test_hold2_run(0, 0);
  else found = 0;
endtask
