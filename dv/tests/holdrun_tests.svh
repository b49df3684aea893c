// Cuts around a mount's hold

localparam int unsigned HoldrunAttempts = 4;
localparam int unsigned HoldrunWatchLimit = 1_500_000;
localparam int unsigned HoldrunEndSpread = 16;
localparam int unsigned HoldrunReadySpan = 2_000;
localparam int unsigned HoldrunReadyMargin = 32;

typedef enum int {
  HoldrunFirstBatch,
  HoldrunEarly,
  HoldrunMiddle,
  HoldrunEnd
} holdrun_cut_e;

// Mount seen at the ports: the restart (first metadata program), the copies
// sent before the first write into the journal ring, and that write
bit              holdrun_watching;
bit              holdrun_mounting;
longint unsigned holdrun_restart_cycle;
int              holdrun_restart_block;
longint unsigned holdrun_ring_cycle;
longint unsigned holdrun_ring_addr;
longint unsigned holdrun_ready_cycle;
int unsigned     holdrun_copies;
int unsigned     holdrun_copies_done;
int              holdrun_blocks[$];
int              holdrun_epoch;
logic [31:0]     holdrun_label;
int unsigned     holdrun_close_reads;

// Epochs of metadata units sent, the newest epoch of the units answered OK in
// each metadata block and not erased since, and the bounds of the next mount's epoch
int              holdrun_epoch_sent;
int              holdrun_block_epoch[longint];
int              holdrun_epoch_low;
int              holdrun_epoch_high;

die_req_t        holdrun_tag_hdr[MaxChannels][1 << DieTagWidth];
int              holdrun_tag_epoch[MaxChannels][1 << DieTagWidth];
int unsigned     holdrun_tag_copies[MaxChannels][1 << DieTagWidth];
die_req_t        holdrun_beats_hdr[MaxChannels][$];
int              holdrun_beats_left[MaxChannels][$];

// Holds of the running test: copies and superblocks of each one seen to its end
int unsigned     holdrun_last_copies;
int unsigned     holdrun_widest;
int unsigned     holdrun_holds_seen;
string           holdrun_case;
int unsigned     holdrun_cut_answered;

// ---------------------------------------------------------------------------
// Port monitor
// ---------------------------------------------------------------------------

function automatic int holdrun_unit_epoch(oob_t oob);
  return int'({oob.aux[15:8], oob.epoch});
endfunction

function automatic string holdrun_blocks_text();
  string text = "";
  foreach (holdrun_blocks[i]) begin
    if (i != 0) text = {text, " "};
    text = {text, $sformatf("%0d", holdrun_blocks[i])};
  end
  if (holdrun_blocks.size() == 0) text = "none";
  return text;
endfunction

// Judge one unit of a program. From the mount start to the first journal
// record, only metadata superblocks are programmed, and every unit is a
// checkpoint copy of the new epoch with one label, or a pad.
function automatic void holdrun_unit(int c, die_req_t h, die_unit_t u);
  int block = int'(h.block);
  bit meta = cut_is_meta(block);
  int epoch = holdrun_unit_epoch(u.oob);
  if (meta && u.oob.kind >= OobJournal) begin
    if (epoch > holdrun_epoch_sent) holdrun_epoch_sent = epoch;
    if (epoch > holdrun_tag_epoch[c][h.tag]) holdrun_tag_epoch[c][h.tag] = epoch;
  end
  if (!holdrun_mounting || holdrun_ring_cycle != 0 || h.pf) return;
  if (!meta) begin
    tb_error($sformatf("ch%0d die%0d: %s unit to data block %0d page %0d before the journal restarted", c, h.die,
                       u.oob.kind.name(), block, h.page));
    return;
  end
  if (u.oob.kind == OobJournal) begin
    tb_error($sformatf("ch%0d die%0d: journal unit to block %0d page %0d before any record of the mount", c, h.die,
                       block, h.page));
    return;
  end
  if (!cut_is_ckpt(u.oob.kind)) return;

  // Every copy of a hold carries the new epoch and the label G
  holdrun_copies++;
  holdrun_tag_copies[c][h.tag]++;
  if (holdrun_epoch < 0) begin
    holdrun_epoch = epoch;
    holdrun_label = u.oob.word;
    if (epoch < holdrun_epoch_low || epoch > holdrun_epoch_high)
      tb_error($sformatf("first copy of the hold carries epoch %0d, the new epoch must be %0d to %0d", epoch,
                         holdrun_epoch_low, holdrun_epoch_high));
  end else if (epoch != holdrun_epoch || u.oob.word != holdrun_label) begin
    tb_error($sformatf("ch%0d die%0d: %s copy to block %0d page %0d with epoch %0d label %0d, the hold's first had epoch %0d label %0d",
                       c, h.die, u.oob.kind.name(), block, h.page, epoch, u.oob.word, holdrun_epoch, holdrun_label));
  end
  if (holdrun_blocks.size() == 0 || holdrun_blocks[$] != block) holdrun_blocks.push_back(block);
