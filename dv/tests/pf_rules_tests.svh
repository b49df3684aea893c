// Power-fail and program-failure rules

localparam int unsigned PrEraseSettle = 64;
localparam int unsigned PrEraseProgTime = 6_000;
localparam int unsigned PrEraseWatch = 3_000_000;
localparam int unsigned PrReeraseLimit = 2_000_000;
localparam int unsigned PrFailHoldMax = 100_000;
localparam int unsigned PrFailHoldMin = 2_000;
localparam int unsigned PrFailLimit = 600_000;
localparam int unsigned PrReserveLimit = 1_500_000;
localparam int unsigned PrRingLimit = 400_000;

typedef struct {
  longint unsigned cycle;
  int              ch;
  int              die;
  int              block;
  int              page;
  logic [1:0]      mask;
  bit              journal;
} pr_op_t;

// Port log of the rule tests: erase and program headers, the program and
// erase slot of every die, and program failures
bit              pr_watching;
bit              pr_slot_busy[MaxChannels][4];
longint unsigned pr_slot_free_cycle[MaxChannels][4];
int              pr_tag_die[MaxChannels][1 << DieTagWidth];
bit              pr_tag_slot[MaxChannels][1 << DieTagWidth];
die_req_t        pr_tag_hdr[MaxChannels][1 << DieTagWidth];
pr_op_t          pr_erases[$];
pr_op_t          pr_programs[$];
longint unsigned pr_fail_rsp_cycle;
int              pr_watch_block = -1;
bit              pr_pf_answered;
int              pr_meta_first = -1;
int unsigned     pr_meta_journals;
int              pr_meta_journal_block = -1;
bit              pr_meta_erased[int];  // metadata superblocks erased OK and not yet programmed
int              pr_beats_block[MaxChannels][$];  // metadata block of each program owing unit beats, -1 other
int              pr_beats_left[MaxChannels][$];
bit              pr_beats_journal[MaxChannels][$];  // a journal unit of it has been counted

function automatic void pr_clear();
  for (int c = 0; c < MaxChannels; c++)
    for (int d = 0; d < 4; d++) begin
      pr_slot_busy[c][d] = 0;
      pr_slot_free_cycle[c][d] = cycle;
    end
  pr_erases.delete();
  pr_programs.delete();
  pr_fail_rsp_cycle = 0;
  pr_pf_answered = 0;
  for (int c = 0; c < MaxChannels; c++) begin
    pr_beats_block[c].delete();
    pr_beats_left[c].delete();
    pr_beats_journal[c].delete();
  end
endfunction

// A metadata program that carries a journal unit, counted once at its first journal unit
function automatic void pr_meta_journal(int block);
  pr_meta_journals++;
  pr_meta_journal_block = block;
endfunction

