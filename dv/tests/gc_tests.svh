// Garbage collection tests

// Small superblocks so that partitions fill and collect in seconds. Greedy
// buckets of 32 units let a test order victims by count.
function automatic tb_cfg_t gc_cfg(int sbs = 12, int pages = 16);
  tb_cfg_t c = small_cfg();
  c.pages = pages;
  c.bucket_shift = 5;
  c.part_first = '{0, sbs};
  c.part_last = '{sbs - 1, 2 * sbs - 1};
  c.part_enable = '{1, 0};
  c.gc_start = 2;
  c.gc_reserve = 1;

  // Superblocks of 16 pages hold few journal units, and the journal does not
  // reclaim them before the checkpoint exists, so give metadata a wide range.
  c.meta_first = 32;
  c.meta_last = 63;
  return c;
endfunction

// Fast flash so that the host and GC, not the die model, set the pace
function automatic void gc_fast_flash();
  t_prog = 400;
  t_read = 100;
  t_erase = 600;
endfunction

// Sequential writes of 32 units at most
task automatic fill_range(int part, int first, int units, int hint = HintDefault);
  for (int lba = first; lba < first + units; lba += 32)
    hst.write(part, lba, (first + units - lba) < 32 ? (first + units - lba) : 32, hint);
endtask

// Window of every superblock of a partition, for a hang
task automatic dump_superblocks(int part);
  logic [31:0] count, state, free;
  regs.rd(RegPartFree + PartStride * part, free);
  tb_note($sformatf("partition %0d: PART_FREE %0d", part, free));
  for (int sb = cfg.part_first[part]; sb <= cfg.part_last[part]; sb++) begin
    regs.wr(RegSbInfoSel, sb);
    regs.rd(RegSbInfoCount, count);
    regs.rd(RegSbInfoState, state);
    tb_note($sformatf("  superblock %0d: state %0d owner %0d count %0d, model state %0d count %0d", sb, state[2:0],
                      state[10:8], count[19:0], mdl_sbt_state(sb), mdl_sbt_count(sb)));
  end
endtask

// Drain with a bound that leaves time to show the superblocks when it is missed
task automatic gc_drain(longint unsigned limit = 1_500_000);
  int errors_before = errors;
  hst.drain(limit);
  if (errors != errors_before)
    for (int p = 0; p < 2; p++) if (cfg.part_enable[p]) dump_superblocks(p);
endtask

