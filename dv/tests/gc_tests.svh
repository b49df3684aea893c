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

// GC statistics registers, accumulated over clear-on-read reads since bring-up
localparam logic [11:0] RegStatGcVictim = 12'h21C;
localparam logic [11:0] RegStatGcReloc = 12'h220;
localparam logic [11:0] RegStatGcCasFail = 12'h224;
localparam logic [11:0] RegStatWaitMax = 12'h260;
localparam logic [11:0] RegStatLost = 12'h288;

longint unsigned gc_stat_victims, gc_stat_relocs, gc_stat_cas_fails;
int unsigned gc_stat_wait[2];
int unsigned gc_stat_wait_read[2];

task automatic gc_stats_clear();
  gc_stat_victims = 0;
  gc_stat_relocs = 0;
  gc_stat_cas_fails = 0;
  gc_stat_wait = '{0, 0};
  gc_stat_wait_read = '{0, 0};
  hst.write_life_max = '{0, 0};
endtask

// Read the clear-on-read GC counters and each partition's longest wait since the last read
task automatic gc_stats_read();
  logic [31:0] value;
  regs.rd(RegStatGcVictim, value);
  gc_stat_victims += value;
  regs.rd(RegStatGcReloc, value);
  gc_stat_relocs += value;
  regs.rd(RegStatGcCasFail, value);
  gc_stat_cas_fails += value;
  for (int p = 0; p < 2; p++) begin
    longint unsigned bound = hst.write_life_bound(p);
    regs.rd(RegStatWaitMax + 12'(4 * p), value);
    gc_stat_wait_read[p] = value;
    if (value > gc_stat_wait[p]) gc_stat_wait[p] = value;

    // a unit waits at the allocator only inside the life of its WRITE
    if (value > bound)
      tb_error($sformatf("STAT_WAIT_MAX[%0d]=%0d, longer than any WRITE of the partition was in flight (%0d cycles)", p,
                         value, bound));
    hst.write_life_max[p] = 0;
  end
endtask

// GC counters against the victims, relocations and LOST marks seen at the ports and in the journal
task automatic gc_stats_check(string name);
  logic [31:0] lost;
  longint unsigned relocs = longint'(mdl_sbt_relocs());
  longint unsigned low = gc_program_units > relocs ? gc_program_units - relocs : 0;
  longint unsigned high = gc_read_units > relocs + mdl_sbt_losts() ? gc_read_units - relocs - mdl_sbt_losts() : 0;
  gc_stats_read();
  regs.rd(RegStatLost, lost);
  tb_note($sformatf("%s: STAT_GC_VICTIM %0d, STAT_GC_RELOC %0d, STAT_GC_CAS_FAIL %0d, STAT_LOST %0d, STAT_WAIT_MAX %0d and %0d",
                    name, gc_stat_victims, gc_stat_relocs, gc_stat_cas_fails, lost, gc_stat_wait[0], gc_stat_wait[1]));
  if (gc_stat_victims != victim_log.size())
    tb_error($sformatf("STAT_GC_VICTIM total %0d, %0d victims seen at the die ports", gc_stat_victims, victim_log.size()));
  if (gc_stat_relocs != relocs)
    tb_error($sformatf("STAT_GC_RELOC total %0d, %0d RELOC records in the journal", gc_stat_relocs, relocs));
  if (lost[15:0] != 16'(mdl_sbt_losts()))
    tb_error($sformatf("STAT_LOST %0d, %0d LOST records in the journal", lost[15:0], mdl_sbt_losts()));

  // Placed copies that did not commit, up to every unit GC read that neither committed nor became LOST
  if (gc_stat_cas_fails < low || gc_stat_cas_fails > high)
    tb_error($sformatf("STAT_GC_CAS_FAIL total %0d outside %0d (GC units programmed, not committed) to %0d (read, not committed)",
                       gc_stat_cas_fails, low, high));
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

// Everything at a quiet point: window against the model, DRAM map, statistics, read-back
task automatic gc_quiet_check(int part, int units);
  gc_drain();
  hst.flush();
  gc_drain();
  wait_gc_idle();
  check_superblocks(0, 1);
  check_map_dram();
  gc_stats_check(test_name);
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
  port_check = 1;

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
  port_check = 1;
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

// Change protected GC registers on a quiet block: disable, write, enable again
task automatic gc_retune(int gc_start, int gc_reserve, int pad_timeout, int ckpt_rate = -1);
  logic [1:0] resp;
  gc_drain();

  // Stop polling the completion ring, whose zeroed entries match the phase after an odd number of wraps
  hst.running = 0;
  regs.write(RegCtrl, 0, resp);
  regs.wr(RegGcStart, gc_start);
  regs.wr(RegGcReserve, gc_reserve);
  regs.wr(RegPadTimeout, pad_timeout);
  if (ckpt_rate >= 0) regs.wr(RegCkptRate, ckpt_rate);
  tb_dram_fill64(CqBase, CqEntryBytes * RingEntries, 0);
  regs.write(RegCtrl, 1 << CtrlEnable, resp);
  if (resp != 2'b00) tb_error("enable after the GC register change refused");
  poll_status(StatusReady, 1, 5000, "enable after the GC register change");
  cfg.gc_start = gc_start;
  cfg.gc_reserve = gc_reserve;
  cfg.pad_timeout = pad_timeout;
  if (ckpt_rate >= 0) cfg.ckpt_rate = ckpt_rate;
  hst.reset_state();
  hst.running = 1;
  tb_note($sformatf("GC_START %0d, GC_RESERVE %0d, PAD_TIMEOUT %0d", gc_start, gc_reserve, pad_timeout));
endtask

function automatic int part_free_model(int part);
  int free = 0;
  for (int sb = cfg.part_first[part]; sb <= cfg.part_last[part]; sb++) if (mdl_sbt_state(sb) == int'(SbFree)) free++;
  return free;
endfunction

// Partition 0 of six superblocks, GC off (it would need a free count of zero)
function automatic tb_cfg_t collide_cfg();
  tb_cfg_t c = gc_cfg(6);
  c.gc_start = 0;
  c.gc_reserve = 1;
  return c;
endfunction

// Fill one superblock V with LBAs 0 to capacity-1 and the next one with `extra` units,
// then trim V down to its last `live` LBAs. GC is still off afterwards.
task automatic collide_setup(int live, int extra, output int victim, ref int unsigned live_lbas[$]);
  int unsigned lbas[$];
  int capacity = sb_capacity(0);
  victim = -1;
  live_lbas.delete();
  gc_stats_clear();
  port_check = 1;
  fill_range(0, 0, capacity + extra);
  gc_drain();
  hst.flush();
  gc_drain();
  begin
    int entry = mdl_map_entry(int'(hst.part_map_base[0]));
    victim = int'(entry[29:19]);
  end
  lbas_in_sb(0, victim, 0, capacity + extra, lbas);
  if (lbas.size() != capacity) begin
    tb_error($sformatf("superblock %0d holds %0d of the first %0d units, expected all of them", victim, lbas.size(),
                       capacity));
    victim = -1;
    return;
  end
  for (int i = capacity - live; i < capacity; i++) live_lbas.push_back(lbas[i]);
  trim_lbas(0, lbas, capacity - live);
  hst.flush();
  gc_drain();
  for (int t = 0; t < 100 && mdl_sbt_state(victim) != int'(SbClosed); t++) wait_cycles(1000);
  if (mdl_sbt_state(victim) != int'(SbClosed) || mdl_sbt_count(victim) != live) begin
    tb_error($sformatf("superblock %0d: state %0d count %0d after the trims, expected CLOSED with %0d units", victim,
                       mdl_sbt_state(victim), mdl_sbt_count(victim), live));
    victim = -1;
    return;
  end
  tb_note($sformatf("victim candidate %0d keeps LBAs %0d to %0d, %0d free superblocks", victim, live_lbas[0],
                    live_lbas[live-1], part_free_model(0)));
endtask

// Start GC, which can only pick V, and wait until the die ports have seen the GC read of every live unit
task automatic collide_start(int victim, int unsigned live_lbas[$], int pad_timeout, output bit reached);
  longint unsigned start;
  int pending;
  gc_retune(part_free_model(0), 1, pad_timeout);
  start = cycle;
  do begin
    wait_cycles(20);
    pending = 0;
    foreach (live_lbas[i]) begin
      int entry = mdl_map_entry(int'(hst.part_map_base[0]) + int'(live_lbas[i]));
      if (!port_gc_read_cycle.exists(entry[29:0])) pending++;
    end
  end while (pending != 0 && cycle - start < 200_000);
  reached = pending == 0;
  if (!reached) tb_error($sformatf("%0d live units of superblock %0d were not read by GC within 200,000 cycles", pending,
                                   victim));
  else tb_note($sformatf("GC read the %0d live units of superblock %0d", live_lbas.size(), victim));
endtask

// Units whose host command ended before the GC copy of the unit reached the die port
function automatic int collisions(int unsigned lbas[$], longint unsigned done[int unsigned], string what);
  int hits = 0;
  foreach (lbas[i]) begin
    int map_idx = int'(hst.part_map_base[0]) + int'(lbas[i]);
    if (!done.exists(lbas[i])) continue;
    if (!port_copy_cycle.exists(map_idx)) begin
      tb_note($sformatf("lba %0d: no GC copy was programmed (dropped at the map check)", lbas[i]));
    end else if (done[lbas[i]] < port_copy_cycle[map_idx]) begin
      hits++;
      tb_note($sformatf("lba %0d: %s completed at %0d, its GC copy reached the die port at %0d", lbas[i], what,
                        done[lbas[i]], port_copy_cycle[map_idx]));
      if (mdl_sbt_relocs_of(map_idx) != 0)
        tb_error($sformatf("lba %0d: the relocation committed after a %s that had completed", lbas[i], what));
    end else begin
      tb_note($sformatf("lba %0d: GC copy at %0d before the %s completed at %0d", lbas[i], port_copy_cycle[map_idx],
                        what, done[lbas[i]]));
    end
  end
  return hits;
endfunction

// Wait until the copies of the live units have been programmed or dropped
task automatic wait_copies(int unsigned lbas[$], int limit);
  longint unsigned start = cycle;
  int pending;
  do begin
    wait_cycles(100);
    pending = 0;
    foreach (lbas[i]) if (!port_copy_cycle.exists(int'(hst.part_map_base[0]) + int'(lbas[i]))) pending++;
  end while (pending != 0 && cycle - start < limit);
  tb_note($sformatf("%0d of %0d GC copies programmed after %0d cycles", lbas.size() - pending, lbas.size(),
                    cycle - start));
endtask

// Host writes of single units, each completion cycle kept per LBA
task automatic write_units(int unsigned lbas[$], ref longint unsigned done[int unsigned]);
  host_cmd cmds[$];
  foreach (lbas[i]) begin
    host_cmd w = new();
    w.opcode = OpcWrite;
    w.part = 0;
    w.lba = lbas[i];
    w.units = 1;
    hst.submit(w);
    cmds.push_back(w);
  end

  // fill the die program so that no host unit waits for PAD_TIMEOUT
  if (lbas.size() % 8 != 0) fill_range(0, 2000, 8 - lbas.size() % 8);
  gc_drain();
  foreach (cmds[i]) if (cmds[i].done) done[cmds[i].lba] = cmds[i].done_cycle;
endtask

// A host overwrite between the GC read and the GC program wins
task automatic test_gc_host_overwrite();
  tb_cfg_t c = collide_cfg();
  int unsigned live[$];
  int unsigned overwrite[$];
  longint unsigned done[int unsigned];
  int victim;
  bit reached;
  int hits;
  gc_fast_flash();
  bring_up(c);
  collide_setup(6, 8, victim, live);
  if (victim < 0) return;

  // the six copies fill no die program, so the GC program waits PAD_TIMEOUT after the reads
  collide_start(victim, live, 8000, reached);
  if (!reached) return;
  for (int i = 0; i < live.size(); i += 2) overwrite.push_back(live[i]);
  write_units(overwrite, done);
  wait_copies(live, 20_000);
  hst.flush();
  gc_drain();
  wait_gc_idle();
  hits = collisions(overwrite, done, "WRITE");
  gc_summary("gc_host_overwrite", 1);
  tb_note($sformatf("gc_host_overwrite: %0d of %0d overwrites completed between the GC read and the GC program", hits,
                    overwrite.size()));
  if (hits == 0) tb_error("no host overwrite fell between a GC read and its GC program");

  // the units left alone are relocated
  for (int i = 1; i < live.size(); i += 2)
    if (mdl_sbt_relocs_of(int'(hst.part_map_base[0]) + int'(live[i])) != 1)
      tb_error($sformatf("lba %0d: %0d relocations, expected one", live[i],
                         mdl_sbt_relocs_of(int'(hst.part_map_base[0]) + int'(live[i]))));
  if (!port_erase_cycle.exists(victim)) tb_error($sformatf("victim %0d was not erased", victim));
  foreach (live[i]) hst.read(0, live[i], 1);
  gc_quiet_check(0, 0);
  if (gc_stat_cas_fails < hits)
    tb_error($sformatf("STAT_GC_CAS_FAIL total %0d, below the %0d relocations that lost to the host", gc_stat_cas_fails,
                       hits));
endtask

// A TRIM across units under relocation leaves them unmapped
task automatic test_gc_trim_reloc();
  tb_cfg_t c = collide_cfg();
  int unsigned live[$];
  longint unsigned done[int unsigned];
  int victim;
  bit reached;
  int hits;
  int first;
  int units;
  host_cmd t;
  gc_fast_flash();
  bring_up(c);
  collide_setup(6, 8, victim, live);
  if (victim < 0) return;
  collide_start(victim, live, 8000, reached);
  if (!reached) return;

  // A TRIM right after the GC reads meets the map check, one a few thousand cycles
  // later meets the copies while they wait to be programmed
  first = int'(live[0]) - 4;
  units = int'(live[1]) - first + 1;
  t = new();
  t.opcode = OpcTrim;
  t.part = 0;
  t.lba = first;
  t.units = units;
  hst.submit(t);
  gc_drain();
  for (int i = 0; i < 2; i++) done[live[i]] = t.done_cycle;
  tb_note($sformatf("TRIM of LBAs %0d to %0d completed at %0d", first, first + units - 1, t.done_cycle));
  wait_cycles(3000);
  t = new();
  t.opcode = OpcTrim;
  t.part = 0;
  t.lba = live[2];
  t.units = 2;
  hst.submit(t);
  gc_drain();
  for (int i = 2; i < 4; i++) done[live[i]] = t.done_cycle;
  tb_note($sformatf("TRIM of LBAs %0d to %0d completed at %0d", live[2], live[3], t.done_cycle));
  wait_copies(live, 20_000);
  hst.flush();
  gc_drain();
  wait_gc_idle();
  hits = collisions(live, done, "TRIM");
  gc_summary("gc_trim_reloc", 1);
  if (hits == 0) tb_error("the TRIM did not complete between a GC read and the GC program of a unit in its range");
  for (int i = 4; i < live.size(); i++)
    if (mdl_sbt_relocs_of(int'(hst.part_map_base[0]) + int'(live[i])) != 1)
      tb_error($sformatf("lba %0d outside the TRIM was not relocated once", live[i]));

  // trimmed units read zeros, the others their data
  hst.read(0, first, int'(live[live.size()-1]) - first + 1);
  gc_drain();
  gc_quiet_check(0, 0);
  if (gc_stat_cas_fails < hits)
    tb_error($sformatf("STAT_GC_CAS_FAIL total %0d, below the %0d relocations that lost to the TRIM", gc_stat_cas_fails,
                       hits));
endtask

// Erase gate against a late relocation, then the emptied victim is reused by the host
// and the same LBAs land in it again, the first of them at its old PPA when the
// reopened victim has not passed that place yet
task automatic gc_reuse_victim(string name, int live_count);
  tb_cfg_t c = collide_cfg();
  int unsigned live[$];
  longint unsigned done[int unsigned];
  int unsigned old_ppa[$];
  int victim;
  bit reached;
  int zero_seq;
  int filler = 1000;
  int placed;
  int target;
  longint unsigned start;
  gc_fast_flash();
  bring_up(c);
  collide_setup(live_count, 8, victim, live);
  if (victim < 0) return;
  foreach (live[i]) begin
    int entry = mdl_map_entry(int'(hst.part_map_base[0]) + int'(live[i]));
    old_ppa.push_back(entry[29:0]);
  end
  collide_start(victim, live, 12000, reached);
  if (!reached) return;

  // TRIM then WRITE every live unit while its copy waits, and make the zero count durable
  foreach (live[i]) hst.trim(0, live[i], 1);
  write_units(live, done);
  hst.flush();
  gc_drain();
  zero_seq = mdl_sbt_zero_seq(victim);
  tb_note($sformatf("superblock %0d: count %0d after record %0d, durable pointer %0d, copies programmed %0d", victim,
                    mdl_sbt_count(victim), zero_seq, tb_jrnl_durable, port_copy_cycle.size()));
  if (mdl_sbt_count(victim) != 0) tb_error($sformatf("superblock %0d count %0d after the overwrites", victim,
                                                     mdl_sbt_count(victim)));
  else if (port_copy_cycle.size() != 0 || tb_jrnl_durable <= zero_seq)
    tb_error("the copies left before the count of the victim reached zero and became durable, so only the relocation could hold the erase");

  // the erase follows the answer of the program that holds the copies
  wait_copies(live, 25_000);
  start = cycle;
  while (!port_erase_cycle.exists(victim) && cycle - start < 100_000) wait_cycles(100);
  if (!port_erase_cycle.exists(victim)) begin
    tb_error($sformatf("superblock %0d not erased within 100,000 cycles of its copies", victim));
    return;
  end
  tb_note($sformatf("superblock %0d: copies answered at %0d, erase at %0d", victim,
                    port_copy_rsp_cycle.exists(victim) ? port_copy_rsp_cycle[victim] : 0, port_erase_cycle[victim]));
  foreach (live[i])
    if (mdl_sbt_relocs_of(int'(hst.part_map_base[0]) + int'(live[i])) != 0)
      tb_error($sformatf("lba %0d: a relocation committed over the host rewrite", live[i]));
  wait_gc_idle();

  // turn GC off, let the host take every free superblock, and write until units land in the victim
  gc_retune(0, 0, 512);
  while (port_count(port_placed, victim) == 0 && filler < 1000 + 6 * sb_capacity(0)) begin
    fill_range(0, 1000 + (filler - 1000) % 1024, 32);
    filler += 32;
    gc_drain();
  end
  if (mdl_sbt_state(victim) != int'(SbOpen) || mdl_sbt_owner(victim) != 0) begin
    tb_error($sformatf("superblock %0d was not reopened by the hot stream (state %0d owner %0d)", victim,
                       mdl_sbt_state(victim), mdl_sbt_owner(victim)));
    return;
  end
  wait_cycles(2 * cfg.pad_timeout);

  // units placed in the reopened victim so far, then fillers up to the old place of the first live unit
  placed = port_count(port_placed, victim);
  target = stripe_position(old_ppa[0]);
  tb_note($sformatf("superblock %0d reopened with %0d units placed, lba %0d was at position %0d", victim, placed, live[0],
                    target));
  // a host buffer holds 256 units, so the fillers go in commands of 256 at most
  for (int lba = 0; lba < target - placed; lba += 256)
    hst.write(0, lba, (target - placed - lba) < 256 ? (target - placed - lba) : 256);
  foreach (live[i]) hst.write(0, live[i], 1);
  fill_range(0, 2100, 8);
  gc_drain();
  begin
    int entry = mdl_map_entry(int'(hst.part_map_base[0]) + int'(live[0]));
    if (int'(entry[29:19]) != victim)
      tb_error($sformatf("lba %0d was written to superblock %0d, not to the reused victim %0d", live[0], entry[29:19],
                         victim));
    else if (entry[29:0] == old_ppa[0])
      tb_note($sformatf("lba %0d written again at its old PPA %h", live[0], old_ppa[0]));
    else
      tb_note($sformatf("lba %0d written again into superblock %0d at PPA %h, its old PPA was %h", live[0], victim,
                        entry[29:0], old_ppa[0]));
  end
  gc_summary(name, 1);
  foreach (live[i]) hst.read(0, live[i], 1);
  gc_drain();

  // The host has taken every free superblock, so GC cannot place a copy. Trim the
  // fillers so that empty victims come back without copies and GC can finish.
  hst.trim(0, 0, int'(live[0]));
  hst.trim(0, 1000, 1200);
  gc_retune(1, 1, 512);
  gc_quiet_check(0, 0);
endtask

// Position of a PPA in the write order of a superblock without bad members
function automatic int stripe_position(int unsigned ppa);
  ppa_t p = ppa_t'(ppa);
  int data_units = 4 * (cfg.channels * cfg.dies * cfg.planes - 1);
  int die_program = int'(p.die) * cfg.channels + int'(p.ch);
  return int'(p.page) * data_units + die_program * 4 * cfg.planes + int'(p.plane) * 4 + int'(p.unit);
endfunction

// ---------------------------------------------------------------------------
// Counterexamples of the protocol models, replayed at the ports
// ---------------------------------------------------------------------------

// Poll the window until the erase of a superblock shows, and note whether it was an
// empty victim while one gate condition still held it: the durable pointer not past
// zero_seq, or a host READ of it still at the die
task automatic watch_victim(int victim, int limit, int zero_seq, bit by_read, ref bit seen_held);
  longint unsigned start = cycle;
  while (!port_erase_cycle.exists(victim) && cycle - start < limit) begin
    logic [31:0] state, count;
    bit held = by_read ? port_count(port_reads_out, victim) != 0 : tb_jrnl_durable <= zero_seq;
    regs.wr(RegSbInfoSel, victim);
    regs.rd(RegSbInfoState, state);
    regs.rd(RegSbInfoCount, count);
    if (held && state[2:0] == SbVictim && count[19:0] == 0 && !seen_held) begin
      seen_held = 1;
      tb_note($sformatf("superblock %0d is a victim with count 0 while the erase gate must still wait", victim));
    end
    wait_cycles(200);
  end
endtask

// The erase waits for the durable pointer to pass the record that emptied the victim
task automatic test_model_erase_waits_durable();
  tb_cfg_t c = collide_cfg();
  int unsigned live[$];
  int victim;
  int zero_seq;
  bit seen_held = 0;
  c.ckpt_rate = 0;
  gc_fast_flash();
  bring_up(c);
  collide_setup(1, 8, victim, live);
  if (victim < 0) return;

  // trim A while journal units close only after a long PAD_TIMEOUT, then start GC
  gc_retune(0, 1, 40000);
  hst.trim(0, live[0], 1);
  gc_drain();
  wait_cycles(500);
  zero_seq = mdl_sbt_zero_seq(victim);
  tb_note($sformatf("superblock %0d emptied by record %0d, durable pointer %0d", victim, zero_seq, tb_jrnl_durable));
  gc_retune(part_free_model(0), 1, 40000);
  watch_victim(victim, 300_000, zero_seq, 0, seen_held);
  if (!seen_held) tb_error("the victim was never seen empty while its TRIM record was not durable");
  if (!port_erase_cycle.exists(victim)) begin
    tb_error($sformatf("superblock %0d was not erased", victim));
    return;
  end
  tb_note($sformatf("superblock %0d erased at %0d with the durable pointer at %0d (record %0d emptied it)", victim,
                    port_erase_cycle[victim], port_durable_at_erase[victim], zero_seq));
  if (port_durable_at_erase[victim] <= zero_seq) tb_error("the victim was erased before its zero count was durable");

  // the cut and mount of the model's case need mount, so only the TRIM is read back
  hst.read(0, live[0], 1);
  gc_summary("model_erase_waits_durable", 1);
  gc_quiet_check(0, 0);
endtask

// The erase waits for a host READ that looked the unit up before the count reached zero
task automatic test_model_erase_waits_reads();
  tb_cfg_t c = collide_cfg();
  int unsigned live[$];
  int victim;
  bit seen_held = 0;
  longint unsigned start;
  host_cmd r;
  host_cmd t;
  gc_fast_flash();
  bring_up(c);
  collide_setup(1, 8, victim, live);
  if (victim < 0) return;

  // GC starts once the host opens one more superblock
  gc_retune(part_free_model(0) - 1, 1, 512);

  // the die answers reads of the victim late, with the die free meanwhile
  delay_rsp_block = victim;
  delay_rsp_op = DieRead;
  delay_rsp_cycles = 200_000;
  r = new();
  r.opcode = OpcRead;
  r.part = 0;
  r.lba = live[0];
  r.units = 1;
  hst.submit(r);
  start = cycle;
  while (port_count(port_reads_out, victim) == 0 && cycle - start < 20_000) wait_cycles(10);
  if (port_count(port_reads_out, victim) == 0) begin
    tb_error("the READ of A never reached the die port");
    return;
  end

  // trim A, make it durable and open a superblock so that GC picks the empty victim
  t = new();
  t.opcode = OpcTrim;
  t.part = 0;
  t.lba = live[0];
  t.units = 1;
  hst.submit(t);
  hst.flush();
  fill_range(0, 1000, sb_capacity(0));
  start = cycle;
  while (hst.in_flight > 1 && cycle - start < 400_000) wait_cycles(100);
  tb_note($sformatf("TRIM done %0d, %0d commands in flight, superblock %0d count %0d", t.done, hst.in_flight, victim,
                    mdl_sbt_count(victim)));
  watch_victim(victim, 100_000, 0, 1, seen_held);
  if (!seen_held) tb_error("the victim was never seen empty while the READ of A was held");
  gc_drain(400_000);
  delay_rsp_block = -1;
  start = cycle;
  while (!port_erase_cycle.exists(victim) && cycle - start < 100_000) wait_cycles(100);
  if (!port_erase_cycle.exists(victim)) tb_error($sformatf("superblock %0d was not erased after the READ", victim));
  else tb_note($sformatf("READ answered at %0d, superblock %0d erased at %0d", port_read_rsp_cycle[victim], victim,
                         port_erase_cycle[victim]));
  hst.read(0, live[0], 1);
  gc_summary("model_erase_waits_reads", 1);

  // stop GC, which would go on copying full superblocks at this free count
  gc_retune(0, 1, 512);
  gc_quiet_check(0, 0);
endtask

// The erase waits for the late relocation, and the reused victim takes A again
task automatic test_model_erase_waits_relocation();
  gc_reuse_victim("model_erase_waits_relocation", 1);
endtask

// GC does not pick a full superblock whose last program has not been answered
task automatic test_model_victim_no_open_program();
  tb_cfg_t c = collide_cfg();
  int capacity;
  int victim;
  bit seen_gc = 0;
  longint unsigned start;
  gc_fast_flash();
  bring_up(c);
  gc_stats_clear();
  port_check = 1;
  capacity = sb_capacity(0);

  // every unit of S but the last die program, all trimmed again
  fill_range(0, 0, capacity - 4);
  gc_drain();
  begin
    int entry = mdl_map_entry(int'(hst.part_map_base[0]));
    victim = int'(entry[29:19]);
  end
  hst.trim(0, 0, capacity - 4);
  hst.flush();
  gc_drain();

  // GC runs from now on, with no CLOSED superblock to pick
  gc_retune(part_free_model(0), 1, 512);

  // A takes the last program of S, whose answer the die holds back
  delay_rsp_block = victim;
  delay_rsp_op = DieProgram;
  delay_rsp_cycles = 60_000;
  hst.write(0, 1000, 4);
  start = cycle;
  while (port_count(port_programs_out, victim) == 0 && cycle - start < 20_000) wait_cycles(10);

  // S must stay OPEN, and untouched by GC, for as long as the answer is held
  while (port_count(port_programs_out, victim) != 0 && cycle - start < 100_000) begin
    logic [31:0] state, free;
    regs.wr(RegSbInfoSel, victim);
    regs.rd(RegSbInfoState, state);
    regs.rd(RegPartFree, free);
    if (free <= cfg.gc_start && !seen_gc) begin
      seen_gc = 1;
      tb_note($sformatf("GC runs (PART_FREE %0d) while the last program of superblock %0d is held", free, victim));
    end
    if (state[2:0] != SbOpen)
      tb_error($sformatf("superblock %0d in state %0d while a program into it is outstanding", victim, state[2:0]));
    wait_cycles(1000);
  end
  if (!seen_gc) tb_error("GC never ran while the last program was held");
  delay_rsp_block = -1;
  gc_drain();
  hst.flush();
  gc_drain();
  start = cycle;
  while (!port_erase_cycle.exists(victim) && cycle - start < 200_000) wait_cycles(500);
  if (!port_erase_cycle.exists(victim)) tb_error($sformatf("superblock %0d was not collected after its program", victim));
  else if (port_erase_cycle[victim] < port_program_rsp_cycle[victim])
    tb_error($sformatf("superblock %0d erased before its last program was answered", victim));
  hst.read(0, 1000, 4);
  gc_summary("model_victim_no_open_program", 1);
  gc_retune(0, 1, 512);
  gc_quiet_check(0, 0);
endtask

task automatic test_gc_r5_aba();
  gc_reuse_victim("gc_r5_aba", 4);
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
  port_check = 1;
  filled = 6 * sb_capacity(0) + 200;
  fill_and_close(0, filled, 6, sbs);
  if (sbs.size() < 6) return;
  for (int i = 0; i < 6; i++) shape_count(0, int'(sbs[i]), 0, filled, i == 1 ? 40 : 300);
  victim = int'(sbs[1]);

  // The data of one page of the victim fails on two members of its row, so parity cannot
  // rebuild it, while the OOB alone still reads and GC can rebuild the OOB of each unit
  lbas_in_sb(0, victim, 0, filled, lbas);
  begin
    int entry = mdl_map_entry(int'(hst.part_map_base[0]) + int'(lbas[0]));
    bad = ppa_t'(entry[29:0]);
  end
  forced_ecc[page_key(bad.ch, bad.die, bad.plane, bad.block, bad.page)] = 8;
  forced_ecc[page_key(bad.ch ^ 1, bad.die, bad.plane, bad.block, bad.page)] = 8;
  forced_data_only[page_key(bad.ch, bad.die, bad.plane, bad.block, bad.page)] = 1;
  forced_data_only[page_key(bad.ch ^ 1, bad.die, bad.plane, bad.block, bad.page)] = 1;
  foreach (lbas[i]) begin
    int entry = mdl_map_entry(int'(hst.part_map_base[0]) + int'(lbas[i]));
    ppa_t p = ppa_t'(entry[29:0]);
    if (p.die == bad.die && p.plane == bad.plane && p.page == bad.page) lost_lbas.push_back(lbas[i]);
  end
  tb_note($sformatf("victim %0d: %0d live units, %0d on the two uncorrectable pages of its row", victim, lbas.size(),
                    lost_lbas.size()));
  if (lost_lbas.size() == 0) tb_error("no live unit on the uncorrectable pages");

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
  gc_stats_check("gc_lost_case5");
  if (mdl_sbt_losts() < lost_lbas.size())
    tb_error($sformatf("%0d LOST records for %0d units on the failed pages", mdl_sbt_losts(), lost_lbas.size()));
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
  port_check = 1;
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

task automatic random_4k_writes(int n, bit mix_hints);
  for (int i = 0; i < n; i++) begin
    int p = cfg.part_enable[1] ? int'($urandom % 2) : 0;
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

// Geometry for the free-space wait: many small superblocks, so that 7% OP is more
// than the free pool and the open superblocks take
function automatic tb_cfg_t wait_cfg(bit two_parts, int blocks);
  tb_cfg_t c = small_cfg();
  int data = blocks - blocks / 16;
  c.blocks = blocks;
  c.pages = 4;
  c.part_enable = '{1, two_parts};
  c.part_first = '{0, two_parts ? data / 2 : data};
  c.part_last = '{two_parts ? data / 2 - 1 : data - 1, data - 1};
  c.part_policy = '{0, 1};
  c.meta_first = data;
  c.meta_last = blocks - 1;
  c.gc_start = 2;
  c.gc_reserve = 1;
  c.pad_timeout = 4096;

  // one journal unit and seven checkpoint items make a whole metadata program
  c.ckpt_rate = 7;
  return c;
endfunction

// At 7% OP under uniform random 4 KiB writes with GC running, no host unit waits more
// than 2,000 cycles at the allocator. STAT_WAIT_MAX is read after every round.
task automatic free_space_wait(string name, tb_cfg_t c, bit mix_hints, int warm_victims, int victims_needed);
  int round = 0;
  int victims_start;
  int unsigned worst[2];
  longint unsigned cycles_start;
  gc_fast_flash();
  dram_ready_pct = 100;
  dram_valid_pct = 100;
  bring_up(c);
  gc_stats_clear();
  port_check = 1;

  // fill the whole capacity of each partition, hot and cold halves
  for (int p = 0; p < 2; p++) begin
    int half = int'(hst.part_capacity[p]) / 2;
    if (!c.part_enable[p]) continue;
    fill_range(p, 0, half, mix_hints ? HintHot : HintDefault);
    fill_range(p, half, int'(hst.part_capacity[p]) - half, mix_hints ? HintCold : HintDefault);
  end
  gc_drain(8_000_000);
  tb_note($sformatf("%s: partitions filled to their capacities of %0d and %0d units, %0d victims so far", name,
                    hst.part_capacity[0], hst.part_capacity[1], victim_log.size()));

  // random writes until GC has collected the warm-up victims after the fill
  while (victim_log.size() < warm_victims && round < 2000 && errors == 0) begin
    random_4k_writes(64, mix_hints);
    round++;
    if (round % 10 == 0)
      tb_note($sformatf("%s: warm-up round %0d, %0d victims", name, round, victim_log.size()));
  end

  // measure from a cleared STAT_WAIT_MAX over the next victims
  gc_stats_read();
  wait_worst = 0;
  wait_sum = 0;
  wait_count = 0;
  wait_over = 0;
  worst = '{0, 0};
  record_host_programs = 1;
  victims_start = victim_log.size();
  cycles_start = cycle;
  while (victim_log.size() - victims_start < victims_needed && round < 4000 && errors == 0) begin
    random_4k_writes(64, mix_hints);
    gc_stats_read();
    for (int p = 0; p < 2; p++) if (gc_stat_wait_read[p] > worst[p]) worst[p] = gc_stat_wait_read[p];
    round++;
    if (round % 10 == 0)
      tb_note($sformatf("%s: round %0d, %0d victims, STAT_WAIT_MAX so far %0d and %0d cycles", name, round,
                        victim_log.size(), worst[0], worst[1]));
  end
  gc_drain(4_000_000);
  collect_waits();
  gc_stats_read();
  for (int p = 0; p < 2; p++) if (gc_stat_wait_read[p] > worst[p]) worst[p] = gc_stat_wait_read[p];
  record_host_programs = 0;
  gc_summary(name, warm_victims + victims_needed);
  for (int p = 0; p < 2; p++)
    if (c.part_enable[p])
      $display("MEASURE %s: partition %0d longest free-space wait (STAT_WAIT_MAX) %0d cycles over %0d victims and %0d cycles of random 4 KiB writes at %0d%% OP (target 2,000 cycles)",
               name, p, worst[p], victim_log.size() - victims_start, cycle - cycles_start, c.part_op[p]);
  $display("MEASURE %s: 4 KiB write from descriptor fetch to its die program, longest %0d cycles, mean %0.0f, %0d of %0d above 2,000 (includes decode, assembly and PAD_TIMEOUT)",
           name, wait_worst, wait_count ? real'(wait_sum) / wait_count : 0.0, wait_over, wait_count);
  if (victim_log.size() - victims_start < victims_needed)
    tb_error($sformatf("%0d victims in the measurement, the test needs %0d", victim_log.size() - victims_start,
                       victims_needed));
  for (int p = 0; p < 2; p++)
    if (worst[p] > 2000)
      tb_error($sformatf("partition %0d: a host unit waited %0d cycles for free space, above the 2,000-cycle target", p,
                         worst[p]));
  wait_gc_idle();
  check_superblocks(0, 1);
  gc_stats_check(name);
endtask

task automatic test_pacing_r8_wait();
  free_space_wait("pacing_r8_wait", wait_cfg(0, 64), 0, 4, 6);
endtask

task automatic test_streams_r4_wait();
  free_space_wait("streams_r4_wait", wait_cfg(1, 128), 1, 4, 6);
endtask

task automatic test_pacing_r8_wait_long();
  free_space_wait("pacing_r8_wait_long", wait_cfg(0, 256), 0, 40, 60);
endtask

// Change GC_POLICY and OP_PCT across a disable and enable
task automatic gc_mode_change(tb_cfg_t c);
  logic [1:0] resp;
  logic [31:0] status;
  gc_drain();
  hst.flush();
  gc_drain();
  wait_gc_idle();
  hst.running = 0;
  regs.write(RegCtrl, 0, resp);
  for (int p = 0; p < 2; p++) begin
    c.part_policy[p] = !c.part_policy[p];
    c.part_op[p] = c.part_op[p] == 7 ? 12 : 7;
    regs.wr(RegPartCfg + PartStride * p, part_cfg_word(c, p));
  end
  tb_dram_fill64(CqBase, CqEntryBytes * RingEntries, 0);
  regs.write(RegCtrl, 1 << CtrlEnable, resp);
  if (resp != 2'b00) tb_error("enable after the mode change refused");
  poll_status(StatusReady, 1, 5000, "enable after mode change");
  cfg = c;
  hst.reset_state();
  hst.running = 1;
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
  port_check = 1;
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
    "pacing_r8_wait_long": test_pacing_r8_wait_long();
    "streams_r4_wait": test_streams_r4_wait();
    "gc_random": test_gc_random();
    "model_erase_waits_durable": test_model_erase_waits_durable();
    "model_erase_waits_reads": test_model_erase_waits_reads();
    "model_erase_waits_relocation": test_model_erase_waits_relocation();
    "model_victim_no_open_program": test_model_victim_no_open_program();
    "gc_random_long": test_gc_random_long();
    default: found = 0;
  endcase
endtask