// Sample at the falling edge, where a handshake seen completes at the next rising edge
task automatic pr_monitor();
  forever begin
    @(negedge clk);
    if (!hif.rst_n) begin
      pr_clear();
      continue;
    end
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) begin
        die_req_t h = die_req[c];
        pr_op_t op = '{cycle, c, int'(h.die), int'(h.block), int'(h.page), h.plane_mask,
                       h.count != 0 && h.first.oob.kind == OobJournal};
        pr_tag_die[c][h.tag] = int'(h.die);
        pr_tag_hdr[c][h.tag] = h;
        pr_tag_slot[c][h.tag] = h.op != DieRead && !h.pf;
        if (h.op != DieRead && !h.pf) pr_slot_busy[c][h.die] = 1;
        if (h.op == DieErase) pr_erases.push_back(op);
        if (h.op == DieProgram && !h.pf && int'(h.block) == pr_watch_block) pr_programs.push_back(op);

        // First metadata program since the mark, and metadata programs that carry journal units
        if (h.op == DieProgram && !h.pf && cut_is_meta(int'(h.block))) begin
          pr_meta_erased[int'(h.block)] = 0;
          if (pr_meta_first == -2) pr_meta_first = int'(h.block);
          if (op.journal) pr_meta_journal(int'(h.block));
        end
        if (h.op == DieProgram && h.count > 1) begin
          pr_beats_block[c].push_back(!h.pf && cut_is_meta(int'(h.block)) ? int'(h.block) : -1);
          pr_beats_left[c].push_back(int'(h.count) - 1);
          pr_beats_journal[c].push_back(op.journal);
        end
      end
      if (die_unit_valid[c] && die_unit_ready[c] && pr_beats_left[c].size() != 0) begin
        if (pr_beats_block[c][0] >= 0 && !pr_beats_journal[c][0] && die_unit[c].oob.kind == OobJournal) begin
          pr_beats_journal[c][0] = 1;
          pr_meta_journal(pr_beats_block[c][0]);
        end
        pr_beats_left[c][0]--;
        if (pr_beats_left[c][0] == 0) begin
          void'(pr_beats_block[c].pop_front());
          void'(pr_beats_left[c].pop_front());
          void'(pr_beats_journal[c].pop_front());
        end
      end
      if (die_rsp_valid[c] && die_rsp_ready[c]) begin
        die_req_t h = pr_tag_hdr[c][die_rsp[c].tag];
        if (pr_tag_slot[c][die_rsp[c].tag]) begin
          pr_slot_busy[c][pr_tag_die[c][die_rsp[c].tag]] = 0;
          pr_slot_free_cycle[c][pr_tag_die[c][die_rsp[c].tag]] = cycle;
        end
        if (h.op == DieProgram && h.pf) pr_pf_answered = 1;
        if (h.op == DieErase && die_rsp[c].status == DieOk && cut_is_meta(int'(h.block)))
          pr_meta_erased[int'(h.block)] = 1;
        if (h.op == DieProgram && die_rsp[c].status == DieProgFail && int'(h.block) == pr_watch_block &&
            pr_fail_rsp_cycle == 0)
          pr_fail_rsp_cycle = cycle;
      end
    end

    // Keep the erase log short
    if (pr_erases.size() > 4096) void'(pr_erases.pop_front());
  end
endtask

task automatic pr_monitor_start();
  pr_clear();
  if (pr_watching) return;
  pr_watching = 1;
  fork
    pr_monitor();
  join_none
endtask

// Position of a die program in stripe order: channel first, then die
function automatic int stripe_pos(int ch, int die);
  return die * cfg.channels + ch;
endfunction

// Good planes of each die of a superblock, from the expected member mask
function automatic logic [1:0] good_planes(int sb, int ch, int die);
  logic [63:0] mask = expected_mask(sb);
  return mask[ch*8+die*2+:2];
endfunction

// Erase headers of a block on one die since a cycle
function automatic int erases_since(int block, int ch, int die, longint unsigned from);
  int n = 0;
  foreach (pr_erases[i])
    if (pr_erases[i].block == block && pr_erases[i].ch == ch && pr_erases[i].die == die && pr_erases[i].cycle >= from)
      n++;
  return n;
endfunction

// ---------------------------------------------------------------------------
// Erases waiting at the warning
// ---------------------------------------------------------------------------

// A victim whose erase has reached one die while another of its dies still
// runs a program, PrEraseSettle cycles after that first erase header. Returns
// the victim and the dies of it without an erase header.
function automatic void erase_waiting(longint unsigned from, output int victim, ref int waiting[$]);
  victim = -1;
  waiting.delete();
  foreach (pr_erases[i]) begin
    int block = pr_erases[i].block;
    logic [63:0] mask;
    int pending[$];
    bit busy = 0;
    if (pr_erases[i].cycle < from || !is_data_block(block) || cycle - pr_erases[i].cycle != PrEraseSettle) continue;
    mask = expected_mask(block);
    for (int ch = 0; ch < cfg.channels; ch++)
      for (int d = 0; d < cfg.dies; d++)
        if (mask[ch*8+d*2+:2] != 0 && erases_since(block, ch, d, pr_erases[i].cycle - PrEraseSettle) == 0) begin
          pending.push_back(ch * 4 + d);
          if (pr_slot_busy[ch][d]) busy = 1;
        end
    if (busy) begin
      victim = block;
      waiting = pending;
      return;
    end
  end
endfunction

// Power fail while GC erases of a victim wait behind long programs. No erase
// header may follow the warning, not even once the dies are free, and after
// the mount the victim reads CLOSED or VICTIM with a count of zero and its old
// erase count, until GC erases every good member again and adds one.
task automatic test_pf_erase_dropped();
  int unsigned window;
  int victim = -1;
  int waiting[$];
  int erase_count;
  int attempts = 0;
  longint unsigned warn_cycle;
  longint unsigned freed_last = 0;
  logic [31:0] count, state, erase;
  bit ok;
  tb_cfg_t c = cut_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["pf_erase"] = 1;
  cut_mix = '{32, 70, 15, 5, 10};
  gc_fast_flash();
  pr_monitor_start();
  pf_monitor_clear();
  bring_up(c);
  cut_monitor_start();

  // A third of the partition live, so that GC erases victims under the traffic
  window = hst.part_capacity[0] * 30 / 100;
  fill_window(window);

  // Slow the programs, so that erases queue behind them
  t_prog = PrEraseProgTime;
  tb_note($sformatf("programs take %0d cycles, erases %0d", t_prog, t_erase));
  fork
    begin
      longint unsigned start = cycle;
      fork
        cut_traffic(window);
      join_none
      while (victim < 0 && cycle - start < PrEraseWatch) begin
        @(negedge clk);
        erase_waiting(start, victim, waiting);
        if (victim < 0 && pr_erases.size() != 0 && pr_erases[$].cycle == cycle - PrEraseSettle &&
            is_data_block(pr_erases[$].block))
          attempts++;
      end
      if (victim >= 0) raise_power_fail();
      warn_cycle = cycle;
      disable fork;
    end
  join
  if (victim < 0) begin
    tb_error($sformatf("no victim erase waited behind a busy die in %0d cycles (%0d victims erased without)",
                       PrEraseWatch, attempts));
    return;
  end
  erase_count = mdl_sbt_erase_count(victim);
  begin
    string dies = "";
    foreach (waiting[i]) dies = {dies, $sformatf(" ch%0d die%0d%s", waiting[i] / 4, waiting[i] % 4,
                                                 pr_slot_busy[waiting[i]/4][waiting[i]%4] ? " (busy)" : "")};
    tb_note($sformatf("warning with superblock %0d erased on some dies, waiting on%s, erase count %0d, %0d earlier victims had no waiting erase",
                      victim, dies, erase_count, attempts));
  end

  // Wait until every die with a waiting erase has finished its program, and on
  foreach (waiting[i]) begin
    int ch = waiting[i] / 4;
    int d = waiting[i] % 4;
    while (pr_slot_busy[ch][d] && cycle - warn_cycle < 4 * PrEraseProgTime) @(negedge clk);
    if (pr_slot_busy[ch][d]) tb_error($sformatf("ch%0d die%0d still busy %0d cycles after the warning", ch, d,
                                                cycle - warn_cycle));
    if (pr_slot_free_cycle[ch][d] > freed_last) freed_last = pr_slot_free_cycle[ch][d];
  end
  wait_cycles(2 * t_erase);
  foreach (waiting[i])
    if (erases_since(victim, waiting[i] / 4, waiting[i] % 4, warn_cycle) != 0)
      tb_error($sformatf("the waiting erase of superblock %0d reached ch%0d die%0d after the warning", victim,
                         waiting[i] / 4, waiting[i] % 4));
  $display("MEASURE pf_erase_dropped: %0d erases of superblock %0d waiting at the warning, their dies free %0d cycles after it, %0d erase headers after the warning",
           waiting.size(), victim, freed_last - warn_cycle, pf_late_erases);

  // Cut and mount with fast programs again
  t_prog = 400;
  power_cut(-1, "after the warning with erases waiting");
  cut_mount(ok);
  if (!ok) return;

  // The victim comes back with a count of zero and GC erases it again
  regs.wr(RegSbInfoSel, victim);
  regs.rd(RegSbInfoCount, count);
  regs.rd(RegSbInfoState, state);
  regs.rd(RegSbInfoErase, erase);
  tb_note($sformatf("after the mount superblock %0d reads state %0d, count %0d, erase count %0d", victim, state[2:0],
                    count[19:0], erase[15:0]));
  if (state[2:0] inside {SbClosed, SbVictim}) begin
    if (count[19:0] != 0 || int'(erase[15:0]) != erase_count)
      tb_error($sformatf("superblock %0d after the mount: count %0d, erase count %0d, expected 0 and %0d", victim,
                         count[19:0], erase[15:0], erase_count));
  end else if (state[2:0] inside {SbFree, SbOpen}) begin
    if (int'(erase[15:0]) != erase_count + 1)
      tb_error($sformatf("superblock %0d is %0d after the mount with erase count %0d, expected %0d", victim,
                         state[2:0], erase[15:0], erase_count + 1));
  end else begin
    tb_error($sformatf("superblock %0d reads state %0d after the mount, expected CLOSED with a count of zero", victim,
                       state[2:0]));
  end
  read_back_all = 1;
  read_back(window, "after the mount");
  check_replay_prefix("after the mount");
  restore_models("after the mount");
  read_back_all = 0;

  // Traffic until GC has erased every good member of the victim again
  begin
    longint unsigned from = mount_start_cycle;
    longint unsigned start = cycle;
    logic [63:0] mask = expected_mask(victim);
    int missing;
    fork
      begin
        fork
          cut_traffic(window);
        join_none
        do begin
          wait_cycles(100);
          missing = 0;
          for (int ch = 0; ch < cfg.channels; ch++)
            for (int d = 0; d < cfg.dies; d++)
              if (mask[ch*8+d*2+:2] != 0 && erases_since(victim, ch, d, from) == 0) missing++;
        end while (missing != 0 && cycle - start < PrReeraseLimit);
        regs.lock();
        disable fork;
        regs.busy = 0;
      end
    join
    if (missing != 0) begin
      tb_error($sformatf("GC erased superblock %0d on only part of its dies in %0d cycles after the mount", victim,
                         PrReeraseLimit));
      return;
    end
    foreach (pr_erases[i])
      if (pr_erases[i].block == victim && pr_erases[i].cycle >= from &&
          pr_erases[i].mask != good_planes(victim, pr_erases[i].ch, pr_erases[i].die))
        tb_error($sformatf("erase of superblock %0d on ch%0d die%0d with planes %b, good planes %b", victim,
                           pr_erases[i].ch, pr_erases[i].die, pr_erases[i].mask,
                           good_planes(victim, pr_erases[i].ch, pr_erases[i].die)));
  end

  // The erase record adds one to the erase count
  begin
    longint unsigned start = cycle;
    do begin
      wait_cycles(50);
      regs.wr(RegSbInfoSel, victim);
      regs.rd(RegSbInfoState, state);
      regs.rd(RegSbInfoErase, erase);
    end while (state[2:0] == SbVictim && cycle - start < 20 * t_erase);
    tb_note($sformatf("superblock %0d erased again on every good die: state %0d, erase count %0d", victim, state[2:0],
                      erase[15:0]));
    if (int'(erase[15:0]) != erase_count + 1)
      tb_error($sformatf("superblock %0d: erase count %0d after GC erased it again, expected %0d", victim,
                         erase[15:0], erase_count + 1));
  end
  hst.flush();
  hst.drain();
  read_back(window, "after the second erase", 1);
  $display("MEASURE pf_erase_dropped: superblock %0d came back with a count of zero and erase count %0d, erased again on every good die to %0d",
           victim, erase_count, erase[15:0]);
endtask

// ---------------------------------------------------------------------------
// Programs queued behind a failure
// ---------------------------------------------------------------------------

// A host program fails and its answer is held until a later row of the same
// superblock has gone out on a die after the failed one in stripe order. The
// program of that row for the failed die then waits in the die scheduler,
// because the failed program still holds the die. None of those programs may
// reach the failed block, and every write that completed reads back.
task automatic test_prog_fail_held_rows();
  int unsigned window = 512;
  int lba = 0;
  int block;
  int fail_page;
  int fail_pos;
  int later = 0;
  int later_page = -1;
  int queued_rows = 0;
  longint unsigned start;
  logic [31:0] value;
  logic [63:0] failed;
  logic [63:0] mask;
  bit stop = 0;
  tb_cfg_t c = cut_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["retired_block_used"] = 1;
  strict_rule["prog_after_fail"] = 1;
  track_start();
  pr_monitor_start();
  bring_up(c);
  hst.max_in_flight = 16;

  // Pick the superblock that the host stream opens next, and fail its second row
  for (int i = 0; i < 4; i++) begin
    hst.write(0, lba, 64, 0, StSuccess);
    lba = (lba + 64) % window;
  end
  start = cycle;
  while (track_host_block < 0 && cycle - start < PrFailLimit) wait_cycles(50);
  block = track_host_block;
  do begin
    hst.write(0, lba, 64, 0, StSuccess);
    lba = (lba + 64) % window;
  end while (track_host_block == block && cycle - start < PrFailLimit);
  block = track_host_block;
  pr_watch_block = block;
  fail_program_block = block;
  fail_program_skip = cfg.channels * cfg.dies + int'($urandom % (cfg.channels * cfg.dies));
  fail_program_hold = PrFailHoldMax;
  tb_note($sformatf("host superblock %0d opened, program %0d into it fails and its answer is held", block,
                    fail_program_skip + 1));

  // Writes go on until the failure has been answered
  fork
    begin
      while (!stop) begin
        hst.write(0, lba, 64, 0, StSuccess);
        lba = (lba + 64) % window;
      end
    end
    begin
      start = cycle;
      while (fail_held_ch < 0 && cycle - start < PrFailLimit) @(negedge clk);
      if (fail_held_ch >= 0) begin
        fail_page = fail_held_page;
        fail_pos = stripe_pos(fail_held_ch, fail_held_die);

        // A later row past the failed die proves the failed die's program of it was taken
        while (later == 0 && cycle < fail_held_until) begin
          @(negedge clk);
          foreach (pr_programs[i])
            if (pr_programs[i].block == block &&
                (pr_programs[i].page > fail_page + 1 ||
                 (pr_programs[i].page == fail_page + 1 && stripe_pos(pr_programs[i].ch, pr_programs[i].die) > fail_pos))) begin
              later++;
              later_page = pr_programs[i].page;
            end
        end
        if (later != 0) begin
          fail_held_until = cycle + 500 > fail_held_from + PrFailHoldMin ? cycle + 500 : fail_held_from + PrFailHoldMin;
          tb_note($sformatf("page %0d of superblock %0d went out past the failed die %0d cycles after the failure, answer at %0d",
                            later_page, block, cycle - fail_held_from, fail_held_until));
        end
        while (pr_fail_rsp_cycle == 0 && cycle < fail_held_until + 10_000) @(negedge clk);
      end
      stop = 1;
    end
  join
  if (fail_held_ch < 0) begin
    tb_error($sformatf("no program into superblock %0d failed", block));
    return;
  end

  // Rows of the failed block whose program the failed die must hold: from the
  // next row up to the latest row that went out past it before the answer
  foreach (pr_programs[i])
    if (pr_programs[i].block == block && pr_programs[i].cycle < pr_fail_rsp_cycle) begin
      int row = pr_programs[i].page;
      if (stripe_pos(pr_programs[i].ch, pr_programs[i].die) < fail_pos) row--;
      if (row - fail_page > queued_rows) queued_rows = row - fail_page;
    end
  failed = members_of(fail_held_ch, track_fail_hdr);
  tb_note($sformatf("ch%0d die%0d: program of superblock %0d page %0d failed, answered %0d cycles later with %0d later rows past that die",
                    fail_held_ch, fail_held_die, block, fail_page, pr_fail_rsp_cycle - fail_held_from, queued_rows));
  if (later == 0 || queued_rows == 0)
    tb_error($sformatf("no later row of superblock %0d went out past ch%0d die%0d before the failure was answered",
                       block, fail_held_ch, fail_held_die));

  // Every write completed, and none of the failed block's programs reached it
  hst.flush();
  gc_drain();
  foreach (pr_programs[i])
    if (pr_programs[i].block == block && pr_programs[i].ch == fail_held_ch && pr_programs[i].die == fail_held_die &&
        pr_programs[i].page > fail_page)
      tb_error($sformatf("program to superblock %0d page %0d reached the failed ch%0d die%0d at cycle %0d", block,
                         pr_programs[i].page, fail_held_ch, fail_held_die, pr_programs[i].cycle));
  $display("MEASURE prog_fail_held_rows: ch%0d die%0d page %0d of superblock %0d failed with %0d later rows of it held for that die, %0d programs offered to the failed block after the failure",
           fail_held_ch, fail_held_die, fail_page, block, queued_rows, progs_after_fail);

  // One failure counted, the failed members retired, every write readable
  hst.max_in_flight = 0;
  regs.rd(StatRegProgFail, value);
  stat_expect("program failures", value, 1);
  window_mask(block, mask);
  if ((mask & failed) != 0)
    tb_error($sformatf("superblock %0d: mask %h still holds the failed members %h", block, mask, failed));
  read_back(window, "prog_fail_held_rows", 1);
  check_superblocks();
endtask

// ---------------------------------------------------------------------------
// Power-fail flush at the smallest metadata range
// ---------------------------------------------------------------------------

// First die of a superblock in stripe order with a good member, and its planes
function automatic void first_good_die(int sb, output int ch, output int die, output logic [1:0] planes);
  ch = -1;
  die = -1;
  planes = '0;
  for (int d = 0; d < cfg.dies && ch < 0; d++)
    for (int c = 0; c < cfg.channels && ch < 0; c++)
      if (good_planes(sb, c, d) != 0) begin
        ch = c;
        die = d;
        planes = good_planes(sb, c, d);
      end
endfunction

// Next metadata superblock in ring order
function automatic int meta_next(int sb);
  return sb == cfg.meta_last ? cfg.meta_first : sb + 1;
endfunction

// The power-fail program goes to the superblock expected, on the first good
// die with its good planes at page 0
task automatic check_pf_place(int expected, string what);
  int ch;
  int die;
  logic [1:0] planes;
  if (pf_headers.size() == 0) return;
  first_good_die(expected, ch, die, planes);
  if (int'(pf_headers[0].block) != expected)
    tb_error($sformatf("power-fail program to superblock %0d, %s is %0d", pf_headers[0].block, what, expected));
  else if (int'(pf_header_ch[0]) != ch || int'(pf_headers[0].die) != die || pf_headers[0].plane_mask != planes ||
           pf_headers[0].page != 0)
    tb_error($sformatf("power-fail program on ch%0d die%0d planes %b page %0d, expected ch%0d die%0d planes %b page 0",
                       pf_header_ch[0], pf_headers[0].die, pf_headers[0].plane_mask, pf_headers[0].page, ch, die,
                       planes));
  else
    tb_note($sformatf("power-fail program to %s %0d, ch%0d die%0d planes %b page 0", what, expected, ch, die, planes));
endtask

// Every unit read back after the mount holds the generation of the last record
// appended before the warning, because the power-fail program carried every
// record that was not yet on flash
task automatic check_replay_at_head(string label);
  int wrong = 0;
  foreach (back_gen[idx]) begin
    int expected = (base_formats == formats && base_gen.exists(idx)) ? int'(base_gen[idx]) : 0;
    if (cut_rec_gens.exists(idx) && cut_rec_gens[idx].size() != 0) expected = int'(cut_rec_gens[idx][$].gen);
    if (int'(back_gen[idx]) != expected) begin
      wrong++;
      if (wrong <= 10)
        tb_error($sformatf("%s: map index %h reads generation %0d, the records up to JRNL_HEAD %0d give %0d", label, idx,
                           back_gen[idx], cut_head, expected));
    end
  end
  tb_note($sformatf("%s: %0d units read back at the generation of the last record before the warning, %0d not",
                    label, back_gen.size() - wrong, wrong));
endtask

// Wait for the answer of the power-fail program, cut, and mount. The mount
// must restart the metadata stream in the superblock after the one holding
// the power-fail program, and restore every record that the program carried.
task automatic pf_cut_and_mount(int unsigned window, string label, output bit ok);
  int restart = -1;
  ok = 0;
  if (pf_headers.size() != 0) begin
    longint unsigned start = cycle;
    restart = meta_next(int'(pf_headers[0].block));
    while (!pr_pf_answered && cycle - start < 4 * t_prog + 20_000) @(negedge clk);
    if (!pr_pf_answered) tb_error("the power-fail program was never answered");
  end
  wait_cycles(200);
  power_cut(-1, label);
  pr_meta_first = -2;
  mount_start();
  mount_finish(ok);
  if (!ok) begin
    cut_dump_superblocks();
    return;
  end
  read_back_all = 1;
  read_back(window, label);
  check_replay_prefix(label);
  if (pf_headers.size() != 0) check_replay_at_head(label);
  restore_models(label);
  read_back_all = 0;
  $display("MEASURE %s: %s mount took %0d cycles, %0d units read back", test_name, label, mount_cycles,
           back_gen.size());

  // Traffic after the mount must complete and read back
  for (int batch = 0; batch < 4; batch++) begin
    random_traffic(24, int'(window), 4, 45, 25, 15, 15);
    hst.flush();
  end
  hst.drain();
  if (hst.in_flight != 0) begin
    tb_error($sformatf("%s: %0d commands never completed after the mount", label, hst.in_flight));
    ok = 0;
    return;
  end
  read_back(window, {label, ", after traffic"}, 1);

  // The first metadata program since the cut restarts the stream
  if (restart >= 0) begin
    if (pr_meta_first < 0) tb_error("no metadata program after the mount");
    else if (pr_meta_first != restart)
      tb_error($sformatf("the mount restarted the metadata stream in superblock %0d, expected %0d after the power-fail program",
                         pr_meta_first, restart));
    else tb_note($sformatf("the mount restarted the metadata stream in superblock %0d", restart));
  end
endtask

// Power fail while the metadata stream writes the last superblock that it may
// use, so that it has no spare. The warning comes with a journal unit of that
// superblock on its way to the die, so that records are off flash. The
// power-fail program must go to the reserve, the nearer of the two erased
// superblocks that the log holds back, within the 64,000-cycle target, and the
// mount must restart in the room after it and replay every record it carried.
// Every metadata superblock has lost the die of channel 0, as the format rule
// counts it, because with every die the stream never runs short at that range.
// The first good die is then on channel 1.
// With after_mount set, a cut while the log is short and a mount come first,
// and the warning takes the first time after the mount that the stream writes
// a journal unit into its last usable superblock, however few superblocks the
// log has erased since the mount.
task automatic test_pf_reserve_flush(bit after_mount = 0);
  int unsigned window;
  int ahead[$];
  int reserve = -1;
  int stays = 0;
  int journals = 0;
  logic [31:0] head;
  logic [31:0] durable;
  bit raised = 0;
  bit ok;

  // Take the die of channel 0 out of every metadata superblock
  for (int sb = 0; sb < int'(ml2_range_min(0)); sb++)
    for (int p = 0; p < 2; p++) factory_bad[block_key(0, 0, p, sb)] = 1;
  pr_monitor_start();
  ml2_start(0, window, ok);
  if (!ok) return;
  strict_rule["journal_slot"] = 1;
  if (ml2_held() != 2) begin
    tb_error($sformatf("metadata range of %0d superblocks holds no reserve", ml2_range));
    return;
  end
  if (after_mount) begin
    ml2_cut_short(window, "cut before the warning", 1);
    cut_mount_round(window, "mount before the warning", ok, 0);
    if (!ok) return;
    ml2_erased_since.delete();
  end

  // Warn as a journal unit goes into the last usable superblock
  fork
    begin
      longint unsigned start = cycle;
      int unsigned seen = pr_meta_journals;
      bit last = 0;
      fork
        ml2_traffic(window);
      join_none
      while (!raised && cycle - start < PrReserveLimit) begin
        @(negedge clk);
        meta_erased_ahead(pr_meta_erased, ahead);

        // Count the stays in the last usable superblock and the journal units written there
        if (ahead.size() == 2 && !last) stays++;
        last = ahead.size() == 2;
        if (pr_meta_journals != seen) begin
          seen = pr_meta_journals;
          if (last && pr_meta_journal_block == track_meta_block) begin
            journals++;
            reserve = ahead[0];
            raise_power_fail();
            raised = 1;
          end
        end
      end
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  tb_note($sformatf("%0d stays of the stream in its last usable superblock, %0d journal programs there", stays,
                    journals));
  if (after_mount)
    $display("MEASURE %s: warning with %0d metadata superblocks erased by the log since the mount", test_name,
             ml2_erased_since.size());
  if (!raised) begin
    tb_error($sformatf("no journal unit went to the last usable metadata superblock in %0d cycles", PrReserveLimit));
    return;
  end
  regs.rd(RegJrnlHead, head);
  regs.rd(RegJrnlDurable, durable);
  tb_note($sformatf("warning with the stream in superblock %0d, erased ahead %p, JRNL_HEAD %0d JRNL_DURABLE %0d",
                    track_meta_block, ahead, head, durable));
  if (head == durable) begin
    wait_cycles(PowerFailBound);
    if (pf_programs != 0) tb_error($sformatf("%0d power-fail programs with every record on flash", pf_programs));
    tb_error("every record was on flash at the warning, so the reserve was not used");
  end else begin
    check_power_fail_flush(test_name);
    check_pf_place(reserve, "the reserve");
  end
  pf_cut_and_mount(window, "mount after the flush into the reserve", ok);
  if (ok)
    $display("MEASURE %s: power-fail program in reserve superblock %0d, every flushed write and every record before the warning read back",
             test_name, reserve);
endtask

// Power fail with the journal ring full (three units, 768 records off flash,
// the update pipeline waiting for space) at the smallest metadata range that
// the format rule accepts with a reserve. Journal programs are held at the
// dies, so the records stay off flash. The power-fail program must go to the
// next erased superblock as the rules place it, its last unit within 64,000
// cycles, and the mount must restore every record that it carried.
task automatic test_pf_full_ring_min();
  int unsigned window;
  int ahead[$];
  int target;
  int unsigned range = ml2_range_min(3, 0);
  bit ok;
  tb_cfg_t c;
  if (range == 0) begin
    tb_error("no metadata range meets the format rule");
    return;
  end
  c = ml2_cfg(3, range);
  c.ckpt_rate = 0;

  // A journal unit is closed early after PAD_TIMEOUT, so keep it longer than a
  // unit takes to fill
  c.pad_timeout = 20_000;
  strict_rule["write_seq"] = 1;
  strict_rule["journal_slot"] = 1;
  gc_fast_flash();
  track_start();
  pf_monitor_clear();
  pr_monitor_start();
  cut_monitor_start();
  tb_note($sformatf("configuration: %s", ml2_describe(fit_space_bound(c))));
  bring_up(c);
  ml2_range = range;
  if (ml2_held() != 2) begin
    tb_error($sformatf("metadata range of %0d superblocks holds no reserve", range));
    return;
  end
  window = hst.part_capacity[0] * 3 / 5;
  fill_window(window);

  // Hold every journal program at its die, then trim more units than the ring
  // holds records, so that the ring fills and the update pipeline waits
  hold_kind = OobJournal;
  hold_count = -1;
  tb_note($sformatf("journal programs now wait at their dies, TRIM of %0d mapped units", window));
  hst.trim(0, 0, window);
  wait_ring_full(768, PrRingLimit);
  if (hst.in_flight == 0) tb_error("every command completed, so no update waits for journal space");
  meta_erased_ahead(pr_meta_erased, ahead);
  target = ahead.size() != 0 ? ahead[0] : -1;
  tb_note($sformatf("ring full with the stream in superblock %0d, erased ahead %p", track_meta_block, ahead));
  raise_power_fail();
  check_power_fail_flush(test_name);
  if (ahead.size() < 2) tb_error($sformatf("only %0d erased superblocks ahead of the stream", ahead.size()));
  else check_pf_place(target, ahead.size() > 2 ? "the spare" : "the reserve");
  pf_cut_and_mount(window, "mount after the full-ring flush", ok);
  if (ok)
    $display("MEASURE %s: metadata range of %0d superblocks, power-fail program in superblock %0d, every flushed write and every record before the warning read back",
             test_name, range, target);
endtask

task automatic run_pf_rules_test(string name, output bit found);
  found = 1;
  case (name)
    "pf_erase_dropped": test_pf_erase_dropped();
    "prog_fail_held_rows": test_prog_fail_held_rows();
    "pf_reserve_flush": test_pf_reserve_flush();
    "pf_reserve_mount": test_pf_reserve_flush(1);
    "pf_full_ring_min": test_pf_full_ring_min();
    default: found = 0;
  endcase
endtask