// LBAs of a range whose units the model places in a superblock
function automatic void lbas_in_sb(int part, int sb, int first, int units, ref int unsigned lbas[$]);
  lbas.delete();
  for (int lba = first; lba < first + units; lba++) begin
    int entry = mdl_map_entry(int'(hst.part_map_base[part]) + lba);
    if (entry[31] && int'(entry[29:19]) == sb) lbas.push_back(lba);
  end
endfunction

// Trim runs of the given LBAs, one command per run of consecutive LBAs
task automatic trim_lbas(int part, int unsigned lbas[$], int units);
  int i = 0;
  while (i < units) begin
    int run = 1;
    while (i + run < units && lbas[i + run] == lbas[i] + run && run < 256) run++;
    hst.trim(part, lbas[i], run);
    i += run;
  end
endtask

// Bring the superblock to a target count by trimming units of the range
task automatic shape_count(int part, int sb, int first, int units, int target);
  int unsigned lbas[$];
  lbas_in_sb(part, sb, first, units, lbas);
  if (lbas.size() < target) begin
    tb_error($sformatf("superblock %0d holds %0d units of the range, fewer than the target %0d", sb, lbas.size(), target));
    return;
  end
  trim_lbas(part, lbas, lbas.size() - target);
  gc_drain();
endtask

// CLOSED superblocks of a partition in index order
function automatic void closed_sbs(int part, ref int unsigned sbs[$]);
  sbs.delete();
  for (int sb = cfg.part_first[part]; sb <= cfg.part_last[part]; sb++)
    if (mdl_sbt_state(sb) == int'(SbClosed)) sbs.push_back(sb);
endfunction

// Fill a range and wait until enough superblocks have closed. A full
// superblock closes only once its last updates are in the journal.
task automatic fill_and_close(int part, int units, int need, ref int unsigned sbs[$]);
  longint unsigned start;
  fill_range(part, 0, units);
  gc_drain();
  hst.flush();
  gc_drain();
  start = cycle;
  closed_sbs(part, sbs);
  while (sbs.size() < need && cycle - start < 200_000) begin
    wait_cycles(1000);
    closed_sbs(part, sbs);
  end
  tb_note($sformatf("%0d superblocks CLOSED after the fill", sbs.size()));
  if (sbs.size() < need) tb_error($sformatf("%0d CLOSED superblocks after the fill, the test needs %0d", sbs.size(), need));
endtask

// Wait until the die ports have seen no GC operation for a while
task automatic wait_gc_idle(int quiet = 20000, longint unsigned limit = 3_000_000);
  longint unsigned start = cycle;
  longint unsigned last_change = cycle;
  longint unsigned seen = gc_reads + gc_programs + gc_erases + stat_programs;
  while (cycle - last_change < quiet) begin
    wait_cycles(500);
    if (gc_reads + gc_programs + gc_erases + stat_programs != seen) begin
      seen = gc_reads + gc_programs + gc_erases + stat_programs;
      last_change = cycle;
    end
    if (cycle - start > limit) begin
      tb_error($sformatf("GC still active after %0d cycles", limit));
      return;
    end
  end
endtask

// Victims seen so far against a minimum, and the model's verdicts
function automatic void gc_summary(string name, int min_victims = 0);
  int victims = 0;
  for (int p = 0; p < 2; p++) begin
    if (!cfg.part_enable[p]) continue;
    victims += mdl_sbt_stat(p, 0);
    tb_note($sformatf("%s: partition %0d (%s) %0d victims, %0d with more than one possible choice, %0d mismatches", name,
                      p, cfg.part_policy[p] ? "COST_BENEFIT" : "GREEDY", mdl_sbt_stat(p, 0), mdl_sbt_stat(p, 1),
                      mdl_sbt_stat(p, 2)));
  end
  tb_note($sformatf("%s: %0d GC reads (%0d units), %0d GC programs (%0d units), %0d RELOC and %0d LOST records, %0d GC erases",
                    name, gc_reads, gc_read_units, gc_programs, gc_program_units, mdl_sbt_relocs(), mdl_sbt_losts(),
                    gc_erases));
  if (victims < min_victims) tb_error($sformatf("%s: %0d victims, the test needs at least %0d", name, victims, min_victims));
endfunction

// Everything at a quiet point: window against the model, DRAM map, read-back
task automatic gc_quiet_check(int part, int units);
  gc_drain();
  hst.flush();
  gc_drain();
  wait_gc_idle();
  check_superblocks(0, 1);
  check_map_dram();
  for (int lba = 0; lba < units; lba += 256) hst.read(part, lba, (units - lba) < 256 ? (units - lba) : 256);
  gc_drain();
endtask

// Greedy: buckets by count, insertion order inside a bucket, zero count first
task automatic test_gc_greedy_order();
  tb_cfg_t c = gc_cfg();
  int unsigned sbs[$];
  int targets[6] = '{200, 60, 300, 60, 0, 120};
  int filled;
  int fresh;
  gc_fast_flash();
  victim_strict = 1;
  bring_up(c);

  // fill six superblocks and part of a seventh
  filled = 6 * sb_capacity(0) + 200;
  fill_and_close(0, filled, 6, sbs);
  if (sbs.size() < 6) return;

  // shape the counts one superblock at a time so that the bucket order is known
  for (int i = 0; i < 6; i++) shape_count(0, int'(sbs[i]), 0, filled, targets[i]);

  // a count change inside bucket 1 does not move the superblock
  shape_count(0, int'(sbs[1]), 0, filled, 59);
  wait_cycles(2000);
  if (mdl_sbt_predict(0) != int'(sbs[4]))
    tb_error($sformatf("model predicts %0d, the zero-count superblock %0d should go first", mdl_sbt_predict(0), sbs[4]));
  tb_note($sformatf("expected order: %0d %0d %0d %0d %0d %0d", sbs[4], sbs[1], sbs[3], sbs[5], sbs[0], sbs[2]));
  if (victim_log.size() != 0) tb_error("GC started before the counts were shaped");
  mdl_sbt_mark();

  // new LBAs only, so that no CLOSED count changes while GC picks
  fresh = filled;
  while (fresh + 32 <= int'(hst.part_capacity[0]) && victim_log.size() < 4) begin
    hst.write(0, fresh, 32);
    fresh += 32;
    if (fresh % 512 == 0) gc_drain();
  end
  gc_drain();
  wait_gc_idle();
  gc_summary("gc_greedy_order", 3);
  foreach (victim_log[i]) tb_note($sformatf("victim %0d: superblock %0d at cycle %0d", i, victim_log[i], victim_cycle[i]));

  // victims in the order of the hand-worked example as well as the model's
  begin
    int unsigned expect_order[4] = '{sbs[4], sbs[1], sbs[3], sbs[5]};
    for (int i = 0; i < victim_log.size() && i < 4; i++)
      if (victim_log[i] != expect_order[i])
        tb_error($sformatf("victim %0d is superblock %0d, expected %0d", i, victim_log[i], expect_order[i]));
  end
  gc_quiet_check(0, fresh);
endtask

// Cost-benefit: old superblocks with more valid data beat young emptier ones
task automatic test_gc_cost_benefit();
  tb_cfg_t c = gc_cfg();
  int unsigned sbs[$];
  int targets[6] = '{280, 330, 250, 120, 150, 60};
  int filled;
  int fresh;
  c.part_policy = '{1, 0};
  gc_fast_flash();
  bring_up(c);
  filled = 6 * sb_capacity(0) + 200;
  fill_and_close(0, filled, 6, sbs);
  if (sbs.size() < 6) return;
  for (int i = 0; i < 6; i++) shape_count(0, int'(sbs[i]), 0, filled, targets[i]);
  wait_cycles(2000);
  tb_note($sformatf("model's first cost-benefit victim: %0d (write sequence %0d)", mdl_sbt_predict(0),
                    mdl_sbt_write_seq()));

  fresh = filled;
  while (fresh + 32 <= int'(hst.part_capacity[0]) && victim_log.size() < 4) begin
    hst.write(0, fresh, 32);
    fresh += 32;
    if (fresh % 512 == 0) gc_drain();
  end
  gc_drain();
  wait_gc_idle();
  gc_summary("gc_cost_benefit", 3);
  foreach (victim_log[i]) tb_note($sformatf("victim %0d: superblock %0d at cycle %0d", i, victim_log[i], victim_cycle[i]));
  gc_quiet_check(0, fresh);
endtask

// Prepare one victim with a few live units and start GC on it with GC programs held
task automatic gc_hold_setup(int live, output int victim, output int filled, ref int unsigned live_lbas[$]);
  int unsigned sbs[$];
  int fresh;
  longint unsigned start;
  filled = 6 * sb_capacity(0) + 200;
  victim = -1;
  fill_and_close(0, filled, 6, sbs);
  if (sbs.size() < 6) return;

  // one nearly empty superblock, the others well above it
  for (int i = 0; i < 6; i++) shape_count(0, int'(sbs[i]), 0, filled, i == 2 ? live : 300);
  victim = int'(sbs[2]);
  lbas_in_sb(0, victim, 0, filled, live_lbas);
  tb_note($sformatf("victim %0d keeps %0d live units", victim, live_lbas.size()));

  // trigger GC with new LBAs and wait until it has read every live unit
  hold_gc_programs = 1;
  fresh = filled;
  start = cycle;
  while (mdl_sbt_state(victim) != int'(SbVictim) && fresh + 32 <= int'(hst.part_capacity[0])) begin
    hst.write(0, fresh, 32);
    fresh += 32;
    wait_cycles(200);
  end
  while (gc_programs_held == 0 && cycle - start < 400_000) wait_cycles(100);
  if (mdl_sbt_state(victim) != int'(SbVictim)) tb_error($sformatf("superblock %0d never became a victim", victim));
  if (gc_programs_held == 0) tb_error("no GC program reached the die ports");
  tb_note($sformatf("GC holds %0d programs after reading %0d units", gc_programs_held, gc_read_units));
endtask

// A host overwrite between the GC read and the GC program wins
task automatic test_gc_host_overwrite();
  tb_cfg_t c = gc_cfg();
  int unsigned lbas[$];
  int victim;
  int filled;
  gc_fast_flash();
  bring_up(c);
  gc_hold_setup(24, victim, filled, lbas);
  if (victim < 0) return;

  // overwrite half of the live units while their copies wait at the die
  for (int i = 0; i < lbas.size(); i += 2) hst.write(0, lbas[i], 1);
  wait_cycles(30000);
  hold_gc_programs = 0;
  gc_drain();
  wait_gc_idle();
  gc_summary("gc_host_overwrite", 1);
  if (gc_program_units <= mdl_sbt_relocs())
    tb_error($sformatf("%0d GC units programmed and %0d committed: no relocation lost to the host", gc_program_units,
                       mdl_sbt_relocs()));
  for (int i = 0; i < lbas.size(); i++) hst.read(0, lbas[i], 1);
  gc_quiet_check(0, filled);
endtask

// A TRIM across units under relocation leaves them unmapped
task automatic test_gc_trim_reloc();
  tb_cfg_t c = gc_cfg();
  int unsigned lbas[$];
  int victim;
  int filled;
  gc_fast_flash();
  bring_up(c);
  gc_hold_setup(24, victim, filled, lbas);
  if (victim < 0) return;

  // trim a range that spans the first live units and their neighbours
  hst.trim(0, lbas[0] > 4 ? lbas[0] - 4 : 0, lbas[lbas.size() / 2] - lbas[0] + 8);
  wait_cycles(30000);
  hold_gc_programs = 0;
  gc_drain();
  wait_gc_idle();
  gc_summary("gc_trim_reloc", 1);
  for (int i = 0; i < lbas.size(); i++) hst.read(0, lbas[i], 1);
  gc_quiet_check(0, filled);
endtask

// A relocation held while its source superblock empties, then the superblock is reused
task automatic test_gc_r5_aba();
  tb_cfg_t c = gc_cfg();
  int unsigned lbas[$];
  int victim;
  int filled;
  int fresh;
  int erases_before;
  gc_fast_flash();
  bring_up(c);
  gc_hold_setup(8, victim, filled, lbas);
  if (victim < 0) return;

  // the host overwrites every live unit, so the victim's count reaches zero
  erases_before = int'(gc_erases);
  foreach (lbas[i]) hst.write(0, lbas[i], 1);
  wait_cycles(40000);
  if (mdl_sbt_state(victim) != int'(SbVictim))
    tb_error($sformatf("superblock %0d left VICTIM (state %0d) while a relocation from it was held", victim,
                       mdl_sbt_state(victim)));
  hold_gc_programs = 0;
  gc_drain();
  wait_gc_idle();

  // reuse the victim: new data until it is reopened, then the same LBAs again
  fresh = filled;
  while (mdl_sbt_state(victim) != int'(SbOpen) && fresh + 32 <= int'(hst.part_capacity[0])) begin
    hst.write(0, fresh, 32);
    fresh += 32;
    if (fresh % 256 == 0) gc_drain();
  end
  if (mdl_sbt_state(victim) != int'(SbOpen)) tb_error($sformatf("superblock %0d was not reopened", victim));
  foreach (lbas[i]) hst.write(0, lbas[i], 1);
  gc_drain();
  gc_summary("gc_r5_aba", 1);
  foreach (lbas[i]) hst.read(0, lbas[i], 1);
  gc_quiet_check(0, fresh);
endtask

// An uncorrectable page in a GC source: its units become LOST
task automatic test_gc_lost_case5();
  tb_cfg_t c = gc_cfg();
  int unsigned sbs[$];
  int unsigned lbas[$];
  int unsigned lost_lbas[$];
  int filled;
  int fresh;
  int victim;
  int erases;
  ppa_t bad;
  gc_fast_flash();
  bring_up(c);
  filled = 6 * sb_capacity(0) + 200;
  fill_and_close(0, filled, 6, sbs);
  if (sbs.size() < 6) return;
  for (int i = 0; i < 6; i++) shape_count(0, int'(sbs[i]), 0, filled, i == 1 ? 40 : 300);
  victim = int'(sbs[1]);

  // every unit of one plane page of the victim fails at every retry level
  lbas_in_sb(0, victim, 0, filled, lbas);
  begin
    int entry = mdl_map_entry(int'(hst.part_map_base[0]) + int'(lbas[0]));
    bad = ppa_t'(entry[29:0]);
  end
  forced_ecc[page_key(bad.ch, bad.die, bad.plane, bad.block, bad.page)] = 8;
  foreach (lbas[i]) begin
    int entry = mdl_map_entry(int'(hst.part_map_base[0]) + int'(lbas[i]));
    ppa_t p = ppa_t'(entry[29:0]);
    if (p.ch == bad.ch && p.die == bad.die && p.plane == bad.plane && p.page == bad.page) lost_lbas.push_back(lbas[i]);
  end
  tb_note($sformatf("victim %0d: %0d live units, %0d on the uncorrectable page", victim, lbas.size(), lost_lbas.size()));

  // collect the victim
  erases = mdl_sbt_erase_count(victim);
  fresh = filled;
  while (mdl_sbt_erase_count(victim) == erases && fresh + 32 <= int'(hst.part_capacity[0])) begin
    hst.write(0, fresh, 32);
    fresh += 32;
    if (fresh % 256 == 0) gc_drain();
  end
  gc_drain();
  wait_gc_idle();
  gc_summary("gc_lost_case5", 1);
  if (mdl_sbt_erase_count(victim) == erases) tb_error($sformatf("victim %0d was not erased", victim));
  forced_ecc.delete();

  // the lost units read MEDIA_ERROR until written or trimmed
  foreach (lost_lbas[i]) begin
    if (!mdl_is_lost(int'(hst.part_map_base[0]) + int'(lost_lbas[i])))
      tb_error($sformatf("lba %0d was on an uncorrectable GC source page but is not marked lost", lost_lbas[i]));
    hst.read(0, lost_lbas[i], 1, StMediaError);
  end
  gc_drain();
  if (lost_lbas.size() >= 2) begin
    hst.write(0, lost_lbas[0], 1);
    hst.trim(0, lost_lbas[1], 1);
    gc_drain();
    hst.read(0, lost_lbas[0], 1, StSuccess);
    hst.read(0, lost_lbas[1], 1, StSuccess);
    for (int i = 2; i < lost_lbas.size(); i++) hst.read(0, lost_lbas[i], 1, StMediaError);
    gc_drain();
  end
  check_superblocks(0, 1);
  check_map_dram();
endtask

// A superblock abandoned after a program failure is collected before any policy choice
task automatic test_gc_retiring_first();
  tb_cfg_t c = gc_cfg();
  int unsigned sbs[$];
  int filled;
  int fresh;
  int open_sb = -1;
  logic [31:0] state;
  gc_fast_flash();
  victim_strict = 1;
  bring_up(c);
  filled = 5 * sb_capacity(0) + 100;
  fill_and_close(0, filled, 5, sbs);
  for (int i = 0; i < sbs.size(); i++) shape_count(0, int'(sbs[i]), 0, filled, 20 + 10 * i);

  // fail a program into the open hot superblock
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++)
    if (mdl_sbt_state(sb) == int'(SbOpen)) open_sb = sb;
  if (open_sb < 0) begin
    tb_error("no OPEN superblock to fail a program in");
    return;
  end
  fail_program_block = open_sb;
  fresh = filled;
  while (fail_program_block >= 0 && fresh + 8 <= int'(hst.part_capacity[0])) begin
    hst.write(0, fresh, 8);
    fresh += 8;
    wait_cycles(500);
  end
  gc_drain();
  regs.wr(RegSbInfoSel, open_sb);
  regs.rd(RegSbInfoState, state);
  tb_note($sformatf("superblock %0d after its program failure: state %0d", open_sb, state[2:0]));
  if (state[2:0] != SbRetiring) begin
    tb_error($sformatf("superblock %0d is in state %0d after a program failure, expected RETIRING", open_sb, state[2:0]));
    return;
  end
  mdl_sbt_set_retiring(open_sb);

  // trigger GC: the RETIRING superblock goes first although others hold fewer units
  mdl_sbt_mark();
  while (victim_log.size() == 0 && fresh + 32 <= int'(hst.part_capacity[0])) begin
    hst.write(0, fresh, 32);
    fresh += 32;
    if (fresh % 256 == 0) gc_drain();
  end
  gc_drain();
  wait_gc_idle();
  gc_summary("gc_retiring_first", 1);
  if (victim_log.size() != 0 && victim_log[0] != open_sb)
    tb_error($sformatf("first victim %0d, expected the RETIRING superblock %0d", victim_log[0], open_sb));
  gc_quiet_check(0, fresh);
endtask

// Free-space wait: descriptor fetch to the die program that carries each 4 KiB write
longint unsigned wait_worst, wait_sum;
int unsigned wait_count;
int unsigned wait_over;
host_cmd wait_cmds[$];

function automatic longint unsigned program_cycle_of(int map_idx, longint unsigned after);
  if (!host_prog_cycle.exists(map_idx)) return 0;
  foreach (host_prog_cycle[map_idx][i]) if (host_prog_cycle[map_idx][i] >= after) return host_prog_cycle[map_idx][i];
  return 0;
endfunction

// Account the finished writes
function automatic void collect_waits();
  host_cmd left[$];
  foreach (wait_cmds[i]) begin
    host_cmd w = wait_cmds[i];
    int slot = int'(w.sq_slot);
    int index = int'(w.fetch_index);
    longint unsigned fetched, placed;
    if (!w.done) begin
      left.push_back(w);
      continue;
    end
    if (w.status != StSuccess || index >= desc_fetches[slot].size()) continue;
    fetched = desc_fetches[slot][index];
    placed = program_cycle_of(int'(w.map_idx), fetched);
    if (placed == 0) continue;
    wait_count++;
    wait_sum += placed - fetched;
    if (placed - fetched > wait_worst) wait_worst = placed - fetched;
    if (placed - fetched > 2000) wait_over++;
  end
  wait_cmds = left;
endfunction

task automatic random_4k_writes(int parts_used, int n, bit mix_hints);
  for (int i = 0; i < n; i++) begin
    int p = parts_used == 2 ? int'($urandom % 2) : 0;
    int lba = int'($urandom % hst.part_capacity[p]);
    bit busy = 0;
    host_cmd w;
    foreach (wait_cmds[k]) if (wait_cmds[k].part == p && wait_cmds[k].lba == lba) busy = 1;
    if (busy) continue;
    w = new();
    w.opcode = OpcWrite;
    w.part = p;
    w.lba = lba;
    w.units = 1;
    w.hint = mix_hints ? (1 + $urandom % 2) : HintDefault;
    w.fetch_index = desc_fetches[hst.sq_tail].size();
    hst.submit(w);
    wait_cmds.push_back(w);
  end
  collect_waits();
endtask

task automatic free_space_wait(string name, int parts_used, bit mix_hints, int victims_needed);
  tb_cfg_t c = gc_cfg(12);
  int round = 0;
  int victims_before;
  c.part_enable = '{1, parts_used == 2};
  c.part_policy = '{0, 1};
  gc_fast_flash();
  bring_up(c);

  // fill the whole capacity of each partition, hot and cold halves
  for (int p = 0; p < parts_used; p++) begin
    fill_range(p, 0, int'(hst.part_capacity[p]) / 2, mix_hints ? HintHot : HintDefault);
    fill_range(p, int'(hst.part_capacity[p]) / 2, int'(hst.part_capacity[p]) - int'(hst.part_capacity[p]) / 2,
               mix_hints ? HintCold : HintDefault);
  end
  gc_drain(4_000_000);
  tb_note($sformatf("%s: array full, %0d victims so far", name, victim_log.size()));

  // measure under random 4 KiB writes until enough victims have been collected
  wait_worst = 0;
  wait_sum = 0;
  wait_count = 0;
  wait_over = 0;
  record_host_programs = 1;
  victims_before = victim_log.size();
  while (victim_log.size() - victims_before < victims_needed && round < 200 && errors == 0) begin
    random_4k_writes(parts_used, 64, mix_hints);
    round++;
    if (round % 10 == 0)
      tb_note($sformatf("%s: round %0d, %0d victims, %0d writes measured, longest wait %0d cycles", name, round,
                        victim_log.size(), wait_count, wait_worst));
  end
  gc_drain(4_000_000);
  collect_waits();
  wait_gc_idle();
  record_host_programs = 0;
  gc_summary(name, victims_before + victims_needed);
  $display("MEASURE %s: longest descriptor-to-program time of a 4 KiB write under GC %0d cycles, mean %0.0f, %0d of %0d above 2,000 (target 2,000 cycles of free-space wait)",
           name, wait_worst, wait_count ? real'(wait_sum) / wait_count : 0.0, wait_over, wait_count);
  $display("MEASURE %s: the figure includes decode, program assembly and die time, so it bounds the free-space wait from above",
           name);
  if (wait_count == 0) tb_error("no write was measured");
  if (wait_worst > 2000) tb_error($sformatf("a 4 KiB write waited %0d cycles, above the 2,000-cycle target", wait_worst));
  check_superblocks(0, 1);
endtask

task automatic test_pacing_r8_wait();
  free_space_wait("pacing_r8_wait", 1, 0, 6);
endtask

task automatic test_streams_r4_wait();
  free_space_wait("streams_r4_wait", 2, 1, 8);
endtask

// Change GC_POLICY and OP_PCT across a disable and enable
task automatic gc_mode_change(tb_cfg_t c);
  logic [1:0] resp;
  logic [31:0] status;
  gc_drain();
  hst.flush();
  gc_drain();
  wait_gc_idle();
  regs.write(RegCtrl, 0, resp);
  for (int p = 0; p < 2; p++) begin
    c.part_policy[p] = !c.part_policy[p];
    c.part_op[p] = c.part_op[p] == 7 ? 12 : 7;
    regs.wr(RegPartCfg + PartStride * p, part_cfg_word(c, p));
  end
  regs.write(RegCtrl, 1 << CtrlEnable, resp);
  if (resp != 2'b00) tb_error("enable after the mode change refused");
  poll_status(StatusReady, 1, 5000, "enable after mode change");
  cfg = c;
  hst.reset_state();
  for (int p = 0; p < 2; p++) begin
    logic [31:0] value;
    regs.rd(RegPartCapacity + PartStride * p, value);
    hst.part_capacity[p] = value;
    if (value != capacity_of(c, p))
      tb_error($sformatf("PART_CAPACITY[%0d]=%0d after the mode change, expected %0d", p, value, capacity_of(c, p)));
    mdl_sbt_part(p, int'(c.part_enable[p]), c.part_first[p], c.part_last[p], int'(c.part_policy[p]));
  end
  tb_note($sformatf("mode change: partition 0 %s OP %0d, partition 1 %s OP %0d",
                    c.part_policy[0] ? "COST_BENEFIT" : "GREEDY", c.part_op[0],
                    c.part_policy[1] ? "COST_BENEFIT" : "GREEDY", c.part_op[1]));
endtask

// Random traffic over both whole partitions, GREEDY in one and COST_BENEFIT in the other
task automatic gc_random_run(string name, tb_cfg_t c, int rounds, int modes);
  c.part_enable = '{1, 1};
  c.part_policy = '{0, 1};
  gc_fast_flash();
  bring_up(c);
  for (int m = 0; m <= modes; m++) begin
    int window = int'(hst.part_capacity[0] < hst.part_capacity[1] ? hst.part_capacity[0] : hst.part_capacity[1]);
    for (int r = 0; r < rounds; r++) begin
      random_traffic(200, window, 16, 70, 20, 10);
      if (r % 5 == 4) begin
        gc_drain(2_000_000);
        wait_gc_idle();
        tb_note($sformatf("%s: mode %0d round %0d, %0d victims", name, m, r, victim_log.size()));
        check_superblocks(0, 1);
      end
    end
    gc_drain(2_000_000);
    gc_summary(name);
    check_map_dram();
    if (m < modes) gc_mode_change(cfg);
  end
  gc_quiet_check(0, 2048);
  gc_summary(name, 4 * (modes + 1));
endtask

task automatic test_gc_random();
  gc_random_run("gc_random", gc_cfg(8), 5, 1);
endtask

task automatic test_gc_random_long();
  tb_cfg_t c = small_cfg();
  c.gc_start = 2;
  c.gc_reserve = 1;
  c.part_first = '{0, 12};
  c.part_last = '{11, 23};
  c.meta_first = 32;
  c.meta_last = 63;
  gc_random_run("gc_random_long", c, 60, 3);
endtask

task automatic run_gc_test(string name, output bit found);
  found = 1;
  case (name)
    "gc_greedy_order": test_gc_greedy_order();
    "gc_cost_benefit": test_gc_cost_benefit();
    "gc_host_overwrite": test_gc_host_overwrite();
    "gc_trim_reloc": test_gc_trim_reloc();
    "gc_r5_aba": test_gc_r5_aba();
    "gc_lost_case5": test_gc_lost_case5();
    "gc_retiring_first": test_gc_retiring_first();
    "pacing_r8_wait": test_pacing_r8_wait();
    "streams_r4_wait": test_streams_r4_wait();
    "gc_random": test_gc_random();
    "gc_random_long": test_gc_random_long();
    default: found = 0;
  endcase
endtask
