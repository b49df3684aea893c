// Power-fail, program-failure and mount tests

localparam int unsigned MetaFailCopies = 2;
localparam int unsigned LastFreeWait = 400_000;
localparam int unsigned EraseTries = 3;
localparam int unsigned HoldCuts = 3;
localparam int unsigned HoldRounds = 6;
localparam int GapBlock = 61;
localparam int unsigned GapRounds = 4;

// Die-port tracker: metadata superblocks erased and not yet written, unit kinds
// of each program, metadata epochs, program failures and erase headers
bit              track_running;
bit              track_meta_free[int];
int              track_meta_block = -1;
int unsigned     track_meta_opens;
int unsigned     track_tag_copies[MaxChannels][1 << DieTagWidth];
int unsigned     track_copies_done;
int              track_host_block = -1;
die_req_t        track_units_hdr[MaxChannels][$];
int              track_units_left[MaxChannels][$];
die_req_t        track_tag_hdr[MaxChannels][1 << DieTagWidth];
logic [15:0]     track_tag_kinds[MaxChannels][1 << DieTagWidth];
int              track_epoch_expect = -1;
int unsigned     track_epoch_units;
int unsigned     track_epoch_wrong;
int unsigned     track_bbt_copies;
int unsigned     track_fails;
die_req_t        track_fail_hdr;
int              track_fail_channel;
bit              track_erase_armed;
longint unsigned track_erase_cycle;
int              track_erase_block = -1;
int unsigned     track_erase_headers[int];
int              track_erase_log_block[$];
longint unsigned track_erase_log_cycle[$];
int unsigned     track_journal_done;
int unsigned     track_meta_done;
int              track_journal_block = -1;
int              track_stay_block = -1;
int              track_stay_page = -1;
int unsigned     track_stay_programs;

function automatic void track_clear();
  track_meta_free.delete();
  track_meta_block = -1;
  track_host_block = -1;
  track_epoch_expect = -1;
  track_epoch_units = 0;
  track_epoch_wrong = 0;
  track_bbt_copies = 0;
  track_fails = 0;
  track_erase_armed = 0;
  track_erase_cycle = 0;
  track_erase_block = -1;
  track_erase_headers.delete();
  track_erase_log_block.delete();
  track_erase_log_cycle.delete();
  track_journal_done = 0;
  track_meta_done = 0;
  track_journal_block = -1;
  track_stay_block = -1;
  track_stay_page = -1;
  track_stay_programs = 0;
endfunction

