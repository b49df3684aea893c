// Metadata log room after cuts

localparam int unsigned MetalogDrainLimit = 400_000;
localparam int unsigned MetalogRoundWait = 1_500_000;

// A metadata range from superblock 0 on two single-die channels with four TLC
// pages, and two partitions of eight superblocks after it
function automatic tb_cfg_t metalog_cfg(int unsigned range = 6);
  tb_cfg_t c = small_cfg();
  c.dies = 1;
  c.pages = 4;
  c.blocks = range + 16;
  c.meta_first = 0;
  c.meta_last = range - 1;
  c.part_first = '{range, range + 8};
  c.part_last = '{range + 7, range + 15};
  c.part_seq = '{0, 1};
  c.part_op = '{0, 0};
  c.gc_start = 2;
  c.gc_reserve = 1;
  c.pad_timeout = 256;
  c.ckpt_rate = 8;
  return c;
endfunction

// Short mixed commands of partition 0 until the task is disabled
task automatic metalog_traffic(int unsigned window);
  forever random_traffic(20, int'(window), 4, 45, 25, 15, 15);
endtask

// Traffic until the stream has at most one erased superblock beside the two
// the log holds back, then on for a seeded while, and cut, after a power-fail
// warning when warn is not negative
task automatic metalog_cut_near_gate(int unsigned window, string label, int warn = -1);
  longint unsigned start = cycle;
  int unsigned more = $urandom % 6_000;
  fork
    begin
      fork
        metalog_traffic(window);
      join_none
      while (meta_free_count() > 3 && cycle - start < LastFreeWait) @(negedge clk);
      tb_note($sformatf("%s: %0d erased metadata superblocks, stream in superblock %0d, cut in %0d cycles", label,
                        meta_free_count(), track_meta_block, more));
      wait_cycles(int'(more));
      disable fork;
    end
  join
  power_cut(warn, label);
endtask

// Mount, read the window back and run traffic that must all complete
task automatic metalog_mount_traffic(int unsigned window, string label, output bit ok);
  logic [31:0] head;
  logic [31:0] durable;
  cut_mount(ok);
  if (!ok) return;
  read_back_all = 1;
  read_back(window, label);
  check_replay_prefix(label);
  restore_models(label);
  read_back_all = 0;
  $display("MEASURE %s: %s mount took %0d cycles", test_name, label, mount_cycles);

  // Run traffic through a whole round after the mount
  for (int i = 0; i < 12; i++) begin
    random_traffic(24, int'(window), 4, 45, 25, 15, 15);
    hst.flush();
  end
  hst.drain(MetalogDrainLimit);
  regs.rd(RegJrnlHead, head);
  regs.rd(RegJrnlDurable, durable);
  tb_note($sformatf("%s: traffic done, %0d in flight, JRNL_HEAD %0d JRNL_DURABLE %0d, %0d erased metadata superblocks",
                    label, hst.in_flight, head, durable, meta_free_count()));
  if (hst.in_flight != 0) begin
    tb_error($sformatf("%s: %0d commands never completed, the metadata stream stopped in superblock %0d", label,
                       hst.in_flight, track_meta_block));
    ok = 0;
    return;
  end
  read_back(window, {label, ", after traffic"}, 1);
endtask

// Check that a format refuses a metadata range below the rule
task automatic metalog_check_refusal(tb_cfg_t c);
  logic [31:0] status;
  logic [1:0] resp;
  cfg = fit_space_bound(c);
  reset_dut();
  hst.running = 0;
  poll_status(StatusBbtReady, 1, 20000, "bad-block table clear");
  write_config(cfg);
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFormat), resp);
  regs.rd(RegStatus, status);
  if (resp != 2'b10 || !status[StatusConfigError] || status[StatusEnabled])
    tb_error($sformatf("format of a range below the rule: resp %0d, STATUS=%h", resp, status));
  else tb_note($sformatf("format refused metadata superblocks %0d to %0d", c.meta_first, c.meta_last));
endtask

// Format six metadata superblocks, or check the refusal and take the smallest
// range the rule accepts, then run traffic until a whole round is on flash
task automatic metalog_start(output int unsigned window, output bit ok);
  int unsigned round_size;
  longint unsigned start;
  tb_cfg_t c = metalog_cfg();
  int unsigned range = meta_range_min(meta_sbs_needed(fit_space_bound(c)));
  ok = 0;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  track_start();
  tb_note($sformatf("metadata range of %0d superblocks, the format rule asks for %0d", c.meta_last - c.meta_first + 1,
                    range));
  if (range > c.meta_last - c.meta_first + 1) begin
    metalog_check_refusal(c);
    c = metalog_cfg(range);
  end

  // Format, then traffic through a whole round and on for a seeded while
  bring_up(c);
  cut_monitor_start();
  hst.max_in_flight = 24;
  window = hst.part_capacity[0] / 3;
  fill_window(window);
  round_size = round_items(cfg);
  start = cycle;
  fork
    begin
      fork
        metalog_traffic(window);
      join_none
      while (ckpt_on_flash.size() < round_size && cycle - start < MetalogRoundWait) @(negedge clk);
      wait_cycles(int'($urandom % 20_000));
      disable fork;
    end
  join
  tb_note($sformatf("%0d of %0d checkpoint items on flash", ckpt_on_flash.size(), round_size));
  if (ckpt_on_flash.size() < round_size) begin
    tb_error("the first checkpoint round never finished");
    return;
  end
  ok = 1;
endtask

// Traffic for a seeded number of cycles, then cut
task automatic metalog_cut_random(int unsigned window, string label);
  int unsigned more = $urandom % 60_000;
  fork
    begin
      fork
        metalog_traffic(window);
      join_none
      wait_cycles(int'(more));
      tb_note($sformatf("%s: %0d erased metadata superblocks, stream in superblock %0d after %0d cycles", label,
                        meta_free_count(), track_meta_block, more));
      disable fork;
    end
  join
  power_cut(-1, label);
endtask

// Two cuts with the metadata log near its gate. Every command after each
// mount must complete, so the log must keep room for the round that lets it
// reclaim, or the format must refuse the range.
task automatic test_metalog_cut_room();
  int unsigned window;
  bit ok;
  metalog_start(window, ok);
  if (!ok) return;
  metalog_cut_near_gate(window, "first cut");
  metalog_mount_traffic(window, "first mount", ok);
  if (!ok) return;
  metalog_cut_near_gate(window, "second cut");
  metalog_mount_traffic(window, "second mount", ok);
  if (!ok) return;
  $display("MEASURE metalog_cut_room: two cuts, every command completed and the window read back");
endtask

// A cut soon after the first flushed write, long before the first checkpoint
// round, must keep the write. Only the format's own copies of the tables are
// on flash then, so the mount takes every map and bitmap segment as zero and
// replays the journal from its start.
task automatic test_fmtcut_first_round();
  int unsigned flushed_gen[3];
  int unsigned wait_cut = $urandom % 2_000;
  bit ok;
  tb_cfg_t c = tiny_cfg();
  c.ckpt_rate = 8;
  strict_rule["write_seq"] = 1;
  strict_rule["journal_slot"] = 1;
  bring_up(c);

  // Write three units and flush them
  hst.write(0, 5, 3);
  hst.flush();
  hst.drain();
  for (int u = 0; u < 3; u++) flushed_gen[u] = hst.shadow[hst.part_map_base[0] + 5 + u][$].gen;
  tb_note($sformatf("%0d of %0d checkpoint items on flash since the format finished, cut in %0d cycles",
                    ckpt_on_flash.size(), round_items(cfg), wait_cut));
  if (ckpt_on_flash.size() >= round_items(cfg)) tb_error("a whole round reached flash, the test needs fewer writes");

  // Cut, mount and read the units back
  wait_cycles(int'(wait_cut));
  power_cut(-1, "before the first round");
  mount_and_check(64, "fmtcut_first_round", ok, 1);
  if (!ok) return;
  for (int u = 0; u < 3; u++) begin
    int unsigned idx = hst.part_map_base[0] + 5 + u;
    if (!back_gen.exists(idx) || back_gen[idx] != flushed_gen[u])
      tb_error($sformatf("LBA %0d reads generation %0d after the mount, %0d was flushed", 5 + u,
                         back_gen.exists(idx) ? int'(back_gen[idx]) : -1, flushed_gen[u]));
  end

  // Write again after the mount and read everything back
  hst.write(0, 0, 16);
  hst.flush();
  hst.drain();
  read_back(64, "after the mount", 1);
  $display("MEASURE fmtcut_first_round: mount after a cut %0d cycles past the first FLUSH took %0d cycles", wait_cut,
           mount_cycles);
endtask

// Two cuts at seeded cycles of mixed traffic, with the same rule
task automatic test_metalog_cut_twice();
  int unsigned window;
  bit ok;
  metalog_start(window, ok);
  if (!ok) return;
  metalog_cut_random(window, "first cut");
  metalog_mount_traffic(window, "first mount", ok);
  if (!ok) return;
  metalog_cut_random(window, "second cut");
  metalog_mount_traffic(window, "second mount", ok);
  if (!ok) return;
  $display("MEASURE metalog_cut_twice: two cuts, every command completed and the window read back");
endtask

// Two cuts near the gate of the log, each after a power-fail warning, so that
// the power-fail program can take the stream's last erased superblock
task automatic test_metalog_cut_warned();
  int unsigned window;
  bit ok;
  metalog_start(window, ok);
  if (!ok) return;
  metalog_cut_near_gate(window, "first cut", 20_000);
  metalog_mount_traffic(window, "first mount", ok);
  if (!ok) return;
  metalog_cut_near_gate(window, "second cut", 20_000);
  metalog_mount_traffic(window, "second mount", ok);
  if (!ok) return;
  $display("MEASURE metalog_cut_warned: two warned cuts, every command completed and the window read back");
endtask

// Mount after a cut and cut again a seeded while later, so that the stream
// has written little more than its restart superblock. No command is sent in
// between, because the models are restored only after the last mount.
task automatic metalog_cut_after_mount(string label, output bit ok);
  int unsigned more = $urandom % 3_000;
  cut_mount(ok);
  if (!ok) return;
  wait_cycles(int'(more));
  tb_note($sformatf("%s: stream in superblock %0d, %0d erased metadata superblocks, cut after %0d cycles", label,
                    track_meta_block, meta_free_count(), more));
  power_cut(-1, {label, ", cut again"});
endtask

// Partitions of sixteen superblocks, so that a round of copies needs more
// than one metadata superblock even when the copies share die programs
function automatic tb_cfg_t metalog_run_cfg(int unsigned range);
  tb_cfg_t c = metalog_cfg(range);
  c.blocks = range + 32;
  c.part_first = '{range, range + 16};
  c.part_last = '{range + 15, range + 31};
  return c;
endfunction

// Three cuts in a row: near the gate of the log, soon after the first mount
// and soon after the second, so that the log's room shrinks with each cut.
// Every command after the last mount must complete.
task automatic test_metalog_cut_run();
  int unsigned window;
  int unsigned round_size;
  int unsigned range;
  longint unsigned start;
  tb_cfg_t c;
  bit ok;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  track_start();
  range = meta_range_min(meta_sbs_needed(fit_space_bound(metalog_run_cfg(6))));
  c = metalog_run_cfg(range);
  tb_note($sformatf("metadata range of %0d superblocks, the smallest the format rule accepts", range));

  // Format, then traffic through a whole round and on for a seeded while
  bring_up(c);
  cut_monitor_start();
  hst.max_in_flight = 24;
  window = hst.part_capacity[0] / 3;
  fill_window(window);
  round_size = round_items(cfg);
  start = cycle;
  fork
    begin
      fork
        metalog_traffic(window);
      join_none
      while (ckpt_on_flash.size() < round_size && cycle - start < MetalogRoundWait) @(negedge clk);
      wait_cycles(int'($urandom % 20_000));
      disable fork;
    end
  join
  tb_note($sformatf("%0d of %0d checkpoint items on flash", ckpt_on_flash.size(), round_size));
  if (ckpt_on_flash.size() < round_size) begin
    tb_error("the first checkpoint round never finished");
    return;
  end
  metalog_cut_near_gate(window, "first cut");
  metalog_cut_after_mount("first mount", ok);
  if (!ok) return;
  metalog_cut_after_mount("second mount", ok);
  if (!ok) return;
  metalog_mount_traffic(window, "third mount", ok);
  if (!ok) return;
  $display("MEASURE metalog_cut_run: three cuts in a row, every command completed and the window read back");
endtask

task automatic run_metalog_test(string name, output bit found);
  found = 1;
  case (name)
    "metalog_cut_room": test_metalog_cut_room();
    "fmtcut_first_round": test_fmtcut_first_round();
    "metalog_cut_twice": test_metalog_cut_twice();
    "metalog_cut_warned": test_metalog_cut_warned();
    "metalog_cut_run": test_metalog_cut_run();
    default: found = 0;
  endcase
endtask
