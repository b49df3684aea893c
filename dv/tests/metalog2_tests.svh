// Metadata log under runs of cuts

localparam int unsigned Ml2RoundWait = 2_000_000;
localparam int unsigned Ml2ShortWait = 800_000;
localparam int unsigned Ml2StallSpell = 2_000;
localparam int unsigned Ml2Stuck = 200_000;
localparam int unsigned Ml2Silent = 16_700;
localparam int unsigned Ml2DrainLimit = 400_000;
localparam int unsigned Ml2HoldLimit = 1_500_000;
localparam int unsigned Ml2MinBatches = 8;
localparam int unsigned Ml2MaxBatches = 60;
localparam int unsigned Ml2PfAttempts = 4;

typedef enum int {
  Ml2CutShort,
  Ml2CutFirstProgram,
  Ml2CutHold
} ml2_cut_e;

// Metadata programs, units and erases seen on the die ports
bit              ml2_watching;
int unsigned     ml2_meta_programs;
int unsigned     ml2_journal_units;
int unsigned     ml2_copy_units;
int unsigned     ml2_programs_since_done;
int unsigned     ml2_done_seen;
longint unsigned ml2_done_cycle;
longint unsigned ml2_transfer_cycle;
bit              ml2_erased_since[int];
int unsigned     ml2_beats_left[MaxChannels][$];
bit              ml2_beats_meta[MaxChannels][$];
int unsigned     ml2_cut_kinds[3];

// Configuration and range of the running test
int              ml2_shape;
int unsigned     ml2_range;

// ---------------------------------------------------------------------------
// Configuration and the format rule
// ---------------------------------------------------------------------------

// Two partitions after a metadata range that starts at superblock 0, the
// second one SEQ_APPEND, each at the smallest OP_PCT the space bound accepts
function automatic tb_cfg_t ml2_cfg(int shape, int unsigned range);
  tb_cfg_t c = small_cfg();
  int sbs;
  case (shape)
    1: begin
      c.dies = 1;
      c.pages = 4;
      c.ckpt_rate = 4;
      sbs = 16;
    end
    2: begin
      c.channels = 4;
      c.dies = 1;
      c.planes = 1;
      c.pages = 4;
      c.ckpt_rate = 2;
      sbs = 12;
    end
    3: begin
      c.planes = 1;
      c.pages = 8;
      c.ckpt_rate = 2;
      sbs = 24;
    end
    default: begin
      c.dies = 1;
      c.pages = 4;
      c.ckpt_rate = 8;
      sbs = 8;
    end
  endcase
  c.blocks = int'(range) + 2 * sbs;
  c.meta_first = 0;
  c.meta_last = int'(range) - 1;
  c.part_first = '{int'(range), int'(range) + sbs};
  c.part_last = '{int'(range) + sbs - 1, int'(range) + 2 * sbs - 1};
  c.part_seq = '{0, 1};
  c.part_op = '{0, 0};
  c.gc_start = 2;
  c.gc_reserve = 1;
  c.pad_timeout = 256;
  return c;
endfunction

function automatic string ml2_describe(tb_cfg_t c);
  return $sformatf("%0d channels, %0d dies, %0d planes, %0d pages, metadata %0d to %0d, partitions %0d to %0d and %0d to %0d (SEQ_APPEND) at OP_PCT %0d and %0d, CKPT_RATE %0d, PAD_TIMEOUT %0d",
                   c.channels, c.dies, c.planes, c.pages, c.meta_first, c.meta_last, c.part_first[0], c.part_last[0],
                   c.part_first[1], c.part_last[1], op_used(c, 0), op_used(c, 1), c.ckpt_rate, c.pad_timeout);
endfunction

// Items of a checkpoint round: map segments, bitmap segments, table segments,
// partition state and bad-block table segments
function automatic longint unsigned ml2_round(tb_cfg_t c);
  longint unsigned items = (c.blocks + 255) / 256 + 1 + (c.blocks + 511) / 512;
  for (int p = 0; p < 2; p++) begin
    longint unsigned capacity;
    if (!c.part_enable[p]) continue;
    capacity = capacity_at(c, p, op_used(c, p));
    items += longint'(c.part_last[p] - c.part_first[p] + 1) * ((c.pages + 127) / 128);
    if (capacity != 0) items += (c.part_map_base[p] + capacity - 1) / 1024 - c.part_map_base[p] / 1024 + 1;
  end
  return items;
