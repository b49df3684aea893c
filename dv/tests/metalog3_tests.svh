// Metadata log at the range FORMAT accepts

localparam int unsigned Ml3FirstRange = 6;
localparam int unsigned Ml3CutSpread = 60_000;
localparam int unsigned Ml3RoundSpread = 20_000;
localparam int unsigned Ml3WarnLimit = 3_000_000;
localparam int unsigned Ml3ReadyLimit = 20_000;

// Cuts of the running test, for the report of a stop
longint unsigned ml3_cut_cycles[$];
string           ml3_case;

// Metadata superblocks erased and not programmed since, at the last READY
bit              ml3_ready_seen;
int              ml3_ready_erased[$];
int              ml3_ready_block;

// Sequence and epoch of the EPOCH record of the last mount
longint          ml3_restart_seq;
int              ml3_restart_epoch;

// ---------------------------------------------------------------------------
// Range and start
// ---------------------------------------------------------------------------

// Ask FORMAT for the shape at first_range metadata superblocks and widen the
// range while FORMAT refuses it with a configuration error
task automatic ml3_pick_range(int shape, int unsigned first_range, output tb_cfg_t c, output bit ok);
  logic [31:0] status;
  bit accepted = 0;
  int unsigned range = first_range;
  ok = 0;
  while (range <= 33) begin
    c = ml2_cfg(shape, range);
    ml2_format_answer(c, accepted, status);
    if (accepted) break;
    if (!status[StatusConfigError] || status[StatusSpaceError+:2] != 2'b00) begin
      tb_error($sformatf("FORMAT with metadata 0 to %0d refused without a configuration error alone: STATUS=%h",
                         range - 1, status));
      return;
    end
    tb_note($sformatf("FORMAT refused metadata 0 to %0d with a configuration error, widening", range - 1));
    range++;
  end
  if (!accepted) begin
    tb_error($sformatf("FORMAT refused every metadata range from %0d to 33 superblocks", first_range));
    return;
  end
  ml2_range = range;
  tb_note($sformatf("FORMAT accepts metadata 0 to %0d (asked from 0 to %0d, the round rule of the testbench gives %0d superblocks)",
                    range - 1, first_range - 1, ml2_range_min(shape)));
  ok = 1;
endtask

// Take the die of channel 0 out of every metadata superblock, a loss that the
// format rule counts in each of them
function automatic void ml3_lose_die(tb_cfg_t c);
  for (int sb = c.meta_first; sb <= c.meta_last; sb++)
    for (int p = 0; p < c.planes; p++) factory_bad[block_key(0, 0, p, sb)] = 1;
  tb_note($sformatf("die of channel 0 marked factory bad in metadata superblocks %0d to %0d", c.meta_first,
                    c.meta_last));
endfunction

// Format, fill the window and run traffic until a whole round is on flash,
// then on for a seeded while
task automatic ml3_start(tb_cfg_t c, output int unsigned window, output bit ok);
  longint unsigned start;
  int unsigned round_size;
  ok = 0;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  track_start();
  pf_monitor_clear();
  cut_monitor_start();
  ml2_monitor_start();
  tb_note($sformatf("configuration: %s", ml2_describe(fit_space_bound(c))));
  bring_up(c);
  ml3_cut_cycles.delete();
  ml3_case = $sformatf("seed %0d, before the first cut", seed);
  hst.max_in_flight = 24;
  window = hst.part_capacity[0] / 3;
  fill_window(window);

  // Run traffic through the first round
  round_size = int'(ml2_round(cfg));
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
  ok = 1;
endtask

// Traffic for a seeded number of cycles, then a cut
task automatic ml3_cut_in_traffic(int unsigned window, string label);
  int unsigned more = $urandom % Ml3CutSpread;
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
  ml3_cut_cycles.push_back(cycle);
  ml3_case = $sformatf("seed %0d, cuts at cycles", seed);
  foreach (ml3_cut_cycles[i]) ml3_case = {ml3_case, $sformatf("%s %0d", i == 0 ? "" : ",", ml3_cut_cycles[i])};
  tb_note($sformatf("%s after %0d cycles of traffic: stream in superblock %0d, erased metadata superblocks %0d (%s)",
                    label, more, track_meta_block, meta_free_count(), ml3_case));
  power_cut(-1, label);
endtask

// Name the cuts behind a stop just before the guard of the metadata-log tests
// ends the run on it
task automatic ml3_stop_report();
  bit shown = 0;
  forever begin
    wait_cycles(250);
    if (!shown && hst.running && hst.in_flight != 0 && !hif.pwr_fail &&
        (cycle - ml2_done_cycle > Ml2Stuck - 1_000 ||
         (cycle - ml2_done_cycle > Ml2Silent - 1_000 && cycle - ml2_transfer_cycle > Ml2Silent - 1_000))) begin
      shown = 1;
      tb_note($sformatf("commands stop, %0d in flight with no completion for %0d cycles: %s", hst.in_flight,
                        cycle - ml2_done_cycle, ml3_case));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// Cuts in a row at seeded cycles of traffic, each followed by a mount, a
// read-back and traffic in which every command must complete. The range is
// the smallest from six superblocks on that FORMAT accepts. ML3_CUTS sets the
// number of cuts. With lose_die every metadata superblock lacks the die of
// channel 0.
task automatic test_ml3_cuts(int unsigned cuts_wanted, bit lose_die);
  tb_cfg_t c;
  int unsigned window;
  bit ok;
  void'($value$plusargs("ML3_CUTS=%d", cuts_wanted));
  fork
    ml3_stop_report();
  join_none
  ml3_pick_range(0, Ml3FirstRange, c, ok);
  if (!ok) return;
  if (lose_die) ml3_lose_die(c);
  tb_note($sformatf("%0d cuts in a row", cuts_wanted));
  ml3_start(c, window, ok);
  if (!ok) return;
  for (int unsigned k = 1; k <= cuts_wanted; k++) begin
    ml3_cut_in_traffic(window, $sformatf("cut %0d", k));
    ml2_settle(window, $sformatf("mount %0d", k), 0, ok);
    if (!ok) begin
      tb_error($sformatf("stop after mount %0d: %s", k, ml3_case));
      return;
    end
  end
  if (errors == 0)
    $display("MEASURE %s: metadata 0 to %0d, %0d cuts (%s), every command completed and every flushed write read back",
             test_name, ml2_range - 1, cuts_wanted, ml3_case);
endtask

// Superblock numbers for a note
function automatic string ml3_list(int blocks[$]);
  string text = "";
  foreach (blocks[i]) text = {text, $sformatf("%s%0d", i == 0 ? "" : " ", blocks[i])};
  return blocks.size() == 0 ? "none" : text;
endfunction

// Take the erased metadata superblocks at the interrupt that ends the next mount
task automatic ml3_ready_watch();
  ml3_ready_seen = 0;
  wait (mount_irq_armed);
  wait (!mount_irq_armed);
  ml3_ready_block = track_meta_block;
  meta_erased_ahead(pr_meta_erased, ml3_ready_erased);
  ml3_ready_seen = 1;
endtask

// Traffic until a journal unit goes into the superblock that the stream
// writes while at most `most` erased superblocks lie ahead of it, then the
// warning at once, so that the records of that unit are off flash
task automatic ml3_warn_at_last(int unsigned window, int most, longint unsigned limit, output bit raised,
                                ref int ahead[$]);
  raised = 0;
  fork
    begin
      longint unsigned start = cycle;
      int unsigned journals = pr_meta_journals;
      fork
        ml2_traffic(window);
      join_none
      while (!raised && cycle - start < limit) begin
        @(negedge clk);
        if (pr_meta_journals == journals) continue;
        journals = pr_meta_journals;
        meta_erased_ahead(pr_meta_erased, ahead);
        if (pr_meta_journal_block == track_meta_block && ahead.size() <= most) begin
          raise_power_fail();
          raised = 1;
        end
      end
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
endtask

// Power-fail program without the ring monitor, which is off from a cut to the
// next read-back: in time, one program, journal units in sequence order from
// the durable pointer up to the head, then pads
task automatic ml3_check_pf_units(string label, logic [31:0] head, logic [31:0] durable);
  logic [31:0] value;
  longint first_seen[$];
  bit pads = 0;
  while (pf_last_unit_cycle == 0 && cycle < pf_edge_cycle + 2 * PowerFailBound) wait_cycles(50);
  if (pf_last_unit_cycle == 0) begin
    tb_error($sformatf("%s: no power-fail program within %0d cycles", label, 2 * PowerFailBound));
    return;
  end
  $display("MEASURE %s: last journal unit on the die port %0d cycles after pwr_fail_i (target %0d)", label,
           pf_last_unit_cycle - pf_edge_cycle, PowerFailBound);
  if (pf_last_unit_cycle - pf_edge_cycle > PowerFailBound)
    tb_error($sformatf("%s: power-fail flush took %0d cycles", label, pf_last_unit_cycle - pf_edge_cycle));
  if (pf_programs != 1) tb_error($sformatf("%s: %0d power-fail programs, expected one", label, pf_programs));

  // Check each unit against the ring in DRAM
  foreach (pf_units[i]) begin
    oob_t oob = pf_units[i].oob;
    if (oob.kind == OobJournal) begin
      logic [127:0] word;
      jrec_t rec;
      if (pads) tb_error($sformatf("%s: journal unit after a pad in the power-fail program", label));
      if (pf_units[i].addr < JournalRing || pf_units[i].addr >= JournalRing + 16384 || pf_units[i].addr[11:0] != 0)
        tb_error($sformatf("%s: journal unit at %h, outside the ring", label, pf_units[i].addr));
      tb_dram_rd128(longint'(pf_units[i].addr), word);
      rec = jrec_t'(word);
      if (rec.seq != oob.word)
        tb_error($sformatf("%s: journal unit at %h starts with record %0d, OOB says %0d", label, pf_units[i].addr,
                           rec.seq, oob.word));
      if (first_seen.size() != 0 && longint'(oob.word) <= first_seen[$])
        tb_error($sformatf("%s: journal units out of sequence order", label));
      first_seen.push_back(longint'(oob.word));
    end else if (oob.kind == OobPad) begin
      pads = 1;
    end else begin
      tb_error($sformatf("%s: unit of kind %s in the power-fail program", label, oob.kind.name()));
    end
  end

  // The units hold every record from the durable pointer to the head
  if (first_seen.size() == 0) begin
    tb_error($sformatf("%s: no journal unit in the power-fail program", label));
  end else begin
    if (first_seen[0] > longint'(durable))
      tb_error($sformatf("%s: power-fail units start at record %0d, JRNL_DURABLE is %0d", label, first_seen[0],
                         durable));
    for (int i = 1; i < first_seen.size(); i++)
      if (first_seen[i] > first_seen[i-1] + 256) tb_error($sformatf("%s: gap before journal unit %0d", label,
                                                                   first_seen[i]));
    if (first_seen[$] + 256 < longint'(head))
      tb_error($sformatf("%s: power-fail units end below record %0d, head is %0d", label, first_seen[$] + 256, head));
  end
  if (pf_headers.size() != 0 && (pf_headers[0].page != 0 || !cut_is_meta(int'(pf_headers[0].block))))
    tb_error($sformatf("%s: power-fail program to block %0d page %0d", label, pf_headers[0].block, pf_headers[0].page));

  // Show the warning in the registers
  regs.rd(RegStatus, value);
  if (!value[StatusPowerFail]) tb_error($sformatf("%s: STATUS=%h without POWER_FAIL", label, value));
  regs.rd(RegIrqStatus, value);
  if (!value[IrqPowerFail]) tb_error($sformatf("%s: IRQ_STATUS=%h without POWER_FAIL", label, value));
endtask

// Check the power-fail program after a warning: in time, carrying every
// record off flash, and placed in the nearest erased superblock ahead. With
// ring_known the ring monitor also checks the records against the ring.
task automatic ml3_check_flush(string label, int ahead[$], bit ring_known, output logic [31:0] head);
  logic [31:0] durable;
  regs.rd(RegJrnlHead, head);
  regs.rd(RegJrnlDurable, durable);
  tb_note($sformatf("%s: warning with the stream in superblock %0d, erased ahead %s, JRNL_HEAD %0d JRNL_DURABLE %0d",
                    label, track_meta_block, ml3_list(ahead), head, durable));
  if (head == durable) begin
    tb_error($sformatf("%s: every record was on flash at the warning", label));
    return;
  end
  if (ring_known) check_power_fail_flush(label);
  else ml3_check_pf_units(label, head, durable);
  if (pf_headers.size() == 0) return;
  if (ahead.size() == 0) begin
    tb_error($sformatf("%s: power-fail program to superblock %0d with no erased metadata superblock", label,
                       pf_headers[0].block));
    return;
  end
  check_pf_place(ahead[0], "the nearest erased superblock");
endtask

// Watch the DRAM ring from a cut until the mount writes its EPOCH record,
// and keep the record's sequence. Only slots that change after the cut count,
// so the random contents that a cut leaves in DRAM cannot match.
task automatic ml3_epoch_watch();
  logic [127:0] at_cut[1024];
  longint unsigned start = cycle;
  ml3_restart_seq = -1;
  ml3_restart_epoch = -1;
  for (int slot = 0; slot < 1024; slot++) tb_dram_rd128(longint'(JournalRing) + 16 * slot, at_cut[slot]);
  while (ml3_restart_seq < 0 && cycle - start < CutMountLimit) begin
    wait_cycles(200);
    for (int slot = 0; slot < 1024 && ml3_restart_seq < 0; slot++) begin
      logic [127:0] word;
      jrec_t rec;
      tb_dram_rd128(longint'(JournalRing) + 16 * slot, word);
      rec = jrec_t'(word);
      if (word != at_cut[slot] && rec.typ == JrEpoch) begin
        ml3_restart_seq = longint'(rec.seq);
        ml3_restart_epoch = int'(rec.map_idx[15:0]);
      end
    end
  end
endtask

// Wait for the answer of the power-fail program, cut and mount. At the
// interrupt that ends the mount the range must hold an erased superblock that
// the stream has not written, and the stream must restart after the
// superblock of the power-fail program.
task automatic ml3_pf_cut_mount(string label, output bit ok);
  int restart = -1;
  longint unsigned start;
  ok = 0;
  if (pf_headers.size() != 0) begin
    start = cycle;
    restart = meta_next(int'(pf_headers[0].block));
    while (!pr_pf_answered && cycle - start < 4 * t_prog + 20_000) @(negedge clk);
    if (!pr_pf_answered) tb_error($sformatf("%s: the power-fail program was never answered", label));
  end
  wait_cycles(200);
  power_cut(-1, label);

  // The monitor leaves power-fail programs out, so mark their superblock written here
  if (pf_headers.size() != 0) pr_meta_erased[int'(pf_headers[0].block)] = 0;
  pr_meta_first = -2;
  fork
    ml3_ready_watch();
    ml3_epoch_watch();
  join_none
  cut_mount(ok);
  if (!ok) return;
  if (!ml3_ready_seen) tb_error($sformatf("%s: no interrupt at the end of the mount", label));
  tb_note($sformatf("%s: at READY the stream was in superblock %0d with erased superblocks %s ahead", label,
                    ml3_ready_block, ml3_list(ml3_ready_erased)));
  if (ml3_ready_erased.size() == 0)
    tb_error($sformatf("%s: no metadata superblock at READY that was erased and not written since", label));
  if (restart >= 0 && pr_meta_first >= 0 && pr_meta_first != restart)
    tb_error($sformatf("%s: the mount restarted the metadata stream in superblock %0d, expected %0d after the power-fail program",
                       label, pr_meta_first, restart));

  $display("MEASURE %s: %s took %0d cycles", test_name, label, mount_cycles);
endtask

// The journal of the last mount restarts at the head of the warning before
// it, so the replay took every record
task automatic ml3_check_restart(string label, logic [31:0] head);
  longint unsigned start = cycle;
  while (ml3_restart_seq < 0 && cycle - start < Ml3ReadyLimit) wait_cycles(50);
  if (ml3_restart_seq < 0) tb_error($sformatf("%s: no EPOCH record reached the journal ring", label));
  else if (ml3_restart_seq != longint'(head))
    tb_error($sformatf("%s: the journal restarted at %0d in epoch %0d, the head at the warning was %0d", label,
                       ml3_restart_seq, ml3_restart_epoch, head));
  else tb_note($sformatf("%s: journal restarted at %0d in epoch %0d, the head at the warning", label, ml3_restart_seq,
                         ml3_restart_epoch));
endtask

// Power fail as the metadata stream takes its last usable superblock in
// traffic, with the records of a journal unit off flash, and again right after
// the mount that follows, before anything is read. Each power-fail program
// must reach the die port within 64,000 cycles in the nearest erased metadata
// superblock. The last mount must restore every unit at the generation of the
// last record before the first warning, because both flushes together carry
// every record appended since. Every metadata superblock lacks the die of
// channel 0, as the format rule counts it, because with every die the stream
// seldom reaches its last usable superblock.
task automatic test_ml3_pf_last();
  tb_cfg_t c;
  int unsigned window;
  int ahead[$];
  logic [31:0] head;
  logic [31:0] first_head;
  logic [31:0] durable;
  longint unsigned start;
  bit raised;
  bit ok;
  pr_monitor_start();
  ml3_pick_range(0, Ml3FirstRange, c, ok);
  if (!ok) return;

  ml3_lose_die(c);
  ml3_start(c, window, ok);
  if (!ok) return;
  strict_rule["journal_slot"] = 1;
  if (ml2_held() != 2) begin
    tb_error($sformatf("metadata range of %0d superblocks holds no reserve", ml2_range));
    return;
  end

  // Warn in traffic as a journal unit goes into the last usable superblock
  pf_monitor_clear();
  ml3_warn_at_last(window, ml2_held(), Ml3WarnLimit, raised, ahead);
  if (!raised) begin
    tb_error($sformatf("no journal unit went into the superblock of the stream with at most %0d erased ahead in %0d cycles",
                       ml2_held(), Ml3WarnLimit));
    return;
  end
  ml3_check_flush("in traffic", ahead, 1, head);
  first_head = head;
  ml3_pf_cut_mount("mount after the power fail in traffic", ok);
  if (!ok) return;

  // Warn right after READY, once a record waits
  regs.rd(RegJrnlHead, head);
  regs.rd(RegJrnlDurable, durable);
  start = cycle;
  while (head == durable && cycle - start < Ml3ReadyLimit) begin
    regs.rd(RegJrnlHead, head);
    regs.rd(RegJrnlDurable, durable);
  end
  if (head == durable) begin
    tb_error($sformatf("no record waited within %0d cycles of READY (JRNL_HEAD %0d)", Ml3ReadyLimit, head));
    return;
  end
  pf_monitor_clear();
  raise_power_fail();
  tb_note($sformatf("warning %0d cycles after READY", cycle - mount_ready_cycle));
  meta_erased_ahead(pr_meta_erased, ahead);
  ml3_check_restart("first mount", first_head);
  ml3_check_flush("right after the mount", ahead, 0, head);
  ml3_pf_cut_mount("mount after the power fail right after a mount", ok);
  if (!ok) return;
  ml3_check_restart("second mount", head);

  // Every unit at the generation of the last record before the first warning
  read_back_all = 1;
  read_back(window, "after both flushes");
  check_replay_at_head("after both flushes");
  restore_models("after both flushes");
  read_back_all = 0;

  // Traffic after the last mount must complete
  ml2_traffic_after(window, "after the last mount", ok);
  if (ok && errors == 0)
    $display("MEASURE %s: power fail at the last usable metadata superblock and right after the next mount, every unit read back at the last record before the first warning",
             test_name);
endtask

task automatic run_metalog3_test(string name, output bit found);
  found = 1;
  if (ml2_named(name, "ml3_cuts_lost_die_")) test_ml3_cuts(2, 1);
  else if (ml2_named(name, "ml3_cuts_")) test_ml3_cuts(2, 0);
  else if (ml2_named(name, "ml3_pf_lost_die_")) test_ml3_pf_last();
  else found = 0;
endtask
