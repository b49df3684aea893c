// Cuts early in a mount's hold

localparam int HoldCutOpen = 61;
localparam int unsigned HoldCutTraffic = 400_000;

// Four metadata superblocks that keep die 0 on each channel, of which 62 and
// 63 keep channel 0 alone and hold 32 units each. A round of 36 items then
// needs both small superblocks when a mount restarts in 62 with 60 in use.
function automatic tb_cfg_t holdcut_cfg();
  tb_cfg_t c = short_log_cfg();
  c.ckpt_rate = 1;
  c.part_enable = '{1, 1};
  c.part_first = '{0, 8};
  c.part_last = '{7, 28};
  for (int sb = 62; sb <= 63; sb++)
    for (int p = 0; p < c.planes; p++) factory_bad[block_key(1, 0, p, sb)] = 1;
  return c;
endfunction

// Start a mount and return once it holds with the given number of copies of
// the new epoch on flash, or once it has ended. A mount that is not held
// appends its EPOCH record before any copy, so copies without a journal
// program mark the hold.
task automatic holdcut_watch(int unsigned target, output bit held);
  logic [31:0] status;
  int unsigned copies_base;
  int unsigned journal_base;
  held = 0;
  mount_start();
  copies_base = track_copies_done;
  journal_base = track_journal_done;
  do begin
    wait_cycles(100);
    regs.rd(RegStatus, status);
    if (status[StatusMountBusy] && track_copies_done - copies_base >= target && track_journal_done == journal_base)
      held = 1;
  end while (!held && status[StatusMountBusy] && track_journal_done == journal_base &&
             cycle - mount_start_cycle < CutMountLimit);
  if (held)
    tb_note($sformatf("mount holds in metadata superblock %0d with %0d copies on flash after %0d cycles",
                      track_meta_block, track_copies_done - copies_base, cycle - mount_start_cycle));
endtask

// Traffic until the metadata stream opens the superblock before the two
// small ones while they are erased, and on for a short while in it
task automatic holdcut_traffic(int unsigned window, string label, output bit reached);
  int unsigned opens = track_meta_opens;
  int unsigned more = 1_000 + $urandom % 2_000;
  longint unsigned start = cycle;
  reached = 0;
  fork
    begin
      fork
        cut_traffic(window);
      join_none
      while (!reached && cycle - start < HoldCutTraffic) begin
        @(negedge clk);
        reached = (track_meta_opens != opens) && (track_meta_block == HoldCutOpen) && (meta_free_count() == 2);
        opens = track_meta_opens;
      end
      if (reached) begin
        start = cycle;
        while (track_meta_block == HoldCutOpen && cycle - start < more) @(negedge clk);
      end
      disable fork;
    end
  join
  if (reached)
    tb_note($sformatf("%s: cut with the stream in superblock %0d, %0d erased ahead", label, track_meta_block,
                      meta_free_count()));
endtask

// Wait for the mount to reach READY, then read back, run traffic that must
// complete and read back again
task automatic holdcut_finish(int unsigned window, string label, output bit ok);
  logic [31:0] status;
  ok = 0;
  do begin
    wait_cycles(500);
    regs.rd(RegStatus, status);
  end while (status[StatusMountBusy] && cycle - mount_start_cycle < CutMountLimit);
  if (status[StatusMountBusy]) begin
    tb_error($sformatf("%s: mount still busy after %0d cycles with the stream in superblock %0d, STATUS=%h", label,
                       CutMountLimit, track_meta_block, status));
    cut_dump_superblocks();
    return;
  end
  hold_read_back(window, label, ok);
  if (!ok) return;

  // Check that commands complete after the mount
  read_back_all = 1;
  random_traffic(24, int'(window), cut_mix.max_units, cut_mix.pct_write, cut_mix.pct_read, cut_mix.pct_trim,
                 cut_mix.pct_flush);
  hst.flush();
  hst.drain();
  if (hst.in_flight != 0) begin
    tb_error($sformatf("%s: %0d commands stuck after the mount", label, hst.in_flight));
    cut_dump_superblocks();
    read_back_all = 0;
    ok = 0;
    return;
  end
  read_back(window, {label, ", after traffic"}, 1);
  read_back_all = 0;
endtask

// Cuts early in holds that need both small metadata superblocks. Each round
// cuts while the stream has just opened superblock 61 with 62 and 63 erased
// and 60 in use, so the mount restarts in 62 and holds. Every hold is then cut
// after its first few copies, up to HOLDCUT_CUTS times in a row, and the last
// mount must reach READY, restore every flushed write and complete traffic.
task automatic test_holdcut();
  int unsigned window = 256;
  int unsigned rounds = 1;
  int unsigned hold_cuts = 2;
  int unsigned held_total = 0;
  bit ok;
  tb_cfg_t c = holdcut_cfg();
  void'($value$plusargs("HOLDCUT_ROUNDS=%d", rounds));
  void'($value$plusargs("HOLDCUT_CUTS=%d", hold_cuts));
  strict_rule["write_seq"] = 1;
  strict_rule["journal_slot"] = 1;
  gc_fast_flash();
  cut_mix = '{32, 80, 15, 0, 5};
  track_start();
  pf_monitor_clear();
  bring_up(c);
  cut_monitor_start();
  fill_window(window);
  tb_note($sformatf("checkpoint round of %0d items", round_items(cfg)));

  for (int round = 0; round < rounds; round++) begin
    string label = $sformatf("round %0d", round);
    int unsigned cuts = 0;
    bit reached;
    bit held;

    // Cut with the stream early in 61
    holdcut_traffic(window, label, reached);
    if (!reached) begin
      tb_error($sformatf("%s: the stream did not open superblock %0d with two erased ahead within %0d cycles", label,
                         HoldCutOpen, HoldCutTraffic));
      return;
    end
    power_cut(-1, label);

    // Cut every hold after its first copies, then let the mount run
    holdcut_watch(1 + $urandom % 3, held);
    while (held && cuts < hold_cuts) begin
      cuts++;
      held_total++;
      mount_irq_armed = 0;
      power_cut(-1, $sformatf("%s, hold %0d", label, cuts));
      holdcut_watch(1 + $urandom % 3, held);
    end
    if (cuts == 0) begin
      tb_error($sformatf("%s: the mount after the cut did not hold", label));
      return;
    end
    tb_note($sformatf("%s: %0d cuts in holds, the last mount runs on", label, cuts));
    holdcut_finish(window, label, ok);
    if (!ok) return;
  end
  $display("MEASURE holdcut: %0d rounds, %0d cuts early in holds, every round read back after traffic", rounds,
           held_total);
endtask

task automatic run_holdcut_test(string name, output bit found);
  found = 1;
  if (name == "holdcut" || (name.len() > 8 && name.substr(0, 7) == "holdcut_")) test_holdcut();
  else found = 0;
endtask