endfunction

// Superblocks the round rule asks the stream to hold
function automatic longint ml2_round_sbs(tb_cfg_t c);
  return meta_round_sbs(c, ml2_round(c));
endfunction

// Whether FORMAT accepts the metadata range of the configuration
function automatic bit ml2_rule_holds(tb_cfg_t c);
  longint members = c.channels * c.dies * c.planes;
  longint sb_units = (members - 1) * c.pages * 4;
  longint range = c.meta_last - c.meta_first + 1;
  longint stream = range > 2 ? range - 2 : 0;
  longint least = c.min_members > 2 ? c.min_members : 2;
  return members - c.planes >= least && stream >= ml2_round_sbs(c) && range <= 33 && range * sb_units < (1 << 23);
endfunction

// Smallest range of a shape that the rule accepts, 0 when none does. A rate
// of 0 or more replaces the shape's CKPT_RATE.
function automatic int unsigned ml2_range_min(int shape, int rate = -1);
  for (int unsigned range = 1; range <= 33; range++) begin
    tb_cfg_t c = ml2_cfg(shape, range);
    if (rate >= 0) c.ckpt_rate = rate;
    if (ml2_rule_holds(c)) return range;
  end
  return 0;
endfunction

// Erased superblocks that the log holds back from the stream
function automatic int ml2_held();
  return ml2_range >= 5 ? 2 : 1;
endfunction

// Write the configuration on a fresh reset and ask for a format. The format
// that an accepted request starts is left to the reset of the next bring-up.
task automatic ml2_format_answer(tb_cfg_t c, output bit accepted, output logic [31:0] status);
  logic [1:0] resp;
  c = fit_space_bound(c);
  cfg = c;
  hst.running = 0;
  reset_dut();
  poll_status(StatusBbtReady, 1, 20000, "bad-block table clear");
  write_config(c);
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFormat), resp);
  regs.rd(RegStatus, status);
  accepted = resp == 2'b00 && status[StatusEnabled] && !status[StatusConfigError];
  regs.wr(RegCtrl, 0);
endtask