endfunction

function automatic void holdrun_header(int c, die_req_t h);
  int block = int'(h.block);
  holdrun_tag_hdr[c][h.tag] = h;
  holdrun_tag_epoch[c][h.tag] = -1;
  holdrun_tag_copies[c][h.tag] = 0;
  if (holdrun_mounting && h.op == DieProgram && !h.pf && cut_is_meta(block) && holdrun_restart_cycle == 0) begin
    holdrun_restart_cycle = cycle;
    holdrun_restart_block = block;
  end
  if (holdrun_mounting && holdrun_ring_cycle != 0 && h.op == DieRead && h.oob_only && !cut_is_meta(block))
    holdrun_close_reads++;
  if (h.op != DieProgram) return;
  if (h.count != 0) holdrun_unit(c, h, h.first);
  if (h.count > 1) begin
    holdrun_beats_hdr[c].push_back(h);
    holdrun_beats_left[c].push_back(int'(h.count) - 1);
  end
endfunction

// Newest epoch on flash. A mount takes one more than the epoch of the newest
// unit it finds, so an epoch whose units were all erased may come back.
function automatic int holdrun_intact_epoch();
  int newest = 0;
  foreach (holdrun_block_epoch[k]) if (holdrun_block_epoch[k] > newest) newest = holdrun_block_epoch[k];
  return newest;
endfunction

function automatic void holdrun_response(int c, die_rsp_t r);
  die_req_t h = holdrun_tag_hdr[c][r.tag];
  if (r.status != DieOk || !cut_is_meta(int'(h.block))) return;

  // Forget the epochs of an erased block
  if (h.op == DieErase) begin
    for (int p = 0; p < MaxPlanes; p++)
      if (h.plane_mask[p] && holdrun_block_epoch.exists(block_key(c, int'(h.die), p, int'(h.block))))
        holdrun_block_epoch.delete(block_key(c, int'(h.die), p, int'(h.block)));
    return;
  end
  if (h.op != DieProgram) return;
  for (int p = 0; p < MaxPlanes; p++) begin
    automatic longint key = block_key(c, int'(h.die), p, int'(h.block));
    if (!h.plane_mask[p] || holdrun_tag_epoch[c][r.tag] < 0) continue;
    if (!holdrun_block_epoch.exists(key) || holdrun_block_epoch[key] < holdrun_tag_epoch[c][r.tag])
      holdrun_block_epoch[key] = holdrun_tag_epoch[c][r.tag];
  end
  holdrun_copies_done += holdrun_tag_copies[c][r.tag];
  holdrun_tag_copies[c][r.tag] = 0;
endfunction

// Sample at the falling edge, where a handshake seen completes at the next rising edge
task automatic holdrun_monitor();
  forever begin
    @(negedge clk);
    if (!hif.rst_n) begin
      holdrun_mounting = 0;
      for (int c = 0; c < MaxChannels; c++) begin
        holdrun_beats_hdr[c].delete();
        holdrun_beats_left[c].delete();
      end
      continue;
    end
    if (holdrun_mounting && !mount_irq_armed) begin
      holdrun_mounting = 0;
      holdrun_ready_cycle = mount_ready_cycle;
    end
    if (holdrun_mounting && holdrun_ring_cycle == 0 && m_axi_req.aw_valid && m_axi_rsp.aw_ready &&
        longint'(m_axi_req.aw.addr) >= longint'(JournalRing) &&
        longint'(m_axi_req.aw.addr) < longint'(JournalRing) + 16384) begin
      holdrun_ring_cycle = cycle;
      holdrun_ring_addr = longint'(m_axi_req.aw.addr);
      ring_watch_addr = holdrun_ring_addr;
      ring_watch_seen = 0;
      ring_watch_armed = 1;
    end
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) holdrun_header(c, die_req[c]);
      if (die_unit_valid[c] && die_unit_ready[c] && holdrun_beats_hdr[c].size() != 0) begin
        holdrun_unit(c, holdrun_beats_hdr[c][0], die_unit[c]);
        holdrun_beats_left[c][0]--;
        if (holdrun_beats_left[c][0] == 0) begin
          void'(holdrun_beats_hdr[c].pop_front());
          void'(holdrun_beats_left[c].pop_front());
        end
      end
      if (die_rsp_valid[c] && die_rsp_ready[c]) holdrun_response(c, die_rsp[c]);
    end
  end
endtask

// Start before the format, so that the epochs of every metadata program are seen
task automatic holdrun_monitor_start();
  holdrun_epoch_sent = 0;
  holdrun_block_epoch.delete();
  holdrun_mounting = 0;
  holdrun_last_copies = 0;
  holdrun_widest = 0;
  holdrun_holds_seen = 0;
  if (holdrun_watching) return;
  holdrun_watching = 1;
  fork
    holdrun_monitor();
  join_none
endtask

function automatic bit holdrun_holding();
  return holdrun_mounting && holdrun_restart_cycle != 0 && holdrun_ring_cycle == 0 && holdrun_copies != 0;
endfunction

// ---------------------------------------------------------------------------
// Configuration
// ---------------------------------------------------------------------------

// The configuration of ml2_cfg shape 0 (2 channels, 1 die, 2 planes, 4 TLC
// pages, two partitions of 8 superblocks). Shape 1 takes the die of channel
// 0 out of every metadata superblock, which leaves each of them 16 data
// units, and shape 2 also halves the pages, which leaves 8.
function automatic tb_cfg_t holdrun_cfg(int shape, int unsigned range);
  tb_cfg_t c = ml2_cfg(0, range);
  if (shape == 2) c.pages = 2;
  return c;
endfunction


function automatic int unsigned holdrun_range_min(int shape);
  for (int unsigned range = 1; range <= 33; range++)
    if (ml2_rule_holds(holdrun_cfg(shape, range))) return range;
  return 0;
endfunction

// Start at the smallest range whose stream (R - 2) holds the round rule's K,
// and widen while FORMAT refuses it
task automatic holdrun_pick_range(int shape, output tb_cfg_t c, output bit ok);
  logic [31:0] status;
  bit accepted = 0;
  int unsigned first = holdrun_range_min(shape);
  ok = 0;
  if (first < Ml3FirstRange) first = Ml3FirstRange;
  for (int unsigned range = first; range <= 33 && !accepted; range++) begin
    c = holdrun_cfg(shape, range);
    ml2_format_answer(c, accepted, status);
    if (accepted) ml2_range = range;
    else tb_note($sformatf("FORMAT refused metadata 0 to %0d: STATUS=%h", range - 1, status));
  end
  if (!accepted) begin
    tb_error($sformatf("FORMAT refused every metadata range from %0d to 33 superblocks", first));
    return;
  end
  c = fit_space_bound(c);
  tb_note($sformatf("metadata 0 to %0d, round of %0d items, the rule asks for %0d superblocks in the stream",
                    ml2_range - 1, ml2_round(c), ml2_round_sbs(c)));
  ok = 1;
endtask

// Format, fill and run traffic through the first round
task automatic holdrun_setup(int shape, output int unsigned window, output bit ok);
  tb_cfg_t c;
  holdrun_case = $sformatf("seed %0d", seed);

  // Let the forked threads of the testbench start before the first reset, so
  // that the completion poller is stopped while DRAM is scrambled
  wait_cycles(1);
  fork
    ml3_stop_report();
  join_none
  holdrun_pick_range(shape, c, ok);
  if (!ok) return;
  if (shape != 0) ml3_lose_die(c);
  holdrun_monitor_start();
  ml3_start(c, window, ok);
  strict_rule["journal_slot"] = 1;
endtask

// ---------------------------------------------------------------------------
// Steps
// ---------------------------------------------------------------------------

function automatic void holdrun_note_case(string what);
  holdrun_case = {holdrun_case, ", ", what};
  ml3_case = holdrun_case;
endfunction

// Traffic until the log is short, then a cut, so that the next mount finds
// the log without room. With deep set the cut waits for the stream to open
// its last usable superblock, and otherwise it falls up to 3,000 cycles after
// the log is seen short. When the log never goes short the cut falls at the
// end of the wait.
task automatic holdrun_cut_short(int unsigned window, string label, bit deep);
  longint unsigned start = cycle;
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
      if (seen && deep) begin
        start = cycle;
        while (meta_free_count() > ml2_held() && cycle - start < Ml2ShortWait / 2) @(negedge clk);

        // Let the first program into that superblock finish, or the mount
        // finds it empty and restarts in it
        wait_cycles(int'(t_prog + 200 + $urandom % 3_000));
      end else if (seen) begin
        wait_cycles(int'($urandom % 3_000));
      end
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  if (seen)
    tb_note($sformatf("%s: log short, stream in superblock %0d with %0d erased ahead", label, track_meta_block,
                      meta_free_count()));
  else
    tb_note($sformatf("%s: log never seen short, stream in superblock %0d with %0d erased ahead", label,
                      track_meta_block, meta_free_count()));
  holdrun_note_case($sformatf("%s at cycle %0d", label, cycle));
  holdrun_mounting = 0;
  power_cut(-1, label);
endtask

// Start a mount and follow it until it holds or ends. A hold is READY low
// after the restart, with copies of the new epoch and no journal unit on the
// die ports and no record in the journal ring.
task automatic holdrun_watch(string label, output bit held, output bit running);
  logic [31:0] status;
  held = 0;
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
  while (!held && holdrun_mounting && cycle - mount_start_cycle < HoldrunWatchLimit) begin
    wait_cycles(20);
    if (!holdrun_holding()) continue;
    regs.rd(RegStatus, status);
    if (holdrun_ring_cycle != 0) continue;
    if (status[StatusReady] || !status[StatusMountBusy]) begin
      tb_error($sformatf("%s: STATUS=%h with copies of the hold on the die ports and no journal record", label,
                         status));
      return;
    end
    held = 1;
  end
  running = holdrun_mounting;
  if (held)
    tb_note($sformatf("%s: hold seen %0d cycles into the mount, restart in superblock %0d at cycle %0d, copies of epoch %0d labelled %0d",
                      label, cycle - mount_start_cycle, holdrun_restart_block, holdrun_restart_cycle, holdrun_epoch,
                      holdrun_label));
  else if (!running)
    tb_note($sformatf("%s: mount ended after %0d cycles without a hold, restart in superblock %0d", label,
                      cycle - mount_start_cycle, holdrun_restart_block));
  else
    tb_error($sformatf("%s: mount neither held nor ended in %0d cycles, restart at cycle %0d, %0d copies, journal ring written at cycle %0d",
                       label, HoldrunWatchLimit, holdrun_restart_cycle, holdrun_copies, holdrun_ring_cycle));
endtask

// Cut power until the mount holds, each time after traffic that leaves the log short
task automatic holdrun_reach_hold(int unsigned window, string label, output bit ok);
  bit held;
  bit running;
  ok = 0;
  for (int attempt = 1; attempt <= HoldrunAttempts; attempt++) begin
    string what = $sformatf("%s, try %0d", label, attempt);
    holdrun_cut_short(window, {what, ", cut while short"}, attempt % 2 == 1);
    holdrun_watch({what, ", mount"}, held, running);
    if (held) begin
      ok = 1;
      return;
    end
    if (running) return;
    holdrun_settle(window, {what, ", mount without a hold"}, ok);
    if (!ok) return;
    ok = 0;
  end
  tb_error($sformatf("%s: no mount held in %0d tries", label, HoldrunAttempts));
endtask

// Keep what the hold of the last mount left, once it has ended
function automatic void holdrun_hold_done(string label);
  if (holdrun_copies == 0 || holdrun_ring_cycle == 0) return;
  holdrun_holds_seen++;
  holdrun_last_copies = holdrun_copies;
  if (holdrun_blocks.size() > holdrun_widest) holdrun_widest = holdrun_blocks.size();
  tb_note($sformatf("%s: the hold sent %0d copies (%0d answered) to superblocks %s and ended %0d cycles after the restart, READY %0d cycles later",
                    label, holdrun_copies, holdrun_copies_done, holdrun_blocks_text(),
                    holdrun_ring_cycle - holdrun_restart_cycle,
                    holdrun_ready_cycle > holdrun_ring_cycle ? holdrun_ready_cycle - holdrun_ring_cycle : 0));
endfunction

// The first record of the mount in the journal ring is the EPOCH record at G
// with the new epoch. Take it from the write beat, because the four ring units
// are used in turn and a short log can pad enough units before READY to write
// that slot again.
task automatic holdrun_check_epoch_record(string label);
  jrec_t rec;
  if (holdrun_ring_cycle == 0) begin
    tb_error($sformatf("%s: no record reached the journal ring before READY", label));
    return;
  end
  if (!ring_watch_seen) begin
    tb_error($sformatf("%s: no write beat reached %h after its burst address", label, holdrun_ring_addr));
    return;
  end
  rec = jrec_t'(ring_watch_data);
  ring_watch_armed = 0;
  if (rec.typ != JrEpoch)
    tb_error($sformatf("%s: first record of the mount at %h is of type %0d with sequence %0d, expected EPOCH%s",
                       label, holdrun_ring_addr, rec.typ, rec.seq,
                       holdrun_epoch >= 0 ? $sformatf(" at %0d", holdrun_label) : ""));
  else if (holdrun_epoch >= 0 && (int'(rec.map_idx[15:0]) != holdrun_epoch || rec.seq != holdrun_label))
    tb_error($sformatf("%s: EPOCH record at %0d for epoch %0d, the hold's copies carry epoch %0d and label %0d", label,
                       rec.seq, rec.map_idx[15:0], holdrun_epoch, holdrun_label));
endtask

// Let a mount that is running end, then read back, run traffic and read back again
task automatic holdrun_settle(int unsigned window, string label, output bit ok);
  mount_finish(ok);
  if (!ok) begin
    tb_error($sformatf("%s: mount failed (%s)", label, holdrun_case));
    cut_dump_superblocks();
    return;
  end
  holdrun_hold_done(label);
  holdrun_check_epoch_record(label);
  if (holdrun_copies == 0) tb_note($sformatf("%s: mount ended without a hold", label));
  read_back_all = 1;
  read_back(window, label);
  check_replay_prefix(label);
  restore_models(label);
  read_back_all = 0;
  $display("MEASURE %s: %s took %0d cycles, %0d units read back", test_name, label, mount_cycles, back_gen.size());
  ml2_traffic_after(window, label, ok);
  if (!ok) tb_error($sformatf("%s: traffic stopped (%s)", label, holdrun_case));
endtask

// Cut a hold that has been seen: a little after its first copies are
// answered, early after one to three copies are sent, in the middle after
// about half of the copies that the last whole hold sent, or right as it
// ends, when the mount writes its first journal record
task automatic holdrun_cut_hold(holdrun_cut_e kind, int unsigned round_size, string label);
  int unsigned expected = holdrun_last_copies != 0 ? holdrun_last_copies : round_size;
  int unsigned target;
  string where;
  longint unsigned start = cycle;
  case (kind)
    HoldrunEarly: target = 1 + $urandom % 3;
    HoldrunMiddle: target = expected / 4 + 1 + $urandom % (expected / 2 + 1);
    default: target = 0;
  endcase

  // Wait for the point in the hold
  if (kind == HoldrunEnd) begin
    while (holdrun_mounting && holdrun_ring_cycle == 0 && cycle - start < HoldrunWatchLimit) @(negedge clk);
    wait_cycles(int'($urandom % (HoldrunEndSpread + 1)));
  end else if (kind == HoldrunFirstBatch) begin
    while (holdrun_holding() && holdrun_copies_done == 0 && cycle - start < HoldrunWatchLimit) @(negedge clk);
    wait_cycles(int'($urandom % 200));
  end else begin
    while (holdrun_holding() && holdrun_copies < target && cycle - start < HoldrunWatchLimit) @(negedge clk);
    if (kind == HoldrunEarly) wait_cycles(int'($urandom % (t_prog / 2)));
  end
  if (!mount_irq_armed) where = "after READY";
  else if (holdrun_ring_cycle != 0) where = $sformatf("%0d cycles after the first journal record", cycle - holdrun_ring_cycle);
  else where = "in the hold";
  tb_note($sformatf("%s: cut %s, %0d copies sent (%0d answered, target %0d of about %0d) to superblocks %s", label,
                    where, holdrun_copies, holdrun_copies_done, target, expected, holdrun_blocks_text()));
  if (kind != HoldrunEnd && holdrun_ring_cycle != 0)
    tb_note($sformatf("%s: the hold ended after %0d copies, before its cut point", label, holdrun_copies));
  holdrun_note_case($sformatf("%s at cycle %0d (%s, %0d copies sent, %0d answered)", label, cycle, where,
                              holdrun_copies, holdrun_copies_done));
  holdrun_cut_answered = holdrun_copies_done;
  holdrun_mounting = 0;
  mount_irq_armed = 0;
  power_cut(-1, label);
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// A cut early in a hold that needs the restart superblock and the one after
// it, then a mount left alone that must reach READY and carry traffic. A
// first cut falls once a batch of a hold is on flash, so that the next mount
// restarts after it with a longer hold. The cut in that hold falls before
// any of its copies is answered, which leaves flash as the hold found it, so
// the mount left alone repeats the same hold, and the superblocks it writes
// show what the cut hold needed. The row is repeated until that hold takes
// two superblocks.
task automatic test_holdrun_early(int shape);
  int unsigned window;
  int unsigned round_size;
  bit two = 0;
  bit held;
  bit running;
  bit ok;
  holdrun_setup(shape, window, ok);
  if (!ok) return;
  round_size = int'(ml2_round(cfg));
  for (int attempt = 1; attempt <= HoldrunAttempts && !two; attempt++) begin
    string label = $sformatf("row %0d", attempt);
    int restart;
    logic [31:0] restart_label;
    holdrun_reach_hold(window, label, ok);
    if (!ok) return;
    holdrun_cut_hold(HoldrunFirstBatch, round_size, {label, ", first batch of a hold on flash"});

    // Cut the next hold before its first copies are answered
    holdrun_watch({label, ", mount after the first batch"}, held, running);
    if (running && !held) return;
    if (!held) begin
      holdrun_settle(window, {label, ", mount after the first batch"}, ok);
      if (!ok) return;
      continue;
    end
    restart = holdrun_restart_block;
    restart_label = holdrun_label;
    holdrun_cut_hold(HoldrunEarly, round_size, {label, ", early in the hold"});

    // The mount after the cut is left alone
    holdrun_watch({label, ", mount left alone"}, held, running);
    if (running && !held) return;
    if (held && (holdrun_restart_block != restart || holdrun_label != restart_label))
      tb_note($sformatf("%s: the mount left alone restarted in superblock %0d with label %0d, the cut hold in %0d with %0d",
                        label, holdrun_restart_block, holdrun_label, restart, restart_label));
    two = held && holdrun_cut_answered == 0 && holdrun_restart_block == restart && holdrun_label == restart_label;
    holdrun_settle(window, {label, ", mount left alone"}, ok);
    if (!ok) return;
    two = two && holdrun_blocks.size() >= 2;
  end
  if (!two)
    tb_error($sformatf("no cut hold was seen to need two metadata superblocks in %0d rows (widest hold %0d)",
                       HoldrunAttempts, holdrun_widest));
  if (errors == 0)
    $display("MEASURE %s: metadata 0 to %0d, round of %0d items, early cut in a hold of %0d copies over superblocks %s, repeated whole by the mount left alone (%s)",
             test_name, ml2_range - 1, round_size, holdrun_last_copies, holdrun_blocks_text(), holdrun_case);
endtask

// A run of three to five cuts, each in the hold of the mount before it: the
// first early, the second in the middle, the last as the hold ends, and
// those between early or in the middle. A mount that ends without a hold
// after a cut in the middle is read back, and the run goes on from a new hold.
// HOLDRUN_CUTS sets the length of the run, and HOLDRUN_LEARN=0 leaves out the
// whole hold that first gives the number of copies.
task automatic test_holdrun_run(int shape);
  int unsigned window;
  int unsigned round_size;
  int wanted = 3 + int'($urandom % 3);
  int learn = 1;
  holdrun_cut_e kinds[$];
  string plan = "";
  bit held = 1;
  bit running;
  bit ok;
  void'($value$plusargs("HOLDRUN_CUTS=%d", wanted));
  void'($value$plusargs("HOLDRUN_LEARN=%d", learn));
  holdrun_setup(shape, window, ok);
  if (!ok) return;
  round_size = int'(ml2_round(cfg));
  kinds.push_back(HoldrunEarly);
  kinds.push_back(HoldrunMiddle);
  for (int i = 2; i < wanted - 1; i++) kinds.push_back($urandom % 2 ? HoldrunMiddle : HoldrunEarly);
  kinds.push_back(HoldrunEnd);
  foreach (kinds[i]) plan = {plan, i == 0 ? "" : ", ", kinds[i].name()};
  tb_note($sformatf("run of %0d cuts in holds: %s", wanted, plan));

  // Let one hold run to its end, to learn how many copies it sends
  if (learn != 0) begin
    holdrun_reach_hold(window, "first hold", ok);
    if (!ok) return;
    holdrun_settle(window, "first hold left alone", ok);
    if (!ok) return;
  end

  holdrun_reach_hold(window, "run", ok);
  if (!ok) return;
  foreach (kinds[i]) begin
    string label = $sformatf("cut %0d of the run", i + 1);
    if (i != 0) begin
      holdrun_watch($sformatf("mount after cut %0d", i), held, running);
      if (running && !held) return;
      if (!held) begin
        tb_note($sformatf("mount after cut %0d (%s) ended without a hold", i, kinds[i-1].name()));
        holdrun_settle(window, $sformatf("mount after cut %0d", i), ok);
        if (!ok) return;
        holdrun_reach_hold(window, $sformatf("hold for cut %0d", i + 1), ok);
        if (!ok) return;
      end
    end
    holdrun_cut_hold(kinds[i], round_size, label);
  end

  // The mount after the run is left alone
  holdrun_watch("mount after the run", held, running);
  if (running && !held) return;
  holdrun_settle(window, "mount after the run", ok);
  if (!ok) return;
  if (errors == 0)
    $display("MEASURE %s: metadata 0 to %0d, run of %0d cuts in holds (%s), every command completed and every flushed write read back (%s)",
             test_name, ml2_range - 1, wanted, plan, holdrun_case);
endtask

// A cut after the hold has ended and before READY, while the mount appends
// its EPOCH record and closes its open superblocks. A whole hold first gives
// the span from the first journal record to READY, and the cut falls at a
// seeded point of it.
task automatic test_holdrun_ready(int shape);
  int unsigned window;
  longint unsigned span = HoldrunReadySpan;
  bit cut_done = 0;
  bit held;
  bit running;
  bit ok;
  holdrun_setup(shape, window, ok);
  if (!ok) return;
  holdrun_reach_hold(window, "first hold", ok);
  if (!ok) return;
  holdrun_settle(window, "first hold left alone", ok);
  if (!ok) return;
  if (holdrun_ready_cycle > holdrun_ring_cycle + HoldrunReadyMargin) span = holdrun_ready_cycle - holdrun_ring_cycle;

  for (int attempt = 1; attempt <= HoldrunAttempts && !cut_done; attempt++) begin
    string label = $sformatf("row %0d", attempt);
    longint unsigned offset;
    holdrun_reach_hold(window, label, ok);
    if (!ok) return;
    while (holdrun_mounting && holdrun_ring_cycle == 0 && cycle - mount_start_cycle < HoldrunWatchLimit)
      @(negedge clk);
    offset = HoldrunReadyMargin + longint'($urandom) % (span > 2 * HoldrunReadyMargin ? span - 2 * HoldrunReadyMargin : 1);
    while (holdrun_mounting && cycle < holdrun_ring_cycle + offset) @(negedge clk);
    if (!holdrun_mounting) begin
      tb_note($sformatf("%s: READY rose %0d cycles after the first journal record, before the cut at %0d", label,
                        holdrun_ready_cycle - holdrun_ring_cycle, offset));
      if (holdrun_ready_cycle > holdrun_ring_cycle + HoldrunReadyMargin)
        span = holdrun_ready_cycle - holdrun_ring_cycle;
      holdrun_settle(window, {label, ", mount"}, ok);
      if (!ok) return;
      continue;
    end
    tb_note($sformatf("%s: cut %0d cycles after the first journal record, %0d OOB reads of the close so far, READY low",
                      label, cycle - holdrun_ring_cycle, holdrun_close_reads));
    holdrun_note_case($sformatf("%s, cut at cycle %0d, %0d cycles after the hold ended", label, cycle,
                                cycle - holdrun_ring_cycle));
    holdrun_mounting = 0;
    mount_irq_armed = 0;
    power_cut(-1, {label, ", between the hold and READY"});
    cut_done = 1;
  end
  if (!cut_done) begin
    tb_error($sformatf("READY rose before the cut in each of %0d tries", HoldrunAttempts));
    return;
  end

  // The mount after the cut is left alone
  holdrun_watch("mount after the cut", held, running);
  if (running && !held) return;
  holdrun_settle(window, "mount after the cut", ok);
  if (!ok) return;
  if (errors == 0)
    $display("MEASURE %s: metadata 0 to %0d, cut between the end of a hold and READY, every command completed and every flushed write read back (%s)",
             test_name, ml2_range - 1, holdrun_case);
endtask

task automatic run_holdrun_test(string name, output bit found);
  found = 1;
  if (ml2_named(name, "hold_early_cut_")) test_holdrun_early(1);
  else if (ml2_named(name, "hold_early_small_")) test_holdrun_early(2);
  else if (ml2_named(name, "hold_cut_run_")) test_holdrun_run(1);
  else if (ml2_named(name, "hold_ready_cut_")) test_holdrun_ready(1);
  else found = 0;
endtask