function automatic void track_unit(int c, die_req_t h, die_unit_t u);
  if (h.op != DieProgram) return;
  track_tag_kinds[c][h.tag][int'(u.oob.kind)] = 1'b1;
  if (u.oob.kind inside {OobCkptMap, OobCkptBitmap, OobCkptSbt, OobCkptPart, OobCkptBbt}) track_tag_copies[c][h.tag]++;
  if (u.oob.kind >= OobJournal && track_epoch_expect >= 0) begin
    int epoch = int'({u.oob.aux[15:8], u.oob.epoch});
    int expected = track_epoch_expect;
    track_epoch_units++;
    if (epoch != expected) begin
      track_epoch_wrong++;
      tb_error($sformatf("ch%0d die%0d: %s unit to block %0d page %0d carries epoch %0d, expected %0d", c, h.die,
                         u.oob.kind.name(), h.block, h.page, epoch, expected));
    end
  end
endfunction

function automatic void track_header(int c, die_req_t h);
  int block = int'(h.block);
  track_tag_hdr[c][h.tag] = h;
  track_tag_kinds[c][h.tag] = '0;
  track_tag_copies[c][h.tag] = 0;

  // Follow the metadata superblocks from erase to first program
  if (h.op == DieErase && cut_is_meta(block)) track_meta_free[block] = 1;
  if (h.op == DieProgram && !h.pf && cut_is_meta(block)) begin
    track_meta_block = block;
    if (track_meta_free.exists(block) && track_meta_free[block]) begin
      track_meta_free[block] = 0;
      track_meta_opens++;
      tb_note($sformatf("metadata superblock %0d opened, %0d others erased", block, meta_free_count()));
    end
  end
  if (h.op == DieProgram && !h.pf && h.first.oob.kind == OobHost) track_host_block = block;

  // Count later rows written into a superblock after a program failure in it
  if (h.op == DieProgram && !h.pf && block == track_stay_block && int'(h.page) > track_stay_page)
    track_stay_programs++;

  // Count erase headers per block, and stamp the first one once armed
  if (h.op == DieErase) begin
    track_erase_headers[block] = track_erase_headers.exists(block) ? track_erase_headers[block] + 1 : 1;
    track_erase_log_block.push_back(block);
    track_erase_log_cycle.push_back(cycle);
    if (track_erase_armed && is_data_block(block)) begin
      track_erase_cycle = cycle;
      track_erase_block = block;
      track_erase_armed = 0;
    end
  end

  if (h.count != 0) track_unit(c, h, h.first);
  if (h.count > 1) begin
    track_units_hdr[c].push_back(h);
    track_units_left[c].push_back(int'(h.count) - 1);
  end
endfunction

function automatic void track_response(int c, die_rsp_t r);
  die_req_t h = track_tag_hdr[c][r.tag];
  if (h.op != DieProgram) return;
  if (r.status == DieOk && track_tag_kinds[c][r.tag][int'(OobCkptBbt)]) track_bbt_copies++;
  if (r.status == DieOk) track_copies_done += track_tag_copies[c][r.tag];
  if (r.status == DieOk && !h.pf && cut_is_meta(int'(h.block))) track_meta_done++;
  if (r.status == DieOk && track_tag_kinds[c][r.tag][int'(OobJournal)]) begin
    track_journal_done++;
    track_journal_block = int'(h.block);
  end
  if (r.status == DieProgFail) begin
    track_fails++;
    track_fail_hdr = h;
    track_fail_channel = c;
    tb_note($sformatf("ch%0d die%0d: program to block %0d page %0d mask %b failed", c, h.die, h.block, h.page,
                      h.plane_mask));
  end
endfunction

// Sample at the falling edge, where a handshake seen completes at the next rising edge
task automatic track_monitor();
  forever begin
    @(negedge clk);
    if (!hif.rst_n) begin
      for (int c = 0; c < MaxChannels; c++) begin
        track_units_hdr[c].delete();
        track_units_left[c].delete();
      end
      continue;
    end
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) track_header(c, die_req[c]);
      if (die_unit_valid[c] && die_unit_ready[c] && track_units_hdr[c].size() != 0) begin
        track_unit(c, track_units_hdr[c][0], die_unit[c]);
        track_units_left[c][0]--;
        if (track_units_left[c][0] == 0) begin
          void'(track_units_hdr[c].pop_front());
          void'(track_units_left[c].pop_front());
        end
      end
      if (die_rsp_valid[c] && die_rsp_ready[c]) track_response(c, die_rsp[c]);
    end
  end
endtask

// Start the tracker before the format, so that it sees the metadata erases
task automatic track_start();
  track_clear();
  if (track_running) return;
  track_running = 1;
  fork
    track_monitor();
  join_none
endtask

// Member bit of the window mask for each plane of a die program
function automatic logic [63:0] members_of(int c, die_req_t h);
  logic [63:0] mask = '0;
  for (int p = 0; p < MaxPlanes; p++) if (h.plane_mask[p]) mask[c * 8 + int'(h.die) * 2 + p] = 1'b1;
  return mask;
endfunction

task automatic window_mask(int sb, output logic [63:0] mask);
  logic [31:0] lo;
  logic [31:0] hi;
  regs.wr(RegSbInfoSel, sb);
  regs.rd(RegSbInfoMaskLo, lo);
  regs.rd(RegSbInfoMaskHi, hi);
  mask = {hi, lo};
endtask

// Five metadata superblocks of two good members each, so that the log runs
// out of free superblocks within a short test
function automatic tb_cfg_t short_log_cfg();
  tb_cfg_t c = cut_small_log_cfg();
  c.pad_timeout = 64;
  return c;
endfunction

// ---------------------------------------------------------------------------
// Power fail
// ---------------------------------------------------------------------------

// Metadata superblocks erased and not yet written
function automatic int meta_free_count();
  int free = 0;
  foreach (track_meta_free[sb]) if (track_meta_free[sb]) free++;
  return free;
endfunction

// Erased superblocks that the log holds back from traffic: the reserve and
// the room, or the restart superblock alone below five usable superblocks
function automatic int meta_held(int usable);
  return (usable >= 5) ? 2 : 1;
endfunction

// Start a mount and return once it has ended or restarted the metadata stream
// in the last erased superblock, where it holds until the log reclaims
int unsigned hold_copies_base;

task automatic mount_watch_last(output bit last);
  logic [31:0] status;
  int unsigned opens;
  last = 0;
  mount_start();
  opens = track_meta_opens;
  hold_copies_base = track_copies_done;
  do begin
    wait_cycles(200);
    regs.rd(RegStatus, status);
    if (track_meta_opens != opens && meta_free_count() == 0 && status[StatusMountBusy]) last = 1;
  end while (!last && status[StatusMountBusy] && cycle - mount_start_cycle < CutMountLimit);
  if (last) tb_note($sformatf("mount restarted in the last erased metadata superblock %0d after %0d cycles",
                              track_meta_block, cycle - mount_start_cycle));
endtask

// Read the window back after a mount that ended on its own
task automatic hold_read_back(int unsigned window, string label, output bit ok);
  mount_finish(ok);
  if (!ok) begin
    cut_dump_superblocks();
    return;
  end
  read_back_all = 1;
  read_back(window, label);
  check_replay_prefix(label);
  restore_models(label);
  read_back_all = 0;
  $display("MEASURE %s: %s mount took %0d cycles, %0d units read back", test_name, label, mount_cycles,
           back_gen.size());
endtask

// Traffic until the metadata stream has only the held superblocks erased
// ahead, and on for a short while, so that its current superblock holds intact
// units at the cut but the log has not yet reclaimed the oldest
task automatic traffic_to_last(int unsigned window, int held);
  longint unsigned start = cycle;
  int unsigned more = 1_000 + $urandom % 4_000;
  fork
    begin
      fork
        cut_traffic(window);
      join_none
      while (meta_free_count() > held && cycle - start < LastFreeWait) @(negedge clk);
      start = cycle;
      while (meta_free_count() == held && cycle - start < more) @(negedge clk);
      disable fork;
    end
  join
  tb_note($sformatf("%0d metadata superblocks erased ahead of superblock %0d", meta_free_count(), track_meta_block));
endtask

// Power fail as the metadata stream writes its last free superblock, with
// host writes in flight, then a cut soon after the flush and a mount. The log
// is driven through cuts and mounts until that state is reached. The log keeps
// the superblock before the oldest in use erased, so traffic must never reach
// it. The warning then comes when the log is as short of space as it became.
task automatic test_pf_meta_last_free();
  int unsigned window = 256;
  logic [31:0] head;
  logic [31:0] durable;
  int delay = int'($urandom % 400);
  int fewest = -1;
  bit seen = 0;
  bit ok;
  tb_cfg_t c = short_log_cfg();
  int held = meta_held(c.meta_last - c.meta_first + 1);
  c.ckpt_rate = 1;
  strict_rule["write_seq"] = 1;
  strict_rule["journal_slot"] = 1;
  gc_fast_flash();
  cut_mix = '{32, 80, 15, 0, 5};
  track_start();
  pf_monitor_clear();
  bring_up(c);
  cut_monitor_start();
  fill_window(window);
  for (int round = 0; round < 4 && !seen; round++) begin
    longint unsigned start = cycle;
    fork
      begin
        fork
          cut_traffic(window);
        join_none
        while (meta_free_count() != 0 && cycle - start < LastFreeWait) begin
          if (fewest < 0 || meta_free_count() < fewest) fewest = meta_free_count();
          @(negedge clk);
        end
        if (meta_free_count() == 0) begin
          seen = 1;
          tb_error($sformatf("round %0d: the metadata stream opened superblock %0d, the last erased one", round,
                             track_meta_block));
          raise_power_fail();
          regs.rd(RegJrnlHead, head);
          regs.rd(RegJrnlDurable, durable);
          if (head != durable) check_power_fail_flush("pf_meta_last_free");
        end
        disable fork;
      end
    join
    if (seen) break;
    tb_note($sformatf("round %0d: %0d metadata superblocks still erased, fewest so far %0d", round,
                      meta_free_count(), fewest));
    power_cut(-1, $sformatf("round %0d", round));
    cut_mount_round(window, $sformatf("round %0d", round), ok, 0);
    if (!ok) return;
  end

  // Show that the log came within one superblock of those it holds back
  if (!seen) begin
    $display("MEASURE pf_meta_last_free: fewest erased metadata superblocks ahead of the stream in traffic %0d",
             fewest);
    if (fewest > held + 1)
      tb_error($sformatf("the log never ran short: %0d erased superblocks ahead at least, %0d held back", fewest,
                         held));

    // Raise the warning once the log is as short of space as it came in traffic
    begin
      longint unsigned start = cycle;
      fork
        begin
          fork
            cut_traffic(window);
          join_none
          while (meta_free_count() > fewest && cycle - start < LastFreeWait) @(negedge clk);
          raise_power_fail();
          disable fork;
        end
      join
    end
    regs.rd(RegJrnlHead, head);
    regs.rd(RegJrnlDurable, durable);
    tb_note($sformatf("warning with %0d erased metadata superblocks ahead of superblock %0d, JRNL_HEAD %0d, JRNL_DURABLE %0d",
                      meta_free_count(), track_meta_block, head, durable));

    // With every record on flash no power-fail program is due
    if (head != durable) begin
      check_power_fail_flush("pf_meta_last_free");
    end else begin
      wait_cycles(2000);
      if (pf_programs != 0) tb_error($sformatf("%0d power-fail programs with no record off flash", pf_programs));
      $display("MEASURE pf_meta_last_free: every record was on flash at the warning, no power-fail program");
    end
  end
  wait_cycles(delay);
  power_cut(-1, $sformatf("%0d cycles after the power-fail flush", delay));
  cut_mount_round(window, "pf_meta_last_free", ok, 0);
endtask

// Five metadata superblocks, of which 59 has no good member and 61 keeps a
// single data member. The four usable ones leave the log without a reserve,
// as failures beyond the FORMAT rule would. When the stream enters 61 with the
// updates held, the round spills into 62, and a cut there leaves the mount a
// single erased superblock, where it restarts and holds. With a reserve the
// mounts after these cuts never reached the last erased superblock.
localparam int HoldUsable = 4;

function automatic tb_cfg_t hold_cfg();
  tb_cfg_t c = short_log_cfg();
  c.ckpt_rate = 1;
  c.part_enable = '{1, 1};
  c.part_first = '{0, 8};
  c.part_last = '{7, 23};
  for (int ch = 0; ch < c.channels; ch++)
    for (int d = 0; d < c.dies; d++)
      for (int p = 0; p < c.planes; p++) factory_bad[block_key(ch, d, p, 59)] = 1;
  for (int p = 0; p < c.planes; p++) factory_bad[block_key(1, 0, p, 61)] = 1;
  return c;
endfunction

// Cuts in a row while mounts hold in the last erased metadata superblock. The
// first cuts fall with part of the hold's round on flash, the first of them
// after a power-fail warning. The last falls as soon as the round is whole,
// before the log erases the oldest superblock. The mount after them must
// restart without a hold and restore every flushed write.
task automatic test_meta_hold_cuts();
  int unsigned window = 256;
  int unsigned round_size;
  int unsigned held = 0;
  bit whole_cut = 0;
  bit last;
  bit ok;
  tb_cfg_t c = hold_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["journal_slot"] = 1;
  gc_fast_flash();
  cut_mix = '{32, 80, 15, 0, 5};
  track_start();
  pf_monitor_clear();
  bring_up(c);
  cut_monitor_start();
  fill_window(window);

  // Take the round from the configuration in use, whose OP_PCT the space bound may have raised
  round_size = round_items(cfg);
  tb_note($sformatf("checkpoint round of %0d items", round_size));
  for (int round = 0; round < HoldRounds && !whole_cut; round++) begin
    traffic_to_last(window, meta_held(HoldUsable));
    power_cut(-1, $sformatf("round %0d", round));
    mount_watch_last(last);
    while (last && !whole_cut) begin
      longint unsigned start = cycle;
      int unsigned target;
      held++;
      target = (held < HoldCuts) ? 1 + $urandom % (round_size - 1) : round_size;

      // Wait for the copies of the hold to reach the target
      while (track_copies_done - hold_copies_base < target && cycle - start < CutMountLimit) @(negedge clk);
      if (track_copies_done - hold_copies_base < target) begin
        tb_error($sformatf("hold %0d put %0d of %0d copies on flash", held, track_copies_done - hold_copies_base,
                           target));
        return;
      end

      // Raise the warning in the first hold. No record is appended in a hold,
      // so no power-fail program may follow.
      if (held == 1) begin
        logic [31:0] head;
        logic [31:0] durable;
        raise_power_fail();
        regs.rd(RegJrnlHead, head);
        regs.rd(RegJrnlDurable, durable);
        if (head != durable) tb_error($sformatf("JRNL_HEAD %0d and JRNL_DURABLE %0d differ in a hold", head, durable));
        wait_cycles(int'($urandom % 2000));
        if (pf_programs != 0) tb_error($sformatf("%0d power-fail programs during a hold", pf_programs));
      end
      mount_irq_armed = 0;
      power_cut(-1, $sformatf("round %0d, hold %0d with %0d of %0d copies on flash", round, held,
                              track_copies_done - hold_copies_base, round_size));

      // Judge the round by what reached flash, since one program can carry several copies
      whole_cut = (track_copies_done - hold_copies_base >= round_size);
      mount_watch_last(last);

      // A partial round makes the mount reuse the newest superblock and hold again
      if (!whole_cut && !last) tb_error($sformatf("the mount after hold %0d did not hold again", held));
    end
    if (whole_cut && last) tb_error("the mount after a whole round of the hold held again");
    hold_read_back(window, $sformatf("round %0d", round), ok);
    if (!ok) return;
  end
  if (!whole_cut) tb_error($sformatf("only %0d cuts fell into a hold, %0d wanted", held, HoldCuts));
  $display("MEASURE meta_hold_cuts: %0d cuts in a row during holds, the last with the round whole, every round read back",
           held);
endtask

// Five metadata superblocks that keep one die on each channel, of which 61 has
// no good member at all, and two partitions, so that a round of the checkpoint
// spans more than one metadata superblock
function automatic tb_cfg_t gap_cfg();
  tb_cfg_t c = short_log_cfg();
  c.meta_first = 59;
  c.ckpt_rate = 1;
  c.part_enable = '{1, 1};
  c.part_first = '{0, 14};
  c.part_last = '{13, 27};
  for (int sb = c.meta_first; sb <= c.meta_last; sb++)
    for (int ch = 0; ch < c.channels; ch++)
      for (int d = 0; d < c.dies; d++)
        for (int p = 0; p < c.planes; p++)
          if (d != 0 || sb == GapBlock) factory_bad[block_key(ch, d, p, sb)] = 1;
  return c;
endfunction

// Cuts while the stream writes the superblock before the unusable one or the
// one before that, so that the mount restarts with the unusable superblock
// between the restart superblock and the oldest in use. Every mount must be
// followed by traffic that completes, and by a read-back of every flushed write.
task automatic test_meta_gap_restart();
  int unsigned window = 256;
  int targets[$] = '{GapBlock - 1, GapBlock - 2};
  bit ok;
  tb_cfg_t c = gap_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["journal_slot"] = 1;
  gc_fast_flash();
  cut_mix = '{32, 80, 15, 0, 5};
  track_start();
  bring_up(c);
  cut_monitor_start();
  fill_window(window);
  for (int round = 0; round < GapRounds; round++) begin
    int target = targets[round % targets.size()];
    int unsigned opens = track_meta_opens;
    int unsigned more = 500 + $urandom % 3_000;
    longint unsigned start = cycle;
    bit reached = 0;
    string label = $sformatf("round %0d", round);

    // Run traffic until the stream opens the target, and on for a while in it
    fork
      begin
        fork
          cut_traffic(window);
        join_none
        while (!reached && cycle - start < LastFreeWait) begin
          @(negedge clk);
          reached = (track_meta_opens != opens) && (track_meta_block == target);
          opens = track_meta_opens;
        end
        if (reached) begin
          start = cycle;
          while (track_meta_block == target && cycle - start < more) @(negedge clk);
        end
        disable fork;
      end
    join
    if (!reached) begin
      tb_error($sformatf("%s: the metadata stream did not open superblock %0d within %0d cycles", label, target,
                         LastFreeWait));
      return;
    end
    tb_note($sformatf("%s: cut with the stream in superblock %0d, %0d erased ahead", label, track_meta_block,
                      meta_free_count()));
    power_cut(-1, label);
    cut_mount_round(window, label, ok, 1);
    if (!ok) return;
  end
  $display("MEASURE meta_gap_restart: %0d mounts with superblock %0d unusable, every one read back after traffic",
           GapRounds, GapBlock);
endtask

// Power fail while erases of a victim are still queued: no erase header may
// follow the warning. Tried again after a mount when every erase had left.
task automatic test_pf_erase_queued();
  int unsigned window;
  bit ok;
  bit queued = 0;
  tb_cfg_t c = cut_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["pf_erase"] = 1;
  cut_mix = '{32, 70, 15, 5, 10};
  track_start();
  pf_monitor_clear();
  bring_up(c);
  cut_monitor_start();

  // A third of the partition live, so that GC erases victims under the
  // traffic and still settles after the mount
  window = hst.part_capacity[0] * 30 / 100;
  fill_window(window);
  for (int attempt = 0; attempt < EraseTries && !queued; attempt++) begin
    int dies;
    int sent;
    int late;
    logic [63:0] victim_mask;
    late = pf_late_erases;
    track_erase_armed = 1;
    track_erase_cycle = 0;
    fork
      begin
        fork
          cut_traffic(window);
        join_none
        while (track_erase_cycle == 0 && cycle < timeout_cycles - 600_000) @(negedge clk);
        if (track_erase_cycle != 0) raise_power_fail();
        disable fork;
      end
    join
    if (track_erase_cycle == 0) begin
      tb_error("no erase of a data superblock was seen on a die port");
      return;
    end

    // Erase headers of the victim sent before the warning took effect
    wait_cycles(20_000);
    sent = 0;
    foreach (track_erase_log_block[i])
      if (track_erase_log_block[i] == track_erase_block && track_erase_log_cycle[i] >= track_erase_cycle &&
          track_erase_log_cycle[i] <= pf_edge_cycle + 3)
        sent++;
    victim_mask = expected_mask(track_erase_block);
    dies = 0;
    for (int ch = 0; ch < cfg.channels; ch++)
      for (int d = 0; d < cfg.dies; d++) if (victim_mask[ch*8+d*2+:2] != 0) dies++;
    queued = sent < dies;
    tb_note($sformatf("attempt %0d: victim %0d has %0d dies, %0d erases sent by the warning, %0d erase headers after it",
                      attempt, track_erase_block, dies, sent, pf_late_erases - late));
    $display("MEASURE pf_erase_queued: attempt %0d, %0d of %0d erases of superblock %0d queued at the warning, %0d erase headers offered after it",
             attempt, dies - sent, dies, track_erase_block, pf_late_erases - late);
    power_cut(-1, $sformatf("attempt %0d, after the warning", attempt));
    cut_mount_round(window, $sformatf("pf_erase_queued attempt %0d", attempt), ok, 0);
    if (!ok) return;
  end
  if (!queued) tb_error($sformatf("every erase of the victim had left before the warning in %0d attempts", EraseTries));
endtask

// ---------------------------------------------------------------------------
// Program failures
// ---------------------------------------------------------------------------

// A data program fails while further programs of its superblock wait for
// the same die. None of them may reach the failed block.
task automatic test_prog_fail_queued();
  int unsigned window = 512;
  int lba = 0;
  int victim;
  logic [31:0] value;
  longint unsigned start;
  tb_cfg_t c = cut_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["retired_block_used"] = 1;
  strict_rule["prog_after_fail"] = 1;
  track_start();
  bring_up(c);

  // Slow programs and large writes fill the program queue of every die. Keep
  // 16 writes of 64 units in flight, eight times what the data queues of the
  // four dies hold. More would not drain in time, because at 3,000 cycles a
  // program the dies place about 400 units per 50,000 cycles before any GC.
  t_prog = 3000;
  hst.max_in_flight = 16;
  for (int i = 0; i < 8; i++) begin
    hst.write(0, lba, 64);
    lba = (lba + 64) % window;
  end
  while (track_host_block < 0 && cycle < timeout_cycles - 600_000) wait_cycles(100);
  victim = track_host_block;
  fail_program_block = victim;
  fail_program_skip = 0;
  tb_note($sformatf("the next program into superblock %0d fails", victim));
  start = cycle;
  while (track_fails == 0 && cycle - start < 400_000) begin
    hst.write(0, lba, 64);
    lba = (lba + 64) % window;
  end
  if (track_fails == 0) begin
    tb_error($sformatf("no program into superblock %0d failed", victim));
    return;
  end

  // Keep the queues full for a while after the failure
  for (int i = 0; i < 16; i++) begin
    hst.write(0, lba, 64);
    lba = (lba + 64) % window;
  end
  hst.flush();
  gc_drain();
  tb_note($sformatf("%0d programs offered to the failed block after its failure", progs_after_fail));
  $display("MEASURE prog_fail_queued: program of superblock %0d page %0d failed on ch%0d die%0d, %0d later programs offered to the failed block",
           track_fail_hdr.block, track_fail_hdr.page, track_fail_channel, track_fail_hdr.die, progs_after_fail);

  // Every acknowledged write reads back, and the counts equal the map
  hst.max_in_flight = 0;
  t_prog = 400;
  for (int unsigned base = 0; base < window; base += 128) hst.read(0, base, 128, StSuccess);
  gc_drain();
  regs.rd(StatRegProgFail, value);
  stat_expect("program failures", value, track_fails);
  read_back(window, "prog_fail_queued", 1);
  check_superblocks();
endtask

// A metadata program fails, the bad-block table is copied, and a cut follows.
// The mount must keep the failed block out of its superblock.
task automatic test_meta_prog_fail_cut();
  int unsigned window = 512;
  int block;
  int copies;
  logic [63:0] failed;
  logic [63:0] mask;
  longint unsigned start;
  bit ok;
  tb_cfg_t c = directed_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["retired_block_used"] = 1;
  cut_mix = '{16, 60, 20, 10, 10};
  gc_fast_flash();
  track_start();
  bring_up(c);
  cut_monitor_start();
  fill_window(window);
  complete_round(0);

  // Fail the next program into the metadata superblock being written
  block = track_meta_block;
  if (block < 0) begin
    tb_error("no metadata program was seen");
    return;
  end
  fail_program_block = block;
  fail_program_skip = 0;
  start = cycle;
  fork
    begin
      fork
        cut_traffic(window);
      join_none
      while (track_fails == 0 && cycle - start < 600_000) @(negedge clk);
      copies = track_bbt_copies;
      while (track_fails != 0 && track_bbt_copies < copies + MetaFailCopies && cycle - start < 1_200_000)
        @(negedge clk);

      // Stop the traffic between register accesses, or a killed access
      // keeps the register port locked
      regs.lock();
      disable fork;
      regs.busy = 0;
    end
  join
  if (track_fails == 0) begin
    tb_error($sformatf("no program into metadata superblock %0d failed", block));
    return;
  end
  failed = members_of(track_fail_channel, track_fail_hdr);
  tb_note($sformatf("metadata superblock %0d lost members %h, %0d bad-block copies programmed since", block, failed,
                    track_bbt_copies - copies));
  if (track_bbt_copies < copies + MetaFailCopies)
    tb_error($sformatf("only %0d bad-block copies were programmed after the failure", track_bbt_copies - copies));

  // The window shows the retirement before and after the cut
  window_mask(block, mask);
  if ((mask & failed) != 0)
    tb_error($sformatf("superblock %0d: mask %h still holds the failed members %h", block, mask, failed));
  hst.flush();
  hst.drain();
  power_cut(cut_warning(), "after a metadata program failure");

  // Let GC finish the victims the mount leaves before the read-back. The
  // counts are compared with the PPAs that the reads saw, so a relocation
  // between the two would show as a count mismatch that is not one.
  cut_mount(ok);
  if (!ok) return;
  tb_note("mount done, waiting for GC to settle before the read-back");
  wait_gc_idle();
  read_back_all = 1;
  read_back(window, "meta_prog_fail_cut");
  check_replay_prefix("meta_prog_fail_cut");
  restore_models("meta_prog_fail_cut");
  read_back_all = 0;
  $display("MEASURE meta_prog_fail_cut: mount took %0d cycles, %0d units read back", mount_cycles, back_gen.size());

  // Metadata programs after the mount must leave the failed block alone
  for (int lba = 0; lba < 256; lba += 16) begin
    hst.write(0, lba, 16);
    hst.flush();
  end
  hst.drain();
  window_mask(block, mask);
  $display("MEASURE meta_prog_fail_cut: superblock %0d mask %h after the mount, failed members %h", block, mask,
           failed);
  if ((mask & failed) != 0)
    tb_error($sformatf("superblock %0d: mask %h after the mount still holds the failed members %h", block, mask,
                       failed));
endtask

// A metadata program fails in an eight-member metadata superblock. The stream
// must go on in that superblock without the failed block, the SB_BAD record
// must reach the journal, and a cut as soon as the record is durable must leave
// the failed members out after the mount.
task automatic test_meta_prog_fail_stay();
  int unsigned window = 512;
  int block;
  int copies;
  int members_bad;
  int members_seen;
  logic [31:0] head;
  logic [31:0] durable;
  logic [63:0] failed;
  logic [63:0] mask;
  longint unsigned start;
  bit ok;
  tb_cfg_t c = directed_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["retired_block_used"] = 1;
  strict_rule["prog_after_fail"] = 1;
  cut_mix = '{16, 60, 20, 10, 10};
  gc_fast_flash();
  track_start();
  bring_up(c);
  cut_monitor_start();
  fill_window(window);
  complete_round(0);

  // Fail the next program into the metadata superblock being written
  block = track_meta_block;
  if (block < 0) begin
    tb_error("no metadata program was seen");
    return;
  end
  fail_program_block = block;
  fail_program_skip = 0;
  start = cycle;
  tb_note($sformatf("the next program into metadata superblock %0d fails", block));
  fork
    begin
      fork
        cut_traffic(window);
      join_none
      while (track_fails == 0 && cycle - start < 600_000) @(negedge clk);
      if (track_fails != 0) begin
        track_stay_block = block;
        track_stay_page = int'(track_fail_hdr.page);
        copies = track_bbt_copies;
        failed = members_of(track_fail_channel, track_fail_hdr);
      end

      // Wait for the record of every failed member and for two later rows
      do begin
        @(negedge clk);
        members_seen = 0;
        members_bad = 0;
        for (int m = 0; m < 64; m++)
          if (failed[m]) begin
            members_bad++;
            if (mdl_fault_bad_seen(block, m)) members_seen++;
          end
      end while (track_fails != 0 && (members_seen < members_bad || track_stay_programs < 2) &&
                 cycle - start < 900_000);

      // Wait until the records are durable, with the traffic still running
      regs.rd(RegJrnlHead, head);
      do begin
        wait_cycles(100);
        regs.rd(RegJrnlDurable, durable);
      end while (track_fails != 0 && $signed(durable - head) < 0 && cycle - start < 1_200_000);
      disable fork;
    end
  join
  if (track_fails == 0) begin
    tb_error($sformatf("no program into metadata superblock %0d failed", block));
    return;
  end
  tb_note($sformatf("metadata superblock %0d lost members %h at page %0d: %0d of %0d SB_BAD records seen, %0d later programs into it, %0d bad-block copies since",
                    block, failed, track_stay_page, members_seen, members_bad, track_stay_programs,
                    track_bbt_copies - copies));
  if (members_seen < members_bad)
    tb_error($sformatf("%0d of %0d failed members of metadata superblock %0d journaled", members_seen,
                       members_bad, block));
  if (track_stay_programs < 2)
    tb_error($sformatf("the metadata stream left superblock %0d after the failure (%0d later programs)", block,
                       track_stay_programs));
  if ($signed(durable - head) < 0)
    tb_error($sformatf("JRNL_DURABLE %0d never passed %0d after the SB_BAD records", durable, head));
  $display("MEASURE meta_prog_fail_stay: %0d of %0d failed members journaled, %0d later programs into superblock %0d, %0d bad-block copies before the cut",
           members_seen, members_bad, track_stay_programs, block, track_bbt_copies - copies);

  // Cut at once, so that the mark usually reaches the mount through the record alone
  if (track_bbt_copies != copies)
    tb_note($sformatf("%0d bad-block copies reached flash before the cut, so the mount may also take the mark from them",
                      track_bbt_copies - copies));
  power_cut(-1, "as soon as the SB_BAD records were durable");
  cut_mount(ok);
  if (!ok) return;
  tb_note("mount done, waiting for GC to settle before the read-back");
  wait_gc_idle();
  read_back_all = 1;
  read_back(window, "meta_prog_fail_stay");
  check_replay_prefix("meta_prog_fail_stay");
  restore_models("meta_prog_fail_stay");
  read_back_all = 0;
  window_mask(block, mask);
  if ((mask & failed) != 0)
    tb_error($sformatf("superblock %0d: mask %h after the mount still holds the failed members %h", block, mask,
                       failed));
endtask

// A metadata program fails and its response is held, so a later metadata
// program of that die and block queues behind it. The journal keeps at most two
// metadata programs off flash, so the stream stops after about one more row. With data_fails set, that many data
// programs of the same die fail next. No program may reach the failed block, and
// a cut and mount must read back every flushed write with the counts equal to
// the map. With recut set, a second cut follows at once when the first mount
// ends, while the restarted stream writes a superblock whose retired block
// still holds units of its earlier use.
localparam int unsigned MetaFailHold = 20_000;
localparam int unsigned MetaFailHoldMax = 100_000;

task automatic test_meta_fail_queued(int data_fails, string name, bit recut = 0);
`ifdef MW_NETLIST
  tb_error($sformatf("%s logs the program port inside mw_top, which a netlist does not have", name));
`else
  int unsigned window = 512;
  int block;
  int queued;
  prog_req_t taken[$];
  int copies;
  logic [63:0] failed;
  logic [63:0] mask;
  longint unsigned start;
  bit ok;
  tb_cfg_t c = directed_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["retired_block_used"] = 1;
  strict_rule["prog_after_fail"] = 1;
  cut_mix = '{16, 60, 20, 10, 10};

  // Leave only the two dies of channel 0 in every metadata superblock. The
  // stream keeps two programs beyond the held one, and with rows of two die
  // programs the second of them is the next page of the failed die.
  for (int sb = c.meta_first; sb <= c.meta_last; sb++)
    for (int p = 0; p < c.planes; p++)
      for (int d = 0; d < c.dies; d++) factory_bad[block_key(1, d, p, sb)] = 1;
  gc_fast_flash();
  track_start();
  bring_up(c);
  cut_monitor_start();
  fill_window(window);
  complete_round(0);

  // Fail the next metadata program that starts with a checkpoint unit. Such a
  // program holds few journal units, so the stream goes on while its failure is
  // held. The answer waits until the next page of the failed die is taken, for
  // at least MetaFailHold and at most MetaFailHoldMax cycles.
  fail_program_block = -3;
  fail_program_skip = 0;
  fail_program_ckpt = 1;
  fail_program_hold = MetaFailHoldMax;
  fail_then_data = data_fails;
  queued = 0;
  start = cycle;
  tb_note($sformatf("the next checkpoint program into a metadata superblock fails, its response is held %0d to %0d cycles",
                    MetaFailHold, MetaFailHoldMax));
  fork
    begin
      fork
        cut_traffic(window);

        // Log the metadata programs that the die scheduler takes
        forever begin
          @(negedge clk);
          if (u_dut.prog_valid && u_dut.prog_ready && cut_is_meta(int'(u_dut.prog.block)) &&
              (fail_held_ch < 0 || cycle < fail_held_until)) begin
            taken.push_back(u_dut.prog);

            // Release the held answer once a later page of its die and block is taken
            if (fail_held_ch >= 0 && int'(u_dut.prog.ch) == fail_held_ch && int'(u_dut.prog.die) == fail_held_die &&
                int'(u_dut.prog.block) == fail_held_block && int'(u_dut.prog.page) > fail_held_page &&
                fail_held_until == fail_held_from + MetaFailHoldMax) begin
              fail_held_until = cycle + 1000 > fail_held_from + MetaFailHold ? cycle + 1000 :
                  fail_held_from + MetaFailHold;
              tb_note($sformatf("page %0d of the failed block taken %0d cycles after the failure, answer at %0d",
                                u_dut.prog.page, cycle - fail_held_from, fail_held_until));
            end
          end
        end
      join_none
      while (track_fails == 0 && cycle - start < 600_000) @(negedge clk);
      copies = track_bbt_copies;
      while (track_fails != 0 && (track_fails < 1 + data_fails || track_bbt_copies < copies + MetaFailCopies) &&
             cycle - start < 1_500_000)
        @(negedge clk);

      // Stop the traffic between register accesses, or a killed access
      // keeps the register port locked and no completion is taken again
      regs.lock();
      disable fork;
      regs.busy = 0;
    end
  join
  if (track_fails == 0 || fail_held_ch < 0) begin
    tb_error("no checkpoint program into a metadata superblock failed");
    return;
  end
  block = fail_held_block;

  // Programs of the failed block at later pages, taken before its answer came back
  foreach (taken[i])
    if (int'(taken[i].ch) == fail_held_ch && int'(taken[i].die) == fail_held_die &&
        int'(taken[i].block) == block && int'(taken[i].page) > fail_held_page)
      queued++;
  failed = 0;
  for (int p = 0; p < 2; p++) if (fail_held_planes[p]) failed[fail_held_ch * 8 + fail_held_die * 2 + p] = 1'b1;
  $display("MEASURE %s: ch%0d die%0d superblock %0d, %0d later programs of the block queued behind the failure, %0d program failures, %0d programs offered to failed blocks after their failure",
           name, fail_held_ch, fail_held_die, block, queued, track_fails, progs_after_fail);
  if (queued < 1)
    tb_error("no program of the failed block queued behind its failure");
  if (track_fails < 1 + data_fails)
    tb_error($sformatf("%0d program failures, expected the metadata failure and %0d data failures", track_fails,
                       data_fails));
  if (track_bbt_copies < copies + MetaFailCopies)
    tb_error($sformatf("only %0d bad-block copies were programmed after the failure", track_bbt_copies - copies));
  hst.flush();
  hst.drain();
  power_cut(cut_warning(), "after a metadata program failure with programs queued behind it");

  cut_mount(ok);
  if (!ok) return;

  // Cut again as soon as the mount has ended
  if (recut) begin
    power_cut(-1, "right after the mount");
    cut_mount(ok);
    if (!ok) return;
  end
  tb_note("mount done, waiting for GC to settle before the read-back");
  wait_gc_idle();
  read_back_all = 1;
  read_back(window, name);
  check_replay_prefix(name);
  restore_models(name);
  read_back_all = 0;
  window_mask(block, mask);
  if ((mask & failed) != 0)
    tb_error($sformatf("superblock %0d: mask %h after the mount still holds the failed members %h", block, mask,
                       failed));
  $display("MEASURE %s: mount took %0d cycles, %0d units read back, superblock %0d mask %h", name, mount_cycles,
           back_gen.size(), block, mask);
`endif
endtask

// ---------------------------------------------------------------------------
// Repeated mounts
// ---------------------------------------------------------------------------

// Writes, a flush and a cut per round, then a mount and a read-back. Every
// metadata unit written after a mount must carry the next epoch. With
// stranded set, an early round leaves a journal unit on flash behind a gap.
task automatic many_mounts(int rounds, bit stranded);
  int unsigned window = 512;
  int epoch = 0;
  int stranded_block = -1;
  int stranded_erases;
  int stranded_mounts = 0;
  bit ok;
  tb_cfg_t c = directed_cfg();
  c.meta_first = 59;
  c.meta_last = 63;

  // Eight metadata superblocks keep the stranded unit from a log short of
  // space
  if (stranded) begin
    c.meta_first = 56;
    c.ckpt_rate = 4;
  end
  strict_rule["write_seq"] = 1;
  cut_mix = '{8, 70, 20, 10, 0};
  gc_fast_flash();
  track_start();
  bring_up(c);
  track_epoch_expect = 0;
  cut_monitor_start();
  fill_window(window);
  complete_round(0);
  for (int r = 0; r < rounds; r++) begin
    int units_before;
    units_before = track_epoch_units;

    // Cut soon after the mount that found the stranded unit, before the log reclaims it
    if (stranded && r == 2) hst.write(0, 64, 8);
    else random_traffic(16, int'(window), cut_mix.max_units, cut_mix.pct_write, cut_mix.pct_read, cut_mix.pct_trim);
    hst.flush();
    hst.drain();
    if (track_epoch_units == units_before)
      tb_error($sformatf("round %0d: no metadata unit was programmed in epoch %0d", r, epoch));

    // Hold one journal unit so that the next one reaches flash behind a gap
    if (stranded && r == 1) begin
      int done_before;
      int held_before;
      held_before = held_programs;
      hold_kind = OobJournal;
      hold_count = 1;
      hst.write(0, 0, 8);
      while (held_programs == held_before && cycle < timeout_cycles - 200_000) wait_cycles(100);
      done_before = track_journal_done;
      hst.trim(0, 8, 8);
      hst.write(0, 16, 8);
      hst.flush();
      while (track_journal_done == done_before && cycle < timeout_cycles - 200_000) wait_cycles(100);
      if (track_journal_done == done_before) begin
        tb_error("no journal unit reached flash after the held one");
        return;
      end
      stranded_block = track_journal_block;
      stranded_erases = track_erase_headers.exists(stranded_block) ? track_erase_headers[stranded_block] : 0;
      tb_note($sformatf("a journal unit is held, a later one is on flash in metadata superblock %0d",
                        stranded_block));
    end
    power_cut(stranded && r == 1 ? -1 : cut_warning(), $sformatf("round %0d", r));

    // Count the mounts that find the stranded unit still on flash
    if (stranded_block >= 0 && track_erase_headers.exists(stranded_block) &&
        track_erase_headers[stranded_block] == stranded_erases)
      stranded_mounts++;
    else if (stranded_block >= 0 && !track_erase_headers.exists(stranded_block))
      stranded_mounts++;

    // Mount with no checkpoint credit after the cut that strands the unit.
    // GC after that mount fills enough journal units for a whole round, which
    // would let the log erase the stranded unit before the next mount sees it.
    // CKPT_RATE is protected, not a format setting, so it is restored for the
    // mount after.
    if (stranded && r == 1) cfg.ckpt_rate = 0;
    if (stranded && r == 2) cfg.ckpt_rate = c.ckpt_rate;

    // Each mount starts the next epoch
    epoch = (epoch + 1) % 65536;
    track_epoch_expect = epoch;
    cut_mount_round(window, $sformatf("mount %0d", r + 1), ok, 0);
    if (!ok) return;
  end
  if (track_epoch_wrong != 0) tb_error($sformatf("%0d metadata units carried a wrong epoch", track_epoch_wrong));
  if (stranded && stranded_mounts < 2)
    tb_error($sformatf("the stranded journal unit was on flash for %0d mounts, the test needs two", stranded_mounts));
  $display("MEASURE %s: %0d mounts, last epoch %0d, %0d metadata units checked, stranded unit kept for %0d mounts",
           test_name, rounds, epoch, track_epoch_units, stranded_mounts);
endtask

// Hold one journal unit at its die and flush a later one to flash, so that the
// cut that follows leaves the later one stranded behind a gap
task automatic strand_journal_unit(output int block);
  int done_before;
  int held_before;
  block = -1;
  held_before = held_programs;
  hold_kind = OobJournal;
  hold_count = 1;
  hst.write(0, 0, 8);
  while (held_programs == held_before && cycle < timeout_cycles - 200_000) wait_cycles(100);
  done_before = track_journal_done;
  hst.trim(0, 8, 8);
  hst.write(0, 16, 8);
  hst.flush();
  while (track_journal_done == done_before && cycle < timeout_cycles - 200_000) wait_cycles(100);
  if (track_journal_done == done_before) begin
    tb_error("no journal unit reached flash after the held one");
    return;
  end
  block = track_journal_block;
  tb_note($sformatf("a journal unit is held, a later one is on flash in metadata superblock %0d", block));
endtask

// Cuts in a row, each as soon as the first metadata program of its mount's
// epoch is answered, so that no round after a mount is ever whole and the
// stranded journal unit stays on flash through every mount. CKPT_RATE 0 keeps
// the checkpoint to what the log's room asks for. The last mount runs to
// READY, and the window read back must be the state that the first mount
// after the stranding restored.
task automatic epoch_row(int mounts);
  int unsigned window = 512;
  int epoch = 0;
  int stranded_block;
  int stranded_erases;
  int kept = 0;
  int copies_only = 0;
  int copies_max = 0;
  int unsigned round_size;
  int unsigned done_before;
  int unsigned copies_before;
  int unsigned journal_before;
  bit ok;
  tb_cfg_t c = directed_cfg();
  c.ckpt_rate = 4;
  strict_rule["write_seq"] = 1;
  cut_mix = '{8, 70, 20, 10, 0};
  gc_fast_flash();
  track_start();
  bring_up(c);
  round_size = round_items(cfg);
  track_epoch_expect = 0;
  cut_monitor_start();
  fill_window(window);
  complete_round(0);

  // Strand a journal unit in epoch 0
  strand_journal_unit(stranded_block);
  if (stranded_block < 0) return;
  stranded_erases = track_erase_headers.exists(stranded_block) ? track_erase_headers[stranded_block] : 0;
  power_cut(-1, "a journal unit held, the next one on flash");

  // Mount once to READY and take the state it restores as the one to keep
  cfg.ckpt_rate = 0;
  epoch = 1;
  track_epoch_expect = epoch;
  done_before = track_meta_done;
  copies_before = track_copies_done;
  journal_before = track_journal_done;
  cut_mount_round(window, "mount 1", ok, 0);
  if (!ok) return;
  for (int r = 2; r <= mounts; r++) begin
    int waited = 0;

    // Wait for the first metadata program of the epoch to be answered
    while (track_meta_done == done_before && cycle < timeout_cycles - 200_000) begin
      @(negedge clk);
      waited++;
      if (waited % 2000 == 0) begin
        logic [31:0] status;
        regs.rd(RegStatus, status);
        if (!status[StatusMountBusy] && status[StatusMountError]) begin
          tb_error($sformatf("mount %0d (epoch %0d) ended with STATUS=%h", r - 1, epoch, status));
          return;
        end
      end
    end
    if (track_meta_done == done_before) begin
      tb_error($sformatf("epoch %0d put no metadata unit on flash", epoch));
      return;
    end

    // Cut there, before any round of the epoch is whole
    mount_irq_armed = 0;
    power_cut(-1, $sformatf("first metadata program of epoch %0d answered", epoch));
    if (track_copies_done - copies_before > copies_max) copies_max = track_copies_done - copies_before;
    if (track_journal_done == journal_before) copies_only++;
    if (track_copies_done - copies_before >= round_size)
      tb_error($sformatf("epoch %0d put %0d copies on flash before the cut, a whole round", epoch,
                         track_copies_done - copies_before));
    if (track_erase_headers.exists(stranded_block) && track_erase_headers[stranded_block] != stranded_erases) begin
      tb_error($sformatf("metadata superblock %0d of the stranded unit was erased before mount %0d", stranded_block,
                         r));
      return;
    end
    kept++;
    if (r % 16 == 0)
      tb_note($sformatf("mount %0d of %0d, %0d epochs with copies and no journal unit", r, mounts, copies_only));

    // Start the next epoch. The last mount runs to READY.
    epoch = (epoch + 1) % 65536;
    track_epoch_expect = epoch;
    done_before = track_meta_done;
    copies_before = track_copies_done;
    journal_before = track_journal_done;
    if (r < mounts) mount_start();
  end

  // Last mount, then the read-back against the state of mount 1
  cut_mount_round(window, $sformatf("mount %0d", mounts), ok, 0);
  if (!ok) return;
  if (track_epoch_wrong != 0) tb_error($sformatf("%0d metadata units carried a wrong epoch", track_epoch_wrong));
  $display("MEASURE %s: %0d mounts, last epoch %0d, stranded unit on flash for %0d mounts, %0d epochs with copies and no journal unit, at most %0d copies before a cut, %0d metadata units checked",
           test_name, mounts, epoch, kept + 1, copies_only, copies_max, track_epoch_units);
endtask

// ---------------------------------------------------------------------------
// Power-cut sweeps
// ---------------------------------------------------------------------------

// Partition of 24 superblocks at 12% over-provisioning, so that 80 to 90% of
// its capacity can be live with GC running and still settle after a mount
function automatic tb_cfg_t full_cfg();
  tb_cfg_t c = cut_cfg();
  c.part_first = '{0, 24};
  c.part_last = '{23, 47};
  c.part_op = '{12, 12};
  c.pad_timeout = ($urandom % 2) ? 64 : 512;
  case ($urandom % 3)
    0: c.ckpt_rate = 4;
    1: c.ckpt_rate = 8;
    default: c.ckpt_rate = 15;
  endcase
  return c;
endfunction

// Cut with 80 to 90% of a partition live and GC running
task automatic test_cut_full();
  int unsigned window;
  int warn;
  string why;
  bit active;
  bit ok;
  tb_cfg_t c = full_cfg();
  cut_mix = cut_sweep_mix();
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  tb_note($sformatf("configuration: %s", cut_describe(c, cut_mix)));
  bring_up(c);
  cut_monitor_start();
  window = hst.part_capacity[0] * (80 + $urandom % 11) / 100;
  fill_window(window);
  complete_round(0);
  tb_note($sformatf("%0d of %0d units live", window, hst.part_capacity[0]));
  cut_traffic_until_active(5_000 + int'($urandom % 60_000), window, active);
  tb_note(cut_activity());
  if (!active) begin
    tb_error("GC, checkpoint and erases never ran together before the cut");
    return;
  end
  warn = cut_warning();
  why = warn < 0 ? "nearly full, no warning" : $sformatf("nearly full, %0d cycles after the warning", warn);
  power_cut(warn, why);
  cut_mount_round(window, "cut_full", ok, 0);
endtask

// End of the appends that a completed FLUSH covers
function automatic int unsigned flushed_appends(ref host_cmd appends[$]);
  int unsigned end_lba = 0;
  foreach (appends[i])
    if (appends[i].id < hst.flushed_below && appends[i].done && appends[i].status == StSuccess &&
        appends[i].lba + appends[i].units > end_lba)
      end_lba = appends[i].lba + appends[i].units;
  return end_lba;
endfunction

// Cut with appends in flight to a SEQ_APPEND partition beside random traffic
// in the other. The write pointer comes back between the last flushed append
// and the last submitted one, and appends carry on from it.
task automatic test_cut_seq();
  int unsigned window;
  int unsigned next = 0;
  int unsigned flushed_end = 0;
  int unsigned highest = 0;
  int unsigned limit;
  int unsigned wptr;
  host_cmd appends[$];
  bit ok;
  tb_cfg_t c = cut_cfg();
  c.part_enable = '{1, 1};
  c.part_seq = '{0, 1};
  c.part_first = '{0, 9};
  c.part_last = '{8, 17};
  cut_mix = cut_sweep_mix();
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  tb_note($sformatf("configuration: %s", cut_describe(c, cut_mix)));
  bring_up(c);
  cut_monitor_start();
  window = 512 + $urandom % 64;
  if (window > hst.part_capacity[0]) window = hst.part_capacity[0];
  limit = hst.part_capacity[1] * 3 / 4;
  fill_window(window);
  complete_round(0);
  fork
    begin
      fork
        cut_traffic(window);
        forever begin
          host_cmd a;
          a = new();
          a.opcode = OpcWrite;
          a.part = 1;
          a.lba = next;
          a.units = 1 + $urandom % 32;
          if (next + a.units > limit) break;
          hst.submit(a);
          appends.push_back(a);
          next += a.units;
          if ($urandom % 4 == 0) hst.flush();
        end
      join_none

      // Cut at a seeded point once some appends are flushed
      while (flushed_appends(appends) == 0 && cycle < timeout_cycles - 1_000_000) wait_cycles(500);
      wait_cycles(int'($urandom % 40_000));
      disable fork;
    end
  join
  tb_note(cut_activity());
  power_cut(cut_warning(), $sformatf("appends submitted up to %0d", next));
  flushed_end = flushed_appends(appends);
  if (flushed_end == 0) begin
    tb_error("no append was flushed before the cut");
    return;
  end
  cut_mount(ok);
  if (!ok) return;
  read_back(window > next ? window : next, "cut_seq");
  check_replay_prefix("cut_seq");
  restore_models("cut_seq");
  wptr = hst.part_wptr[1];
  foreach (back_gen[idx])
    if (back_gen[idx] != 0 && idx >= cfg.part_map_base[1] && idx - cfg.part_map_base[1] + 1 > highest)
      highest = idx - cfg.part_map_base[1] + 1;
  $display("MEASURE %s: PART_WPTR[1] %0d after the mount, flushed appends end at %0d, submitted at %0d, highest unit read %0d",
           test_name, wptr, flushed_end, next, highest);
  if (wptr < flushed_end || wptr < highest || wptr > next)
    tb_error($sformatf("PART_WPTR[1]=%0d after the mount, expected %0d to %0d and not below %0d", wptr, flushed_end,
                       next, highest));

  // An append at the pointer is taken, one below it is refused
  if (wptr > 0) hst.write(1, wptr - 1, 1, 0, StSeqError);
  hst.write(1, wptr, 16, 0, StSuccess);
  hst.flush();
  hst.drain();
  for (int unsigned lba = 0; lba < wptr + 16; lba += 64) hst.read(1, lba, (wptr + 16 - lba) < 64 ? wptr + 16 - lba : 64);
  hst.drain();
endtask

// Cut while a TRIM of most of the partition is in flight
task automatic test_cut_trim();
  int unsigned window;
  int unsigned units;
  host_cmd trim;
  bit active;
  bit ok;
  int warn;
  tb_cfg_t c = cut_cfg();
  cut_mix = cut_sweep_mix();
  cut_mix.pct_trim = 0;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  tb_note($sformatf("configuration: %s", cut_describe(c, cut_mix)));
  bring_up(c);
  cut_monitor_start();

  // Keep the window inside the shortest TRIM below. The space bound can leave
  // the partition little more than 512 units.
  window = 512 + $urandom % 64;
  if (window > hst.part_capacity[0] - 64) window = hst.part_capacity[0] - 64;
  fill_window(window);
  complete_round(0);
  cut_traffic_until_active(5_000 + int'($urandom % 40_000), window, active);
  tb_note(cut_activity());

  // The TRIM covers the window and runs on to the end of the partition
  units = hst.part_capacity[0] - ($urandom % 64);
  trim = new();
  trim.opcode = OpcTrim;
  trim.part = 0;
  trim.lba = 0;
  trim.units = units;
  hst.submit(trim);
  fork
    begin
      fork
        cut_traffic(window);
      join_none
      wait_cycles(200 + int'($urandom % 6_000));
      disable fork;
    end
  join
  if (trim.done) tb_error($sformatf("the TRIM of %0d units completed before the cut", units));
  warn = cut_warning();
  power_cut(warn, $sformatf("TRIM of %0d units in flight", units));
  cut_mount_round(hst.part_capacity[0], "cut_trim", ok, 0);
endtask

// Metadata program failure sweep: random traffic on a seeded small geometry,
// one failure at a seeded metadata program, then two or three cuts at seeded
// cycles with a mount, a read-back and more traffic after each. Some mounts
// are cut once more on the way.
localparam int unsigned MetaFailSkipMax = 64;
localparam int unsigned MetaFailCkptSkipMax = 16;
localparam int unsigned MetaFailWait = 600_000;

task automatic test_cut_meta_fail();
  int unsigned window;
  int rounds = 2 + int'($urandom % 2);
  bit ckpt_only = $urandom % 2;
  int skip = int'($urandom % (ckpt_only ? MetaFailCkptSkipMax : MetaFailSkipMax));
  bit fill = $urandom % 2;
  int mount_cuts = 0;
  int block;
  logic [63:0] failed;
  longint bad_seq = -1;
  int first_offset;
  bit retire_kept = 0;
  bit reached;
  bit ok;
  tb_cfg_t c = cut_sweep_cfg();
  cut_mix = cut_sweep_mix();
  strict_rule["prog_after_fail"] = 1;
  strict_rule["retired_block_used"] = 1;
  track_start();
  cut_setup(c, window);
  if (fill) begin
    cut_fill_to_gc_start(window, reached);
    if (!reached) begin
      tb_error($sformatf("GC did not start in every partition within %0d cycles of the fill", CutFillLimit));
      return;
    end
  end

  // Fail a seeded metadata program under traffic
  fail_program_block = -3;
  fail_program_skip = skip;
  fail_program_ckpt = ckpt_only;
  cut_mount_estimate = 100_000;
  tb_note($sformatf("%s program %0d from now fails, %0d cuts follow", ckpt_only ? string'("checkpoint") :
                    string'("metadata"), skip + 1, rounds));
  for (int r = 0; r < rounds; r++) begin
    int offset = ($urandom % 2) ? int'($urandom % 4_000) : int'(4_000 + $urandom % 60_000);
    int warn = cut_warning();
    longint unsigned start = cycle;
    fork
      begin
        fork
          cut_traffic(window);
        join_none

        // Wait for the failure, then note when its SB_BAD records reach the ring
        if (r == 0) begin
          while (track_fails == 0 && cycle - start < MetaFailWait) @(negedge clk);
          start = cycle;
          first_offset = offset;
          failed = members_of(track_fail_channel, track_fail_hdr);
          while (track_fails != 0 && cycle - start < offset) begin
            bit all_seen = 1;
            @(negedge clk);
            for (int m = 0; m < 64; m++)
              if (failed[m] && !mdl_fault_bad_seen(int'(track_fail_hdr.block), m)) all_seen = 0;
            if (all_seen && bad_seq < 0) bad_seq = jrnl_last_seq;
          end
        end else begin
          wait_cycles(offset);
        end
        disable fork;
      end
    join
    if (r == 0 && track_fails == 0) begin
      tb_error($sformatf("no metadata program failed within %0d cycles of traffic", MetaFailWait));
      return;
    end
    if (r == 0) begin
      block = int'(track_fail_hdr.block);
      tb_note($sformatf("ch%0d die%0d: metadata superblock %0d page %0d failed, members %h, SB_BAD records %s",
                        track_fail_channel, track_fail_hdr.die, block, track_fail_hdr.page, failed,
                        bad_seq < 0 ? "not yet in the ring" : $sformatf("in the ring by sequence %0d", bad_seq)));
    end
    power_cut(warn, $sformatf("round %0d, %0d cycles after the %s", r, offset, r == 0 ? string'("failure") :
                                                                                    string'("last mount")));

    // Keep the retirement strict only when its records were durable at the first cut
    if (r == 0) begin
      retire_kept = bad_seq >= 0 && cut_durable > bad_seq;
      tb_note($sformatf("JRNL_DURABLE %0d at the cut, the retirement %s", cut_durable,
                        retire_kept ? string'("is durable") : string'("may be lost")));
      if (!retire_kept) strict_rule.delete("retired_block_used");
    end

    // Cut a third of the mounts at a seeded cycle
    if ($urandom % 3 == 0) begin
      longint unsigned at = 500 + $urandom % (cut_mount_estimate + 1);
      mount_start();
      wait_cycles(int'(at));
      mount_irq_armed = 0;
      mount_cuts++;
      power_cut(-1, $sformatf("round %0d, %0d cycles into the mount", r, at));
    end
    cut_mount_round(window, $sformatf("round %0d", r), ok);
    if (!ok) return;
    if (retire_kept) begin
      logic [63:0] mask;
      window_mask(block, mask);
      if ((mask & failed) != 0)
        tb_error($sformatf("round %0d: superblock %0d mask %h still holds the failed members %h", r, block, mask,
                           failed));
    end
  end
  $display("MEASURE %s: failure after %0d %s programs, %0d cycles before the first cut, %0d cuts and %0d mount cuts, retirement %s, %0d program failures",
           test_name, skip, ckpt_only ? string'("checkpoint") : string'("metadata"), first_offset, rounds, mount_cuts, retire_kept ? string'("durable") : string'("not durable"),
           track_fails);
endtask

task automatic run_recovery2_test(string name, output bit found);
  found = 1;
  case (name)
    "pf_meta_last_free": test_pf_meta_last_free();
    "meta_hold_cuts": test_meta_hold_cuts();
    "meta_gap_restart": test_meta_gap_restart();
    "pf_erase_queued": test_pf_erase_queued();
    "prog_fail_queued": test_prog_fail_queued();
    "meta_prog_fail_cut": test_meta_prog_fail_cut();
    "meta_prog_fail_stay": test_meta_prog_fail_stay();
    "meta_fail_queued": test_meta_fail_queued(0, "meta_fail_queued");
    "meta_fail_queued_data": test_meta_fail_queued(2, "meta_fail_queued_data");
    "meta_fail_queued_recut": test_meta_fail_queued(0, "meta_fail_queued_recut", 1);
    "many_mounts": many_mounts(130, 0);
    "many_mounts_short": many_mounts(8, 1);
    "epoch_row": epoch_row(300);
    "epoch_row_short": epoch_row(12);
    default: begin
      if (name.len() > 9 && name.substr(0, 8) == "cut_full_") test_cut_full();
      else if (name.len() > 8 && name.substr(0, 7) == "cut_seq_") test_cut_seq();
      else if (name.len() > 9 && name.substr(0, 8) == "cut_trim_") test_cut_trim();
      else if (name.len() > 14 && name.substr(0, 13) == "cut_meta_fail_") test_cut_meta_fail();
      else found = 0;
    end
  endcase
endtask