// Check the refusal one superblock below the rule and the acceptance at it.
// The partitions stay where they are, so only the round rule changes.
task automatic ml2_pick_range(int shape, output tb_cfg_t c);
  tb_cfg_t below;
  logic [31:0] status;
  bit accepted;
  int unsigned range = ml2_range_min(shape);
  c = ml2_cfg(shape, range);
  tb_note($sformatf("round of %0d items, the rule asks for %0d superblocks in the stream and a range of %0d",
                    ml2_round(c), ml2_round_sbs(c), range));
  if (range == 0) begin
    tb_error("no metadata range up to 33 superblocks meets the format rule");
    return;
  end

  // One superblock short
  if (range > 1) begin
    below = c;
    below.meta_last = int'(range) - 2;
    ml2_format_answer(below, accepted, status);
    if (accepted || status[StatusSpaceError+:2] != 2'b00)
      tb_error($sformatf("FORMAT with metadata 0 to %0d below the rule: accepted %0d, STATUS=%h", range - 2, accepted,
                         status));
    else tb_note($sformatf("FORMAT refused metadata 0 to %0d", range - 2));
  end

  // At the rule, and on up when the block asks for more, so that the run still goes on
  ml2_format_answer(c, accepted, status);
  if (!accepted) begin
    tb_error($sformatf("FORMAT refused metadata 0 to %0d, which the rule accepts: STATUS=%h", range - 1, status));
    for (int unsigned more = range + 1; more <= 33 && !accepted; more++) begin
      c = ml2_cfg(shape, more);
      ml2_format_answer(c, accepted, status);
      if (accepted) begin
        range = more;
        tb_note($sformatf("FORMAT accepts metadata 0 to %0d", range - 1));
      end
    end
  end
  ml2_range = range;
endtask

// ---------------------------------------------------------------------------
// Port monitor
// ---------------------------------------------------------------------------

function automatic void ml2_count_unit(oob_kind_e kind);
  if (kind == OobJournal) ml2_journal_units++;
  else if (cut_is_ckpt(kind)) ml2_copy_units++;
endfunction

// Sample at the falling edge, where a handshake seen completes at the next rising edge
task automatic ml2_monitor();
  forever begin
    @(negedge clk);
    if (hst.completions != ml2_done_seen || hst.in_flight == 0) begin
      ml2_done_seen = hst.completions;
      ml2_done_cycle = cycle;
      ml2_programs_since_done = 0;
    end
    if ((m_axi_req.aw_valid && m_axi_rsp.aw_ready) || (m_axi_req.w_valid && m_axi_rsp.w_ready) ||
        (m_axi_rsp.b_valid && m_axi_req.b_ready) || (m_axi_req.ar_valid && m_axi_rsp.ar_ready) ||
        (m_axi_rsp.r_valid && m_axi_req.r_ready) || (m_axi_par_req.w_valid && m_axi_par_rsp.w_ready) ||
        (m_axi_par_rsp.r_valid && m_axi_par_req.r_ready) || (die_unit_valid & die_unit_ready) != 0 ||
        (die_rsp_valid & die_rsp_ready) != 0 || (die_runit_valid & die_runit_ready) != 0)
      ml2_transfer_cycle = cycle;
    if (!hif.rst_n) begin
      for (int c = 0; c < MaxChannels; c++) begin
        ml2_beats_left[c].delete();
        ml2_beats_meta[c].delete();
      end
      continue;
    end
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) begin
        die_req_t h = die_req[c];
        bit meta = cut_is_meta(int'(h.block)) && !h.pf;
        ml2_transfer_cycle = cycle;
        if (h.op == DieErase && meta) ml2_erased_since[int'(h.block)] = 1;
        if (h.op == DieProgram && meta) begin
          ml2_meta_programs++;
          ml2_programs_since_done++;
          ml2_count_unit(h.first.oob.kind);
        end
        if (h.op == DieProgram && h.count > 1) begin
          ml2_beats_left[c].push_back(int'(h.count) - 1);
          ml2_beats_meta[c].push_back(meta);
        end
      end
      if (die_unit_valid[c] && die_unit_ready[c] && ml2_beats_left[c].size() != 0) begin
        if (ml2_beats_meta[c][0]) ml2_count_unit(die_unit[c].oob.kind);
        ml2_beats_left[c][0]--;
        if (ml2_beats_left[c][0] == 0) begin
          void'(ml2_beats_left[c].pop_front());
          void'(ml2_beats_meta[c].pop_front());
        end
      end
    end
  end
endtask

// Metadata superblocks marked erased in a map, ahead of the stream in ring order
function automatic void meta_erased_ahead(ref bit erased[int], ref int ahead[$]);
  int range = cfg.meta_last - cfg.meta_first + 1;
  int from = track_meta_block < cfg.meta_first ? cfg.meta_first : track_meta_block;
  ahead.delete();
  for (int step = 1; step < range; step++) begin
    int sb = cfg.meta_first + (from - cfg.meta_first + step) % range;
    if (erased.exists(sb) && erased[sb]) ahead.push_back(sb);
  end
endfunction

// Stop a run in which commands wait on, and show where the metadata stream
// stands. Ml2Silent cycles without a transfer on m_axi or a die port end it
// just ahead of the hang watchdog, whose report shows nothing of the log.
task automatic ml2_guard();
  forever begin
    wait_cycles(500);
    if (hst.running && hst.in_flight != 0 && !hif.pwr_fail &&
        (cycle - ml2_done_cycle > Ml2Stuck || (cycle - ml2_done_cycle > Ml2Silent && cycle - ml2_transfer_cycle > Ml2Silent))) begin
      logic [31:0] head;
      logic [31:0] durable;
      logic [31:0] status;
      int ahead[$];
      regs.rd(RegJrnlHead, head);
      regs.rd(RegJrnlDurable, durable);
      regs.rd(RegStatus, status);
      meta_erased_ahead(track_meta_free, ahead);
      tb_error($sformatf("no completion for %0d cycles and no transfer for %0d with %0d commands in flight: STATUS=%h JRNL_HEAD %0d JRNL_DURABLE %0d, stream in superblock %0d, erased ahead %p, %0d metadata programs since the last completion",
                         cycle - ml2_done_cycle, cycle - ml2_transfer_cycle, hst.in_flight, status, head, durable,
                         track_meta_block, ahead, ml2_programs_since_done));
      cut_dump_superblocks();
      finish_test();
    end
  end
endtask

task automatic ml2_monitor_start();
  if (ml2_watching) return;
  ml2_watching = 1;
  fork
    ml2_monitor();
    ml2_guard();
  join_none
endtask

// Host completions stopped while the metadata stream programs on, with the
// stream at most one usable superblock from the ones the log holds back
function automatic bit ml2_short_now();
  return hst.in_flight != 0 && cycle - ml2_done_cycle >= Ml2StallSpell && ml2_programs_since_done >= 2 &&
         meta_free_count() <= ml2_held() + 1;
endfunction

// ---------------------------------------------------------------------------
// Steps
// ---------------------------------------------------------------------------

// Commands of 1 to 4 units over the window of partition 0 until disabled
task automatic ml2_traffic(int unsigned window);
  forever random_traffic(16, int'(window), 4, 45, 25, 15, 15);
endtask

// Stop the traffic between register accesses, because a killed access would
// keep the register port locked
task automatic ml2_stop_traffic();
  regs.lock();
endtask

// Format at the smallest range, fill the window and run traffic until a whole
// round is on flash, then on for a seeded while
task automatic ml2_start(int shape, output int unsigned window, output bit ok);
  tb_cfg_t c;
  longint unsigned start;
  int unsigned round_size;
  ok = 0;
  ml2_shape = shape;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  ml2_pick_range(shape, c);
  if (ml2_range == 0) return;
  track_start();
  pf_monitor_clear();
  cut_monitor_start();
  ml2_monitor_start();
  tb_note($sformatf("configuration: %s", ml2_describe(fit_space_bound(c))));
  bring_up(c);
  hst.max_in_flight = 24;
  window = hst.part_capacity[0] / 3;
  fill_window(window);

  // Traffic through the first whole round
  round_size = int'(ml2_round(cfg));
  start = cycle;
  fork
    begin
      fork
        ml2_traffic(window);
      join_none
      while (ckpt_on_flash.size() < round_size && cycle - start < Ml2RoundWait) @(negedge clk);
      wait_cycles(int'($urandom % 20_000));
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
  ok = 1;
endtask

// Traffic until the log is short of room, then a cut a seeded while later.
// With deep set the cut waits for the stream to open its last usable
// superblock, which leaves the next mount the fewest erased superblocks.
task automatic ml2_cut_short(int unsigned window, string label, bit deep);
  longint unsigned start = cycle;
  int unsigned offset = $urandom % 3_000;
  bit seen = 0;
  fork
    begin
      fork
        ml2_traffic(window);
      join_none
      while (!seen && cycle - start < Ml2ShortWait) begin
        @(negedge clk);
        seen = ml2_short_now();
      end
      if (seen)
        tb_note($sformatf("%s: no completion for %0d cycles with %0d in flight while %0d metadata programs went out, stream in superblock %0d with %0d erased",
                          label, cycle - ml2_done_cycle, hst.in_flight, ml2_programs_since_done, track_meta_block,
                          meta_free_count()));
      if (seen && deep) begin
        start = cycle;
        while (meta_free_count() > ml2_held() && cycle - start < Ml2ShortWait / 2) @(negedge clk);

        // Let the first program into the superblock finish, or the mount
        // finds it empty and restarts in it
        offset = t_prog + 200 + $urandom % 3_000;
        tb_note($sformatf("%s: %s after %0d cycles, stream in superblock %0d with %0d erased, cut in %0d cycles",
                          label, meta_free_count() <= ml2_held() ? "last usable superblock opened" :
                          "last usable superblock never opened", cycle - start, track_meta_block, meta_free_count(),
                          offset));
      end
      if (seen) wait_cycles(int'(offset));
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  if (!seen)
    tb_error($sformatf("%s: the log was never seen short of room in %0d cycles (fewest erased metadata superblocks %0d)",
                       label, Ml2ShortWait, meta_free_count()));
  ml2_cut_kinds[Ml2CutShort]++;
  power_cut(-1, label);
endtask

// Start a mount and cut in the first die program it sends
task automatic ml2_cut_first_program(string label, output bit ok);
  bit seen;
  mount_start();
  cut_arm(CutOnProgram);
  cut_wait_event(int'($urandom % t_prog), CutMountLimit, label, seen);
  ok = seen;
  if (!seen) begin
    tb_error($sformatf("%s: no die program within %0d cycles of the mount start", label, CutMountLimit));
    return;
  end
  tb_note($sformatf("%s: cut %0d cycles into the mount, %s", label, cycle - mount_start_cycle,
                    mount_irq_armed ? "READY still low" : "after READY"));
  mount_irq_armed = 0;
  ml2_cut_kinds[Ml2CutFirstProgram]++;
  power_cut(-1, label);
endtask

// Start a mount and wait for a hold: copies programmed with READY low and no
// journal unit since the mount began. Without a hold, the mount is left running.
task automatic ml2_watch_hold(string label, output bit held, output bit running);
  logic [31:0] status;
  int unsigned journal_base = ml2_journal_units;
  int unsigned copy_base = ml2_copy_units;
  held = 0;
  mount_start();
  do begin
    wait_cycles(100);
    regs.rd(RegStatus, status);
    held = status[StatusMountBusy] && ml2_copy_units != copy_base && ml2_journal_units == journal_base;
  end while (!held && status[StatusMountBusy] && cycle - mount_start_cycle < Ml2HoldLimit);
  running = status[StatusMountBusy];
  if (held)
    tb_note($sformatf("%s: mount holds after %0d cycles, copies going to superblock %0d, %0d erased metadata superblocks",
                      label, cycle - mount_start_cycle, track_meta_block, meta_free_count()));
  else tb_note($sformatf("%s: mount ended after %0d cycles without a hold", label, cycle - mount_start_cycle));
endtask

// Cut a hold after a seeded number of its copies, up to a whole round
task automatic ml2_cut_hold(string label);
  int unsigned round_size = int'(ml2_round(cfg));
  int unsigned target = 1 + $urandom % round_size;
  int unsigned copy_base = ml2_copy_units;
  logic [31:0] status;
  do begin
    wait_cycles(20);
    regs.rd(RegStatus, status);
  end while (ml2_copy_units - copy_base < target && status[StatusMountBusy] &&
             cycle - mount_start_cycle < Ml2HoldLimit);
  tb_note($sformatf("%s: cut with %0d copies of the hold sent (target %0d of a round of %0d), STATUS=%h", label,
                    ml2_copy_units - copy_base, target, round_size, status));
  mount_irq_armed = 0;
  ml2_cut_kinds[Ml2CutHold]++;
  power_cut(-1, label);
endtask

// Batches of traffic after a mount, until the log has erased two metadata
// superblocks or the batches run out. Every command must complete.
task automatic ml2_traffic_after(int unsigned window, string label, output bit ok);
  logic [31:0] head;
  logic [31:0] durable;
  int unsigned batches = 0;
  ok = 0;
  ml2_erased_since.delete();
  while (batches < Ml2MinBatches || (ml2_erased_since.size() < 2 && batches < Ml2MaxBatches)) begin
    random_traffic(24, int'(window), 4, 45, 25, 15, 15);
    hst.flush();
    batches++;
  end
  hst.drain(Ml2DrainLimit);
  regs.rd(RegJrnlHead, head);
  regs.rd(RegJrnlDurable, durable);
  tb_note($sformatf("%s: %0d batches of traffic, %0d in flight, JRNL_HEAD %0d JRNL_DURABLE %0d, %0d metadata superblocks erased since the mount",
                    label, batches, hst.in_flight, head, durable, ml2_erased_since.size()));
  if (hst.in_flight != 0) begin
    tb_error($sformatf("%s: %0d commands never completed, the metadata stream stopped in superblock %0d", label,
                       hst.in_flight, track_meta_block));
    return;
  end
  read_back(window, {label, ", after traffic"}, 1);
  ok = 1;
endtask

// Let a mount end, read every unit of the window back, then traffic
task automatic ml2_settle(int unsigned window, string label, bit started, output bit ok);
  if (started) mount_finish(ok);
  else cut_mount(ok);
  if (!ok) return;
  read_back_all = 1;
  read_back(window, label);
  check_replay_prefix(label);
  restore_models(label);
  read_back_all = 0;
  $display("MEASURE %s: %s mount took %0d cycles, %0d units read back", test_name, label, mount_cycles,
           back_gen.size());
  ml2_traffic_after(window, label, ok);
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// Two cuts at seeded cycles of traffic, each followed by a mount and traffic
task automatic test_ml2_task();
  int unsigned window;
  bit ok;
  ml2_start(0, window, ok);
  if (!ok) return;
  tb_note($sformatf("metadata 0 to 5 of the task are %s by the rule", ml2_range <= 6 ? "accepted" : "refused"));
  for (int round = 1; round <= 2; round++) begin
    int unsigned more = $urandom % 60_000;
    string label = $sformatf("cut %0d", round);
    fork
      begin
        fork
          ml2_traffic(window);
        join_none
        wait_cycles(int'(more));
        ml2_stop_traffic();
        disable fork;
        regs.busy = 0;
      end
    join
    tb_note($sformatf("%s after %0d cycles: %0d erased metadata superblocks, stream in superblock %0d", label, more,
                      meta_free_count(), track_meta_block));
    power_cut(-1, label);
    ml2_settle(window, $sformatf("mount %0d", round), 0, ok);
    if (!ok) return;
  end
  $display("MEASURE %s: two cuts, every command completed and every flushed write read back", test_name);
endtask

// A seeded run of 2 to 5 cuts: the first while the log is short of room, the
// others in a mount's hold, in the first program of a mount or again while
// short. A cut before a hold waits for the stream's last usable superblock.
task automatic test_ml2_cut_run(int shape);
  int unsigned window;
  int wanted = 2 + int'($urandom % 4);
  ml2_cut_e kinds[$];
  string plan = "";
  bit ok;
  ml2_start(shape, window, ok);
  if (!ok) return;
  kinds.push_back(Ml2CutShort);
  for (int i = 1; i < wanted; i++) begin
    int pick = int'($urandom % 4);
    kinds.push_back(pick < 2 ? Ml2CutHold : pick == 2 ? Ml2CutFirstProgram : Ml2CutShort);
  end
  foreach (kinds[i]) plan = {plan, i == 0 ? "" : ", ", kinds[i].name()};
  tb_note($sformatf("run of %0d cuts: %s", wanted, plan));

  foreach (kinds[i]) begin
    string label = $sformatf("cut %0d", i + 1);
    bit deep = i + 1 < wanted && kinds[i+1] == Ml2CutHold;
    case (kinds[i])
      Ml2CutHold: begin
        bit held;
        bit running;
        ml2_watch_hold({label, " in a hold"}, held, running);
        if (held) begin
          ml2_cut_hold({label, " in a hold"});
        end else if (running) begin
          tb_error($sformatf("%s: mount neither held nor ended in %0d cycles", label, Ml2HoldLimit));
          return;
        end else begin
          tb_note($sformatf("%s: no hold to cut, so the cut falls while the log is short", label));
          ml2_settle(window, $sformatf("mount before %s", label), 1, ok);
          if (!ok) return;
          ml2_cut_short(window, {label, " while the log is short"}, deep);
        end
      end
      Ml2CutFirstProgram: begin
        ml2_cut_first_program({label, " in the first program of a mount"}, ok);
        if (!ok) return;
      end
      default: begin
        if (i != 0) begin
          ml2_settle(window, $sformatf("mount before %s", label), 0, ok);
          if (!ok) return;
        end
        ml2_cut_short(window, {label, " while the log is short"}, deep);
      end
    endcase
  end
  ml2_settle(window, "last mount", 0, ok);
  if (!ok) return;
  $display("MEASURE %s: %0d cuts (%0d while short, %0d in a hold, %0d in the first program of a mount), every command completed and every flushed write read back",
           test_name, wanted, ml2_cut_kinds[Ml2CutShort], ml2_cut_kinds[Ml2CutHold], ml2_cut_kinds[Ml2CutFirstProgram]);
endtask

// Power fail as the metadata stream opens its last usable superblock, or with
// margin 1 the one before it, after which the log is short of room. The
// warning waits for an open with journal records off flash, and after
// Ml2ShortWait cycles takes the next open whatever the journal holds. After a
// mount it also waits until the log has erased two superblocks, because only
// then is the reserve back. The power-fail program must go to the next erased
// superblock, the spare or the reserve, and never to the last one ahead,
// where the next mount restarts.
task automatic test_ml2_pf_last(int shape, int margin = 0);
  int unsigned window;
  int ahead[$];
  logic [31:0] head;
  logic [31:0] durable;
  int unsigned quiet_opens = 0;
  bit raised = 0;
  bit ok;
  ml2_start(shape, window, ok);
  if (!ok) return;
  strict_rule["journal_slot"] = 1;
  for (int attempt = 0; attempt < Ml2PfAttempts && !raised; attempt++) begin
    longint unsigned start = cycle;
    int unsigned opens = track_meta_opens;
    fork
      begin
        fork
          ml2_traffic(window);
        join_none
        while (!raised && cycle - start < 2 * Ml2ShortWait) begin
          @(negedge clk);
          if (track_meta_opens != opens) begin
            opens = track_meta_opens;
            if (meta_free_count() == ml2_held() + margin && (cuts == 0 || ml2_erased_since.size() >= 2)) begin
              meta_erased_ahead(track_meta_free, ahead);
              regs.rd(RegJrnlHead, head);
              regs.rd(RegJrnlDurable, durable);
              if (head != durable || cycle - start > Ml2ShortWait) begin
                raise_power_fail();
                raised = 1;
              end else begin
                quiet_opens++;
              end
            end
          end
        end
        ml2_stop_traffic();
        disable fork;
        regs.busy = 0;
      end
    join
    if (raised) break;
    tb_note($sformatf("attempt %0d: the stream opened no superblock with %0d usable left in %0d cycles", attempt, margin,
                      2 * Ml2ShortWait));
    power_cut(-1, $sformatf("attempt %0d", attempt));
    ml2_settle(window, $sformatf("mount after attempt %0d", attempt), 0, ok);
    if (!ok) return;
  end
  if (!raised) begin
    tb_error($sformatf("the stream opened no superblock with %0d usable left in %0d attempts", margin, Ml2PfAttempts));
    return;
  end
  tb_note($sformatf("warning as the stream opened superblock %0d, erased ahead %p, JRNL_HEAD %0d JRNL_DURABLE %0d, %0d earlier opens had every record on flash",
                    track_meta_block, ahead, head, durable, quiet_opens));

  // Timing, contents and placement of the power-fail program
  if (head != durable) begin
    check_power_fail_flush(test_name);
    if (pf_headers.size() != 0) begin
      int block = int'(pf_headers[0].block);
      if (ahead.size() < 2 || block != ahead[0])
        tb_error($sformatf("power-fail program to superblock %0d, erased ahead of the stream were %p", block, ahead));
      else tb_note($sformatf("power-fail program to superblock %0d, the next erased one", block));
    end
  end else begin
    wait_cycles(PowerFailBound);
    if (pf_programs != 0) tb_error($sformatf("%0d power-fail programs with every record on flash", pf_programs));
    $display("MEASURE %s: every record was on flash at the warning, no power-fail program", test_name);
  end
  wait_cycles(int'($urandom % 2_000));
  power_cut(-1, "after the power-fail program");
  ml2_settle(window, "mount after the power fail", 0, ok);
  if (!ok) return;
  $display("MEASURE %s: power fail with %0d usable metadata superblocks left, every flushed write read back", test_name,
           margin);
endtask

function automatic bit ml2_named(string name, string prefix);
  return name.len() > prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
endfunction

task automatic run_metalog2_test(string name, output bit found);
  found = 1;
  if (ml2_named(name, "ml2_task_")) test_ml2_task();
  else if (ml2_named(name, "ml2_run0_")) test_ml2_cut_run(0);
  else if (ml2_named(name, "ml2_run1_")) test_ml2_cut_run(1);
  else if (ml2_named(name, "ml2_run2_")) test_ml2_cut_run(2);
  else if (ml2_named(name, "ml2_run3_")) test_ml2_cut_run(3);
  else if (ml2_named(name, "ml2_pf_task_")) test_ml2_pf_last(0);
  else if (ml2_named(name, "ml2_pf_run1_")) test_ml2_pf_last(1);
  else if (ml2_named(name, "ml2_pf_edge_task_")) test_ml2_pf_last(0, 1);
  else if (ml2_named(name, "ml2_pf_edge_run2_")) test_ml2_pf_last(2, 1);
  else found = 0;
endtask
