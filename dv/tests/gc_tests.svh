// Garbage collection tests

// Geometry figures of the space rules
function automatic int sb_units_of(tb_cfg_t c);
  return (c.channels * c.dies * c.planes - 1) * c.pages * 4;
endfunction

function automatic int min_gain_of(tb_cfg_t c);
  return c.channels * c.dies * c.planes * 4;
endfunction

// Space bound of a partition over the given data units: the spare must hold the
// open superblocks, GC_START free ones and MIN_GAIN on every other one
function automatic bit space_bound_units(tb_cfg_t c, int p, longint units);
  longint n = longint'(c.part_last[p] - c.part_first[p] + 1);
  longint whole = longint'(bound_whole_sbs(c));
  longint needed = whole * longint'(sb_units_of(c)) + (n - whole) * longint'(min_gain_of(c));
  return c.gc_start >= 2 && n > whole && units - longint'(capacity_of(c, p)) >= needed;
endfunction

// The check at ENABLE, over the nominal data units
function automatic bit space_bound_ok(tb_cfg_t c, int p);
  longint n = longint'(c.part_last[p] - c.part_first[p] + 1);
  return space_bound_units(c, p, n * sb_units_of(c));
endfunction

// Lowest OP_PCT that the bound accepts over the given data units, 100 when none does
function automatic int op_for_units(tb_cfg_t c, int p, longint units);
  for (int op = 0; op <= 99; op++) begin
    c.part_op[p] = op;
    if (space_bound_units(c, p, units)) return op;
  end
  return 100;
endfunction

function automatic int op_for_bound(tb_cfg_t c, int p);
  longint n = longint'(c.part_last[p] - c.part_first[p] + 1);
  return op_for_units(c, p, n * sb_units_of(c));
endfunction

// Raise the OP_PCT of every enabled partition that the bound would refuse
function automatic tb_cfg_t fit_op(tb_cfg_t c);
  for (int p = 0; p < 2; p++)
    if (c.part_enable[p] && !space_bound_ok(c, p)) c.part_op[p] = op_for_bound(c, p);
  return c;
endfunction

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
  c.meta_first = 2 * sbs > 32 ? 2 * sbs : 32;
  c.blocks = c.meta_first + 16 > 64 ? c.meta_first + 16 : 64;
  c.meta_last = c.blocks - 1;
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

// Write runs of the first units LBAs, one command per run of consecutive LBAs
task automatic write_lbas(int part, int unsigned lbas[$], int units);
  int i = 0;
  while (i < units) begin
    int run = 1;
    while (i + run < units && lbas[i + run] == lbas[i] + run && run < 32) run++;
    hst.write(part, lbas[i], run, HintDefault, StSuccess);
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
localparam logic [11:0] RegStatGcSetAside = 12'h22C;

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

// Fresh LBAs after the shaped range, then the fresh range written again, until
// every shaped superblock has been chosen. The space bound keeps the free count
// above GC_START after one pass over the capacity, so GC needs the second pass.
// With shuffle set the later passes take the 32-unit runs in random order, so
// the host superblocks lose units evenly instead of emptying one after the other.
task automatic write_until_chosen(int filled, int unsigned shaped[$], int limit_units, bit shuffle = 0);
  int unsigned runs[$];
  int next = 0;
  int written = 0;
  int chosen = 0;
  for (int lba = filled; lba + 32 <= int'(hst.part_capacity[0]); lba += 32) runs.push_back(lba);
  while (chosen < shaped.size() && written < limit_units && errors == 0) begin
    if (next == runs.size()) begin
      next = 0;
      if (shuffle) runs.shuffle();
    end
    hst.write(0, runs[next], 32);
    next++;
    written += 32;
    if (written % 512 == 0) gc_drain();
    chosen = 0;
    foreach (shaped[i]) if (shaped[i] inside {victim_log}) chosen++;
  end
  gc_drain();
  tb_note($sformatf("%0d fresh units written, %0d of %0d shaped superblocks chosen", written, chosen, shaped.size()));
endtask

// LBAs inside the partition's capacity that the model holds unmapped
function automatic void unmapped_lbas(int part, ref int unsigned lbas[$]);
  lbas.delete();
  for (int lba = 0; lba < int'(hst.part_capacity[part]); lba++) begin
    int entry = mdl_map_entry(int'(hst.part_map_base[part]) + lba);
    if (!entry[31]) lbas.push_back(lba);
  end
  lbas.shuffle();
endfunction

// Write one unit of the pool, in random order, and shuffle again after each pass
task automatic write_pool_unit(ref int unsigned pool[$], ref int next);
  if (next == pool.size()) begin
    next = 0;
    pool.shuffle();
  end
  hst.write(0, pool[next], 1);
  next++;
  if (next % 256 == 0) gc_drain();
endtask

// Greedy: buckets by count, insertion order inside a bucket, zero count first
task automatic test_gc_greedy_order();
  tb_cfg_t c = gc_cfg(24);
  int unsigned sbs[$];
  int unsigned shaped[$];
  int unsigned order[$];
  int targets[6] = '{200, 60, 300, 60, 0, 120};
  int filled;
  c.gc_reserve = 2;
  c = fit_op(c);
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

  // new LBAs only, so that no shaped count changes while GC picks
  shaped = '{sbs[4], sbs[1], sbs[3], sbs[5]};
  write_until_chosen(filled, shaped, 40 * sb_capacity(0), 1);
  wait_gc_idle();
  gc_summary("gc_greedy_order", 4);
  foreach (victim_log[i]) tb_note($sformatf("victim %0d: superblock %0d at cycle %0d", i, victim_log[i], victim_cycle[i]));

  // shaped superblocks in the order of the hand-worked example as well as the model's
  foreach (victim_log[i]) if (victim_log[i] inside {shaped} && !(victim_log[i] inside {order})) order.push_back(victim_log[i]);
  for (int i = 0; i < shaped.size(); i++)
    if (i >= order.size() || order[i] != shaped[i])
      tb_error($sformatf("shaped victim %0d is superblock %0d, expected %0d", i, i < order.size() ? int'(order[i]) : -1,
                         shaped[i]));
  gc_quiet_check(0, int'(hst.part_capacity[0]));
endtask

// Cost-benefit: old superblocks with more valid data beat young emptier ones
task automatic test_gc_cost_benefit();
  tb_cfg_t c = gc_cfg(24);
  int unsigned sbs[$];
  int unsigned shaped[$];
  int targets[6] = '{280, 330, 250, 120, 150, 60};
  int filled;
  c.gc_reserve = 2;
  c = fit_op(c);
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
  shaped = '{sbs[5], sbs[3], sbs[4]};
  write_until_chosen(filled, shaped, 40 * sb_capacity(0));
  wait_gc_idle();
  gc_summary("gc_cost_benefit", 3);
  foreach (victim_log[i]) tb_note($sformatf("victim %0d: superblock %0d at cycle %0d", i, victim_log[i], victim_cycle[i]));
  gc_quiet_check(0, int'(hst.part_capacity[0]));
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

// Partition 0 of six usable superblocks, where GC stays off while more than two
// are free. Eight more superblocks of the partition are BAD from the format, so
// that the space bound accepts a GC_START of up to five on re-enable while the
// pool holds six superblocks.
function automatic tb_cfg_t collide_cfg();
  tb_cfg_t c = gc_cfg(14);
  for (int sb = 6; sb < 14; sb++)
    for (int m = 1; m < 8; m++) factory_bad[block_key(m / 4, (m / 2) % 2, m % 2, sb)] = 1;
  c.gc_start = 5;
  c.gc_reserve = 1;
  c.part_op[0] = op_for_bound(c, 0);
  c.gc_start = 2;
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
  int span;
  int tail;
  int placed;
  int target;
  longint unsigned start;
  gc_fast_flash();
  bring_up(c);

  // Keep the fillers and the closing die program inside the partition
  span = (int'(capacity_of(cfg, 0)) - 1000 - 8) / 32 * 32;
  if (span > 1024) span = 1024;
  tail = 1000 + span;
  if (span < 2 * 32) begin
    tb_error($sformatf("capacity %0d leaves %0d units for the fillers above LBA 1000", capacity_of(cfg, 0), span));
    return;
  end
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

  // Empty every host superblock and write trimmed fillers until units land in the
  // victim. The victim is last in the free list, so the host reaches it only after
  // GC at two free superblocks has reclaimed the emptied fillers, which needs no
  // copies and leaves the free superblocks to the hot stream.
  hst.trim(0, sb_capacity(0), 8);
  foreach (live[i]) hst.trim(0, live[i], 1);
  gc_retune(2, 2, 512);
  while (port_count(port_placed, victim) == 0 && filler < 1000 + 6 * sb_capacity(0)) begin
    fill_range(0, 1000 + (filler - 1000) % span, 32);
    gc_drain();
    hst.trim(0, 1000 + (filler - 1000) % span, 32);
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
  fill_range(0, tail, 8);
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

  // Trim the fillers so that empty victims come back without copies and GC can finish
  hst.trim(0, 0, int'(live[0]));
  hst.trim(0, 1000, tail + 8 - 1000);
  gc_retune(2, 1, 512);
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
// zero_seq, or a host READ of it still at the die. The poll runs while GC works on
// purpose and compares nothing with PART_FREE.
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
  gc_retune(2, 1, 40000);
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
  gc_retune(2, 1, 512);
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

  // S must stay OPEN, and untouched by GC, for as long as the answer is held. The
  // window is read while GC runs on purpose, since GC must not take S meanwhile.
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
  gc_retune(2, 1, 512);
  gc_quiet_check(0, 0);
endtask

task automatic test_gc_r5_aba();
  gc_reuse_victim("gc_r5_aba", 4);
endtask

// An uncorrectable page in a GC source: its units become LOST
task automatic test_gc_lost_case5();
  tb_cfg_t c = gc_cfg(14);
  int unsigned sbs[$];
  int unsigned lbas[$];
  int unsigned lost_lbas[$];
  int unsigned pool[$];
  int filled;
  int next = 0;
  int written = 0;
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

  // Collect the victim. The space bound leaves so much room that fresh LBAs
  // alone never bring the free count to GC_START, so the trimmed LBAs are
  // written back as well, over and over, in random order.
  erases = mdl_sbt_erase_count(victim);
  unmapped_lbas(0, pool);
  tb_note($sformatf("gc_lost_case5: %0d unmapped LBAs in the write pool", pool.size()));
  while (mdl_sbt_erase_count(victim) == erases && written < 20 * sb_capacity(0) && errors == 0) begin
    write_pool_unit(pool, next);
    written++;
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
  wait_gc_idle();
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
  int unsigned pool[$];
  int filled;
  int fresh;
  int next = 0;
  int written = 0;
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

  // Fresh LBAs leave PART_FREE above GC_START, so GC cannot have taken the superblock yet
  regs.wr(RegSbInfoSel, open_sb);
  regs.rd(RegSbInfoState, state);
  tb_note($sformatf("superblock %0d after its program failure: state %0d", open_sb, state[2:0]));
  if (state[2:0] != SbRetiring) begin
    tb_error($sformatf("superblock %0d is in state %0d after a program failure, expected RETIRING", open_sb, state[2:0]));
    return;
  end
  mdl_sbt_set_retiring(open_sb);

  // Trigger GC with the unmapped LBAs written back in random order, because
  // fresh LBAs alone leave the free count above GC_START. The RETIRING
  // superblock goes first although others hold fewer units.
  mdl_sbt_mark();
  unmapped_lbas(0, pool);
  tb_note($sformatf("gc_retiring_first: %0d unmapped LBAs in the write pool", pool.size()));
  while (victim_log.size() == 0 && written < 20 * sb_capacity(0) && errors == 0) begin
    write_pool_unit(pool, next);
    written++;
  end
  gc_drain();
  wait_gc_idle();
  gc_summary("gc_retiring_first", 1);
  if (victim_log.size() != 0 && victim_log[0] != open_sb)
    tb_error($sformatf("first victim %0d, expected the RETIRING superblock %0d", victim_log[0], open_sb));
  gc_quiet_check(0, int'(hst.part_capacity[0]));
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

// Geometry for the short free-space wait runs: 60 superblocks of 16 pages per
// partition, at the lowest OP_PCT the space bound accepts (18), because 7% needs
// far larger partitions. A sixteenth of the blocks, and at least the five
// that FORMAT asks for, go to the metadata range.
function automatic tb_cfg_t wait_cfg(bit two_parts, int blocks);
  tb_cfg_t c = small_cfg();
  int data = blocks - (blocks / 16 < 5 ? 5 : blocks / 16);
  c.blocks = blocks;
  c.pages = 16;
  c.part_enable = '{1, two_parts};
  c.part_first = '{0, two_parts ? data / 2 : data};
  c.part_last = '{two_parts ? data / 2 - 1 : data - 1, data - 1};
  c.part_policy = '{0, 1};
  c.part_op = '{0, 0};
  c.meta_first = data;
  c.meta_last = blocks - 1;
  c.gc_start = 4;
  c.gc_reserve = 2;
  c.pad_timeout = 4096;

  // one journal unit and seven checkpoint items make a whole metadata program
  c.ckpt_rate = 7;
  return fit_op(c);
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
  free_space_wait("pacing_r8_wait", wait_cfg(0, 65), 0, 4, 6);
endtask

task automatic test_streams_r4_wait();
  free_space_wait("streams_r4_wait", wait_cfg(1, 128), 1, 4, 6);
endtask

// Die times of the full array, 32 dies. A program of two 16 KiB plane pages at
// 50 MB/s per die takes 41,984 cycles, so 32 dies program one unit per 164
// cycles. Read (60 us) and erase (3 ms) are typical TLC times, not requirements.
localparam int unsigned FullDies = 32;
localparam int unsigned FullProgCycles = 41_984;
localparam int unsigned FullReadCycles = 3_840;
localparam int unsigned FullEraseCycles = 192_000;

// Scale the die times so that the dies of the test together program one unit per
// 164 cycles: every time is multiplied by dies / 32
function automatic void scaled_die_times(tb_cfg_t c);
  int unsigned dies = c.channels * c.dies;
  t_prog = FullProgCycles * dies / FullDies;
  t_read = FullReadCycles * dies / FullDies;
  t_erase = FullEraseCycles * dies / FullDies;
  tb_note($sformatf("die times scaled by %0d/%0d: program %0d, read %0d, erase %0d cycles; %0d dies program one unit per %0d cycles",
                    dies, FullDies, t_prog, t_read, t_erase, dies,
                    t_prog / (dies * c.planes * 4)));
endfunction

// Smallest partition at 7% OP whose four open superblocks and GC_START pool
// take at most a quarter of the spare: 400 superblocks of 25 pages over two
// single-die channels. Note that the fill runs at about 179 cycles a unit here,
// a little slower than 164, because the parity master reads every data unit.
function automatic tb_cfg_t long_wait_cfg();
  tb_cfg_t c = small_cfg();
  int sbs = 400;
  void'($value$plusargs("SBS=%d", sbs));
  c.channels = 2;
  c.dies = 1;
  c.pages = 25;
  void'($value$plusargs("PAGES=%d", c.pages));
  c.blocks = sbs + 16;
  c.part_enable = '{1, 0};
  c.part_first = '{0, 0};
  c.part_last = '{sbs - 1, sbs - 1};
  c.part_op = '{7, 7};
  c.keep_op = 1;
  c.part_policy = '{0, 0};
  c.meta_first = sbs;
  c.meta_last = sbs + 15;
  c.gc_start = 3;
  c.gc_reserve = 2;
  c.pad_timeout = 4096;
  c.ckpt_rate = 7;
  return c;
endfunction

// Steady-state free-space wait at the array's bandwidth: fill and write the
// partition over with fast dies, then measure with scaled die times, under
// GREEDY and then COST_BENEFIT
task automatic test_pacing_r8_wait_long();
  tb_cfg_t c = long_wait_cfg();
  longint spare;
  longint reserve_units;
  int write_overs = 2;
  int later_write_overs = 1;
  int victims_needed = 30;
  int fast_prog = 200;
  void'($value$plusargs("WRITE_OVERS=%d", write_overs));
  void'($value$plusargs("LATER_WRITE_OVERS=%d", later_write_overs));
  void'($value$plusargs("VICTIMS=%d", victims_needed));
  void'($value$plusargs("FAST_PROG=%d", fast_prog));
  spare = longint'(c.part_last[0] - c.part_first[0] + 1) * sb_units_of(c) - longint'(capacity_of(c, 0));
  reserve_units = longint'(bound_whole_sbs(c)) * sb_units_of(c);
  tb_note($sformatf("pacing_r8_wait_long: %0d superblocks of %0d units, spare %0d units at 7%%, open superblocks and GC_START pool %0d units (%0.1f%% of the spare)",
                    c.part_last[0] - c.part_first[0] + 1, sb_units_of(c), spare, reserve_units,
                    100.0 * real'(reserve_units) / real'(spare)));
  if (!space_bound_ok(c, 0)) tb_error("the space bound refuses 7% OP at this size");
  if (4 * reserve_units > spare) tb_error("open superblocks and the GC_START pool take more than a quarter of the spare");
  t_prog = fast_prog;
  t_read = fast_prog / 4;
  t_erase = fast_prog * 3 / 2;
  dram_ready_pct = 100;
  dram_valid_pct = 100;
  bring_up(c);
  gc_stats_clear();
  port_check = 1;

  // The COST_BENEFIT pass starts from the written-over GREEDY state, so it
  // needs fewer write-overs of its own to reach its steady state
  for (int policy = 0; policy < 2 && errors == 0; policy++) begin
    if (policy == 1) begin
      tb_cfg_t next = cfg;
      t_prog = fast_prog;
      t_read = fast_prog / 4;
      t_erase = fast_prog * 3 / 2;
      next.part_policy[0] = 1;
      gc_mode_change_to(next);
    end
    steady_wait(policy ? "pacing_r8_wait_long COST_BENEFIT" : "pacing_r8_wait_long GREEDY", policy == 0,
                policy ? later_write_overs : write_overs, victims_needed);
  end
  gc_summary("pacing_r8_wait_long", 2 * victims_needed);
  wait_gc_idle(50_000, 20_000_000);
  check_superblocks(0, 1);
  gc_stats_check("pacing_r8_wait_long");
endtask

// Fill (first pass only), write the partition over with fast dies, then measure
// STAT_WAIT_MAX over victims_needed victims with scaled die times
task automatic steady_wait(string name, bit fill, int write_overs, int victims_needed);
  longint unsigned written = 0;
  longint unsigned capacity = hst.part_capacity[0];
  longint unsigned cycles_start;
  longint victim_units = 0;
  longint victim_capacity = 0;
  int victims_start;
  int round = 0;
  int unsigned worst = 0;
  if (fill) begin
    for (int first = 0; first < int'(capacity); first += 8192) begin
      fill_range(0, first, int'(capacity) - first < 8192 ? int'(capacity) - first : 8192);
      tb_note($sformatf("%s: %0d of %0d units of the fill submitted", name,
                        first + 8192 < int'(capacity) ? first + 8192 : int'(capacity), capacity));
    end
    gc_drain(20_000_000);
    tb_note($sformatf("%s: filled %0d units, %0d victims", name, capacity, victim_log.size()));
  end

  // Write the partition over with uniform random 4 KiB writes
  while (written < longint'(write_overs) * capacity && errors == 0) begin
    random_4k_writes(256, 0);
    written += 256;
    if (written % (256 * 64) == 0) begin
      read_free(0, free_now[0]);
      tb_note($sformatf("%s: %0d of %0d units written over, %0d victims, PART_FREE %0d", name, written,
                        longint'(write_overs) * capacity, victim_log.size(), free_now[0]));
    end
  end
  gc_drain(20_000_000);
  collect_waits();

  // Measure at the array's bandwidth from a cleared STAT_WAIT_MAX
  scaled_die_times(cfg);
  gc_stats_read();
  victims_start = victim_log.size();
  cycles_start = cycle;
  while (victim_log.size() - victims_start < victims_needed && errors == 0) begin
    random_4k_writes(64, 0);
    gc_stats_read();
    if (gc_stat_wait_read[0] > worst) worst = gc_stat_wait_read[0];
    round++;
    if (round % 20 == 0)
      tb_note($sformatf("%s: round %0d, %0d of %0d victims, STAT_WAIT_MAX so far %0d cycles", name, round,
                        victim_log.size() - victims_start, victims_needed, worst));
  end
  gc_drain(20_000_000);
  collect_waits();
  gc_stats_read();
  if (gc_stat_wait_read[0] > worst) worst = gc_stat_wait_read[0];
  for (int i = victims_start; i < victim_log.size(); i++) begin
    victim_units += mdl_sbt_victim_count(int'(victim_log[i]));
    victim_capacity += mdl_sbt_capacity(int'(victim_log[i]));
  end
  $display("MEASURE %s: longest free-space wait (STAT_WAIT_MAX) %0d cycles over %0d victims and %0d cycles of uniform random 4 KiB writes at 7%% OP, %0d superblocks, after %0d write-overs (target 2,000 cycles)",
           name, worst, victim_log.size() - victims_start, cycle - cycles_start,
           cfg.part_last[0] - cfg.part_first[0] + 1, write_overs);
  $display("MEASURE %s: victims held %0.1f%% valid units when chosen, die times program %0d read %0d erase %0d cycles",
           name, victim_capacity ? 100.0 * real'(victim_units) / real'(victim_capacity) : 0.0, t_prog, t_read, t_erase);
  if (victim_log.size() - victims_start < victims_needed)
    tb_error($sformatf("%s: %0d victims in the measurement, the test needs %0d", name, victim_log.size() - victims_start,
                       victims_needed));
  if (worst > 2000) tb_error($sformatf("%s: a host unit waited %0d cycles for free space, above 2,000", name, worst));
endtask

// Trim every CLOSED superblock above the target count down to it. The trimmed
// LBAs go to the pool, which the host writes back once each, so the host and
// GC superblocks close full and only the shaped ones are candidates for GC.
task automatic shape_to_count(int capacity, int target, ref int unsigned pool[$]);
  int unsigned sbs[$];
  closed_sbs(0, sbs);
  foreach (sbs[i]) begin
    int unsigned lbas[$];
    int unsigned picked[$];
    lbas_in_sb(0, int'(sbs[i]), 0, capacity, lbas);
    if (lbas.size() <= target) continue;
    lbas.shuffle();
    for (int k = 0; k + target < lbas.size(); k++) picked.push_back(lbas[k]);
    picked.sort();
    trim_lbas(0, picked, picked.size());
    foreach (picked[k]) pool.push_back(picked[k]);
  end
  gc_drain();
  pool.shuffle();
endtask

// Write the pool back once, in its shuffled order, and shape again
task automatic write_pool(int capacity, int target, ref int unsigned pool[$]);
  int unsigned batch[$] = pool;
  pool.delete();
  foreach (batch[i]) begin
    if (errors != 0) break;
    hst.write(0, batch[i], 1, HintDefault, StSuccess);
  end
  gc_drain(4_000_000);
  shape_to_count(capacity, target, pool);
endtask

// GC copying victims of the steady-state density keeps 32 dies with full die times
// programming one unit per 164 cycles, host and GC units together. The space
// bound needs OP_PCT 60 at 14 superblocks of 32 dies, and GC starts only when
// the live data fills every superblock but the GC_START free ones and the open
// one, so the victims hold capacity / (superblocks - GC_START) units, 56%.
task automatic test_gc_copy_rate_32();
  tb_cfg_t c = wide_cfg();
  int capacity;
  int target;
  int density = 0;
  int victims_needed = 3;
  int unsigned pool[$];
  int victims_start;
  int rounds = 0;
  longint unsigned cycles_start;
  longint unsigned host_start;
  longint unsigned gc_start_units;
  longint unsigned busy_start;
  longint unsigned programs_start;
  longint unsigned reads_start;
  longint unsigned erases_start;
  longint unsigned units;
  longint unsigned busy;
  longint unsigned window;
  longint victim_units = 0;
  longint victim_capacity = 0;
  real per_unit;
  real program_share;
  void'($value$plusargs("DENSITY=%d", density));
  void'($value$plusargs("VICTIMS=%d", victims_needed));

  // The disabled partition repeats the range of partition 0, because the
  // testbench takes every block of a partition range for a data block
  c.part_enable = '{1, 0};
  c.part_first = '{0, 0};
  c.part_last = '{13, 13};
  c.blocks = 19;
  c.meta_first = 14;
  c.meta_last = 18;
  c.gc_start = 4;
  c.gc_reserve = 2;
  c.bucket_shift = 8;
  c.part_op = '{0, 0};
  c = fit_op(c);

  // Host units of 4 KiB writes on 64 tags arrive about every 600 cycles at full
  // die times, so wait well past eight of them before a host program is padded
  c.pad_timeout = 16384;
  void'($value$plusargs("PAD_TIMEOUT=%d", c.pad_timeout));
  gc_fast_flash();
  dram_ready_pct = 100;
  dram_valid_pct = 100;
  bring_up(c);
  gc_stats_clear();
  port_check = 1;
  capacity = int'(hst.part_capacity[0]);
  target = capacity / (c.part_last[0] - c.part_first[0] + 1 - c.gc_start);
  if (density != 0) target = sb_units_of(c) * density / 100;
  density = 100 * target / sb_units_of(c);
  fill_range(0, 0, capacity);
  gc_drain(4_000_000);
  hst.flush();
  gc_drain();

  // Shape and write back with fast dies until GC takes its first victim
  shape_to_count(capacity, target, pool);
  tb_note($sformatf("gc_copy_rate_32: CLOSED superblocks trimmed to %0d of %0d units (%0d%%), %0d LBAs in the pool, OP_PCT %0d, capacity %0d",
                    target, sb_units_of(c), density, pool.size(), c.part_op[0], capacity));
  while (victim_log.size() == 0 && rounds < 40 && errors == 0) begin
    if (pool.size() == 0) begin
      tb_error("gc_copy_rate_32: no LBA left to write back before GC started");
      break;
    end
    write_pool(capacity, target, pool);
    rounds++;
    read_free(0, free_now[0]);
    tb_note($sformatf("gc_copy_rate_32: pool round %0d, PART_FREE %0d, %0d victims, %0d LBAs in the pool", rounds,
                      free_now[0], victim_log.size(), pool.size()));
  end
  if (victim_log.size() == 0) tb_error("gc_copy_rate_32: GC chose no victim while the pool was written back");

  // Measure with full die times over the next victims
  t_prog = FullProgCycles;
  t_read = FullReadCycles;
  t_erase = FullEraseCycles;
  victims_start = victim_log.size();
  cycles_start = cycle;
  host_start = stat_program_units_host;
  gc_start_units = gc_program_units;
  programs_start = stat_programs;
  reads_start = stat_reads;
  erases_start = stat_erases;
  busy_start = 0;
  for (int d = 0; d < MaxDies; d++) busy_start += stat_die_busy[d];
  while (victim_log.size() - victims_start < victims_needed && errors == 0) begin
    int unsigned batch[$];
    if (pool.size() == 0) shape_to_count(capacity, target, pool);

    // Wait for the GC stream to close a superblock when nothing is left to shape
    if (pool.size() == 0) wait_cycles(20_000);
    for (int i = 0; i < 256 && pool.size() != 0; i++) batch.push_back(pool.pop_front());
    foreach (batch[i]) hst.write(0, batch[i], 1, HintDefault, StSuccess);
    tb_note($sformatf("gc_copy_rate_32: %0d cycles measured, %0d of %0d victims, %0d host and %0d GC units programmed",
                      cycle - cycles_start, victim_log.size() - victims_start, victims_needed,
                      stat_program_units_host - host_start, gc_program_units - gc_start_units));
  end
  window = cycle - cycles_start;
  units = (stat_program_units_host - host_start) + (gc_program_units - gc_start_units);
  busy = 0;
  for (int d = 0; d < MaxDies; d++) busy += stat_die_busy[d];
  busy -= busy_start;
  per_unit = units ? real'(window) / real'(units) : 0.0;
  program_share = busy ? 100.0 * real'((stat_programs - programs_start) * FullProgCycles) / real'(busy) : 0.0;
  for (int i = victims_start; i < victim_log.size(); i++) begin
    victim_units += mdl_sbt_victim_count(int'(victim_log[i]));
    victim_capacity += mdl_sbt_capacity(int'(victim_log[i]));
  end
  $display("MEASURE gc_copy_rate_32: %0d units programmed (%0d host, %0d GC) in %0d cycles while GC chose %0d victims holding %0.1f%% valid units, one unit per %0.1f cycles (target 164), die utilization %0.1f%%",
           units, stat_program_units_host - host_start, gc_program_units - gc_start_units, window,
           victim_log.size() - victims_start, victim_capacity ? 100.0 * real'(victim_units) / real'(victim_capacity) : 0.0,
           per_unit, 100.0 * real'(busy) / real'(FullDies * window));
  $display("MEASURE gc_copy_rate_32: %0d programs, %0d reads and %0d erases on the dies, programs %0.1f%% of the busy die time",
           stat_programs - programs_start, stat_reads - reads_start, stat_erases - erases_start, program_share);
  if (units == 0 || per_unit > 164.0)
    tb_error($sformatf("the array programmed one unit per %0.1f cycles while GC ran, the target is 164", per_unit));
  gc_drain(20_000_000);
  gc_summary("gc_copy_rate_32", victims_needed);
  wait_gc_idle();
  check_superblocks(0, 1);
endtask

// Change GC_POLICY and OP_PCT across a disable and enable. OP_PCT moves between
// the lowest value the space bound accepts and five above it.
task automatic gc_mode_change(tb_cfg_t c);
  for (int p = 0; p < 2; p++) begin
    int low = op_for_bound(c, p);
    c.part_policy[p] = !c.part_policy[p];
    c.part_op[p] = c.part_op[p] == low ? low + 5 : low;
  end
  gc_mode_change_to(c);
endtask

task automatic gc_mode_change_to(tb_cfg_t c);
  logic [1:0] resp;

  // LBAs past a smaller capacity would keep their units, so trim them first
  for (int p = 0; p < 2; p++)
    if (c.part_enable[p] && capacity_of(c, p) < hst.part_capacity[p])
      hst.trim(p, capacity_of(c, p), hst.part_capacity[p] - capacity_of(c, p));
  gc_drain();
  hst.flush();
  gc_drain();
  wait_gc_idle();
  hst.running = 0;
  regs.write(RegCtrl, 0, resp);
  for (int p = 0; p < 2; p++) regs.wr(RegPartCfg + PartStride * p, part_cfg_word(c, p));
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
  gc_quiet_check(0, int'(hst.part_capacity[0]) < 2048 ? int'(hst.part_capacity[0]) : 2048);
  gc_summary(name, 4 * (modes + 1));
endtask

task automatic test_gc_random();
  tb_cfg_t c = gc_cfg(8);
  c.part_enable = '{1, 1};
  c.gc_reserve = 2;
  gc_random_run("gc_random", fit_op(c), 5, 1);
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

// ---------------------------------------------------------------------------
// GC space rules
// ---------------------------------------------------------------------------

int free_now[2];
int state_now;

localparam logic [11:0] RegPartSpace = 12'h118;
localparam int unsigned IrqSpaceLow = 7;

// PART_SPACE against the usable superblocks the test expects and the bound over them
task automatic check_part_space(int part, int usable, string name);
  logic [31:0] value;
  tb_cfg_t c = cfg;
  bit below;
  c.part_last[part] = c.part_first[part] + usable - 1;
  below = !(usable > bound_whole_sbs(cfg) &&
            longint'(usable - bound_whole_sbs(cfg)) * (sb_units_of(cfg) - min_gain_of(cfg)) >= longint'(hst.part_capacity[part]));
  regs.rd(RegPartSpace + PartStride * part, value);
  tb_note($sformatf("%s: PART_SPACE[%0d] USABLE %0d BELOW %0d, expected %0d and %0d", name, part, value[11:0], value[31],
                    usable, below));
  if (int'(value[11:0]) != usable || value[31] != below)
    tb_error($sformatf("PART_SPACE[%0d]=%h, expected USABLE %0d and BELOW %0d", part, value, usable, below));
endtask

task automatic read_free(int part, output int free);
  logic [31:0] value;
  regs.rd(RegPartFree + PartStride * part, value);
  free = int'(value[11:0]);
endtask

task automatic read_state(int sb, output int state);
  logic [31:0] value;
  regs.wr(RegSbInfoSel, sb);
  regs.rd(RegSbInfoState, value);
  state = int'(value[2:0]);
endtask

// One partition of 16-page superblocks at the lowest OP_PCT the bound accepts
function automatic tb_cfg_t rules_cfg(int sbs, int gc_start, int gc_reserve);
  tb_cfg_t c = gc_cfg(sbs, 16);
  c.gc_start = gc_start;
  c.gc_reserve = gc_reserve;
  c.wl_threshold = 1000;
  c.part_op[0] = 0;
  return fit_op(c);
endfunction

task automatic rules_bring_up(tb_cfg_t c, bit faults = 0);
  gc_fast_flash();
  space_rules_strict = 1;
  if (faults) fault_bring_up(c);
  else bring_up(c);
  gc_stats_clear();
  port_check = 1;
  tb_note($sformatf("partition 0: %0d superblocks of %0d units, MIN_GAIN %0d, OP_PCT %0d, capacity %0d, GC_START %0d, GC_RESERVE %0d",
                    c.part_last[0] - c.part_first[0] + 1, sb_units_of(c), min_gain_of(c), c.part_op[0],
                    hst.part_capacity[0], c.gc_start, c.gc_reserve));
endtask

// LBAs that random writes leave alone
bit avoid_lbas[int unsigned];

// Random writes of 1 to max_units units over the first window LBAs
task automatic random_writes(int part, int n, int window, int max_units, int expect_status = StSuccess);
  for (int i = 0; i < n; i++) begin
    int units = 1 + $urandom % max_units;
    int lba = $urandom % (window - units + 1);
    bit clash = 0;
    for (int u = 0; u < units && avoid_lbas.size() != 0; u++) clash |= avoid_lbas.exists(lba + u);
    if (!clash) hst.write(part, lba, units, HintDefault, expect_status);
  end
endtask

// Space rules broken in the model, which only tests of these rules treat as errors
function automatic void rules_summary(string name);
  for (int p = 0; p < 2; p++) begin
    if (!cfg.part_enable[p]) continue;
    tb_note($sformatf("%s: partition %0d, %0d nominated victims, %0d policy victims below MIN_GAIN, %0d opens against the free-count and open-limit rules",
                      name, p, mdl_sbt_stat_rules(p, 3), mdl_sbt_stat_rules(p, 4), mdl_sbt_stat_rules(p, 5)));
  end
endfunction

// An idle partition left at GC_START stops collecting within the bound of the
// specification: at most I0 / (MIN_GAIN - PLANES * 4 + 1) policy victims
task automatic test_gc_idle_quiet();
  tb_cfg_t c = rules_cfg(16, 2, 2);
  int capacity;
  int rounds = 0;
  int top_ups = 0;
  longint invalid;
  longint bound;
  longint unsigned victims_at_stop;
  longint unsigned victims_after;
  longint unsigned programs;
  longint unsigned reads;
  longint unsigned erases;
  int free;
  c.bucket_shift = 5;
  rules_bring_up(c);
  capacity = int'(hst.part_capacity[0]);

  // Fill, then overwrite runs of 1 to 24 units until GC has chosen a few victims
  fill_range(0, 0, capacity);
  gc_drain(3_000_000);
  while (victim_log.size() < 4 && rounds < 200 && errors == 0) begin
    random_writes(0, 32, capacity, 24);
    rounds++;
    if (rounds % 10 == 0) begin
      read_free(0, free_now[0]);
      tb_note($sformatf("gc_idle_quiet: round %0d, %0d victims, PART_FREE %0d", rounds, victim_log.size(),
                        free_now[0]));
    end
  end
  gc_drain(3_000_000);
  hst.flush();
  gc_drain();

  // Write on until the writes stop with GC running. Victims still in
  // collection after the drain may lift PART_FREE above GC_START, which the
  // rules allow, and the bound means little once GC has stopped.
  read_free(0, free);
  while (free > c.gc_start && top_ups < 50 && errors == 0) begin
    random_writes(0, 16, capacity, 24);
    gc_drain(3_000_000);
    hst.flush();
    gc_drain();
    read_free(0, free);
    top_ups++;
  end

  // Stop: count the invalid units of the CLOSED superblocks and the victims chosen so far
  gc_stats_read();
  victims_at_stop = gc_stat_victims;
  invalid = mdl_sbt_invalid_closed(0);
  bound = invalid / (min_gain_of(c) - c.planes * 4 + 1);
  tb_note($sformatf("gc_idle_quiet: writes stopped after %0d rounds and %0d top-ups, %0d victims chosen, PART_FREE %0d, I0 %0d invalid units in CLOSED superblocks, bound %0d more victims",
                    rounds, top_ups, victims_at_stop, free, invalid, bound));
  if (free > c.gc_start)
    tb_error($sformatf("PART_FREE %0d still above GC_START after %0d top-ups, so the bound cannot be checked with GC running",
                       free, top_ups));

  // GC must settle, and then nothing is programmed, read or erased
  wait_gc_idle(50_000, 6_000_000);
  gc_stats_read();
  victims_after = gc_stat_victims - victims_at_stop;
  programs = stat_programs;
  reads = stat_reads;
  erases = stat_erases;
  wait_cycles(300_000);
  $display("MEASURE gc_idle_quiet: %0d victims after the writes stopped, bound %0d (I0 %0d, MIN_GAIN %0d), quiet at cycle %0d",
           victims_after, bound, invalid, min_gain_of(c), cycle);
  if (victims_after > longint'(bound))
    tb_error($sformatf("%0d victims after the writes stopped, above the bound of %0d", victims_after, bound));
  if (stat_programs != programs || stat_reads != reads || stat_erases != erases)
    tb_error($sformatf("die ports not quiet after GC settled: %0d programs, %0d reads, %0d erases in 300,000 cycles",
                       stat_programs - programs, stat_reads - reads, stat_erases - erases));
  read_free(0, free_now[0]);
  tb_note($sformatf("gc_idle_quiet: PART_FREE %0d, %0d CLOSED superblocks meet MIN_GAIN", free_now[0],
                    mdl_sbt_eligible(0)));
  rules_summary("gc_idle_quiet");
  gc_summary("gc_idle_quiet", 4);
  gc_quiet_check(0, capacity);
endtask

// A superblock with four of eight members, closed nearly full, heads the lowest
// greedy bucket with a gain below MIN_GAIN, and GC still chooses victims that
// meet it
task automatic test_gc_shrunken_head();
  tb_cfg_t c = rules_cfg(16, 2, 2);
  localparam int Shrunken = 1;
  int capacity;
  int shrunken_capacity;
  int unsigned lbas[$];
  int unsigned sbs[$];
  longint present;
  int round = 0;
  c.bucket_shift = 5;

  // Two dies of the superblock are factory bad, so it holds (4 - 1) x 64 units
  for (int plane = 0; plane < 2; plane++) begin
    factory_bad[block_key(0, 1, plane, Shrunken)] = 1;
    factory_bad[block_key(1, 1, plane, Shrunken)] = 1;
  end
  present = longint'(15 * sb_units_of(c) + 3 * c.pages * 4);
  c.part_op[0] = op_for_units(c, 0, present);
  rules_bring_up(c);
  capacity = int'(hst.part_capacity[0]);
  shrunken_capacity = mdl_sbt_capacity(Shrunken);

  fill_range(0, 0, capacity);
  gc_drain(3_000_000);
  hst.flush();
  gc_drain();
  if (mdl_sbt_state(Shrunken) != int'(SbClosed)) begin
    tb_error($sformatf("superblock %0d is in state %0d after the fill, the test needs it CLOSED", Shrunken,
                       mdl_sbt_state(Shrunken)));
    return;
  end

  // Leave it a gain of 22 units, below MIN_GAIN, in the lowest bucket
  shape_count(0, Shrunken, 0, capacity, shrunken_capacity - 22);
  closed_sbs(0, sbs);
  tb_note($sformatf("superblock %0d: capacity %0d, count %0d, bucket %0d; %0d CLOSED superblocks", Shrunken,
                    shrunken_capacity, mdl_sbt_count(Shrunken), mdl_sbt_count(Shrunken) >> c.bucket_shift, sbs.size()));

  // Overwrite part of every other CLOSED superblock, keeping its count above the
  // shrunken one's bucket, until GC runs
  foreach (sbs[i]) begin
    int keep;
    if (sbs[i] == Shrunken) continue;
    lbas_in_sb(0, int'(sbs[i]), 0, capacity, lbas);
    keep = shrunken_capacity + 16 + 8 * i;
    if (lbas.size() > keep) write_lbas(0, lbas, lbas.size() - keep);
  end
  gc_drain(3_000_000);
  while (victim_log.size() < 2 && round < 40 && errors == 0) begin
    int sb = int'(sbs[round % sbs.size()]);
    if (sb != Shrunken && mdl_sbt_state(sb) == int'(SbClosed) && mdl_sbt_count(sb) > shrunken_capacity + 16) begin
      lbas_in_sb(0, sb, 0, capacity, lbas);
      write_lbas(0, lbas, lbas.size() < 16 ? lbas.size() : 16);
      gc_drain();
    end
    round++;
  end
  gc_drain(3_000_000);
  wait_gc_idle(50_000);
  foreach (victim_log[i])
    tb_note($sformatf("victim %0d: superblock %0d, capacity %0d", i, victim_log[i], mdl_sbt_capacity(victim_log[i])));
  if (victim_log.size() < 2) tb_error($sformatf("%0d victims chosen, the test needs 2", victim_log.size()));
  if (Shrunken inside {victim_log}) tb_error($sformatf("the shrunken superblock %0d was chosen with a gain of 22", Shrunken));
  if (mdl_sbt_state(Shrunken) != int'(SbClosed))
    tb_error($sformatf("superblock %0d in state %0d at the end, expected CLOSED", Shrunken, mdl_sbt_state(Shrunken)));
  check_part_space(0, 16, "gc_shrunken_head");
  rules_summary("gc_shrunken_head");
  gc_summary("gc_shrunken_head", 2);
  gc_quiet_check(0, capacity);
endtask

// Every CLOSED superblock is full and the host may open no more, so writes end
// in NO_SPACE at once, reads carry on and nothing hangs
task automatic test_gc_no_victim_nospace();
  tb_cfg_t c = rules_cfg(16, 2, 2);
  int capacity;
  int nospace;
  int free;
  logic [31:0] irq;
  host_cmd late[$];

  // Five superblocks are BAD (one good member each), so the pool runs out
  // before the capacity that the nominal bound allows
  for (int sb = 11; sb < 16; sb++)
    for (int m = 1; m < 8; m++) factory_bad[block_key(m / 4, (m / 2) % 2, m % 2, sb)] = 1;
  rules_bring_up(c);
  capacity = int'(hst.part_capacity[0]);

  // Fill the whole capacity: the last units find no superblock
  for (int lba = 0; lba < capacity; lba += 32)
    hst.write(0, lba, (capacity - lba) < 32 ? (capacity - lba) : 32, HintDefault, -1);
  gc_drain(3_000_000);
  nospace = hst.status_seen.exists(StNoSpace) ? hst.status_seen[StNoSpace] : 0;
  read_free(0, free_now[0]);
  free = free_now[0];
  tb_note($sformatf("gc_no_victim_nospace: fill ended with %0d NO_SPACE commands, PART_FREE %0d, %0d CLOSED superblocks meet MIN_GAIN",
                    nospace, free, mdl_sbt_eligible(0)));
  if (nospace == 0) tb_error("the fill found space for every unit although the pool holds less than the capacity");
  if (free > c.gc_reserve) tb_error($sformatf("PART_FREE %0d above GC_RESERVE after the fill", free));
  if (mdl_sbt_eligible(0) != 0) tb_error("a CLOSED superblock meets MIN_GAIN, the test needs none");
  check_part_space(0, 11, "gc_no_victim_nospace");

  // Every later write unit ends NO_SPACE within the drain bound, reads and FLUSH complete
  for (int i = 0; i < 16; i++) begin
    host_cmd w = new();
    w.opcode = OpcWrite;
    w.part = 0;
    w.lba = $urandom % (capacity - 8);
    w.units = 8;
    w.expect_status = StNoSpace;
    hst.submit(w);
    late.push_back(w);
  end
  for (int lba = 0; lba < capacity; lba += 256)
    hst.read(0, lba, (capacity - lba) < 256 ? (capacity - lba) : 256, StSuccess);
  hst.flush();
  gc_drain(500_000);
  foreach (late[i])
    if (late[i].done && late[i].done_cycle - late[i].submit_cycle > 100_000)
      tb_error($sformatf("WRITE %0d took %0d cycles to end NO_SPACE", late[i].id, late[i].done_cycle - late[i].submit_cycle));
  regs.rd(RegIrqStatus, irq);
  if (!irq[IrqNoSpace]) tb_error("IRQ_STATUS.NO_SPACE not set");
  gc_stats_read();
  if (gc_stat_victims != 0) tb_error($sformatf("%0d victims chosen, none is eligible", gc_stat_victims));

  // A TRIM makes one superblock eligible: GC collects it, and writes still end NO_SPACE
  begin
    int unsigned sbs[$];
    int unsigned lbas[$];
    closed_sbs(0, sbs);
    lbas_in_sb(0, int'(sbs[0]), 0, capacity, lbas);
    trim_lbas(0, lbas, 64);
    gc_drain();
    wait_gc_idle(30_000);
    read_free(0, free_now[0]);
    tb_note($sformatf("gc_no_victim_nospace: after the TRIM of 64 units of superblock %0d, %0d victims, PART_FREE %0d",
                      sbs[0], victim_log.size(), free_now[0]));
    if (!(sbs[0] inside {victim_log})) tb_error($sformatf("superblock %0d with a gain of 64 was not collected", sbs[0]));
  end
  hst.write(0, 0, 8, HintDefault, StNoSpace);
  hst.read(0, 0, 256, StSuccess);
  gc_drain(500_000);
  rules_summary("gc_no_victim_nospace");
  wait_gc_idle();
  check_superblocks(0, 1);
  check_map_dram();
endtask

// With GC_RESERVE 1 a host stream may take the pool down to one free superblock,
// below the two that the GC stream needs to open one. Random overwrites at the
// bound's OP_PCT must still find space, because reclaimable victims remain.
task automatic test_gc_reserve_one();
  tb_cfg_t c = rules_cfg(16, 2, 1);
  int capacity;
  c.bucket_shift = 5;
  rules_bring_up(c);
  capacity = int'(hst.part_capacity[0]);
  fill_range(0, 0, capacity);
  gc_drain(3_000_000);
  for (int round = 0; round < 40 && errors == 0; round++) begin
    random_writes(0, 32, capacity, 24);
    if (round % 10 == 9) begin
      read_free(0, free_now[0]);
      tb_note($sformatf("gc_reserve_one: round %0d, %0d victims, PART_FREE %0d, %0d CLOSED superblocks meet MIN_GAIN",
                        round + 1, victim_log.size(), free_now[0], mdl_sbt_eligible(0)));
    end
  end
  gc_drain(3_000_000);
  rules_summary("gc_reserve_one");
  gc_summary("gc_reserve_one", 4);
  gc_quiet_check(0, capacity);
endtask

// Keep writing until the model sees the partition at one free superblock with an OPEN GC superblock
task automatic run_to_last_free(int capacity, int limit_rounds, output int gc_sb);
  gc_sb = -1;
  for (int round = 0; round < limit_rounds && gc_sb < 0 && errors == 0; round++) begin
    random_writes(0, 8, capacity, 8, -1);
    if (mdl_sbt_free(0) == 1)
      for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++)
        if (mdl_sbt_state(sb) == int'(SbOpen) && mdl_sbt_owner(sb) == 2) gc_sb = sb;
  end
endtask

// A program of the GC stream fails while one free superblock is left
task automatic test_gc_prog_fail_last_free();
  tb_cfg_t c = rules_cfg(16, 2, 2);
  int capacity;
  int gc_sb;
  int free_at_fail;
  longint unsigned start;
  c.bucket_shift = 5;
  rules_bring_up(c);
  capacity = int'(hst.part_capacity[0]);
  fill_range(0, 0, capacity);
  gc_drain(3_000_000);

  run_to_last_free(capacity, 3000, gc_sb);
  if (gc_sb < 0) begin
    tb_error("the partition never stood at one free superblock with an OPEN GC superblock");
    return;
  end
  fail_program_block = gc_sb;
  free_at_fail = mdl_sbt_free(0);
  tb_note($sformatf("gc_prog_fail_last_free: the next program into GC superblock %0d fails, %0d free", gc_sb,
                    free_at_fail));
  start = cycle;
  while (fail_program_block >= 0 && cycle - start < 2_000_000 && errors == 0) random_writes(0, 4, capacity, 8, -1);
  if (fail_program_block >= 0) begin
    tb_error("no program into the GC superblock within 2,000,000 cycles");
    fail_program_block = -1;
    return;
  end
  read_free(0, free_now[0]);
  read_state(gc_sb, state_now);
  tb_note($sformatf("gc_prog_fail_last_free: GC program failed at cycle %0d, PART_FREE %0d, superblock %0d state %0d",
                    cycle, free_now[0], gc_sb, state_now));

  // No hang and no lost write: everything completes, then reads return the last data
  random_writes(0, 64, capacity, 8, -1);
  gc_drain(3_000_000);
  hst.flush();
  gc_drain();
  wait_gc_idle(50_000, 4_000_000);
  foreach (hst.status_seen[st])
    if (st != StSuccess && st != StNoSpace) tb_error($sformatf("%0d completions with status %02h", hst.status_seen[st], st));
  read_free(0, free_now[0]);
  read_state(gc_sb, state_now);
  tb_note($sformatf("gc_prog_fail_last_free: %0d NO_SPACE completions, superblock %0d state %0d, PART_FREE %0d",
                    hst.status_seen.exists(StNoSpace) ? hst.status_seen[StNoSpace] : 0, gc_sb, state_now,
                    free_now[0]));
  if (mdl_sbt_retires() == 0) tb_error("the failed GC program was not journaled");
  rules_summary("gc_prog_fail_last_free");
  gc_summary("gc_prog_fail_last_free", 1);
  check_superblocks(0, 0);
  check_map_dram();
  for (int lba = 0; lba < capacity; lba += 256) hst.read(0, lba, (capacity - lba) < 256 ? (capacity - lba) : 256);
  gc_drain();
endtask

// A cut while one free superblock is left, then a mount that must reach READY
task automatic test_gc_cut_last_free();
  tb_cfg_t c = rules_cfg(16, 2, 2);
  int capacity;
  int gc_sb;
  bit ok;
  c.ckpt_rate = 4;
  c.bucket_shift = 5;
  rules_bring_up(c);
  capacity = int'(hst.part_capacity[0]);
  complete_round();
  fill_range(0, 0, capacity);
  hst.flush();
  gc_drain(3_000_000);

  // Flush every few rounds so that the read-back has a floor
  gc_sb = -1;
  for (int round = 0; round < 300 && gc_sb < 0 && errors == 0; round++) begin
    run_to_last_free(capacity, 10, gc_sb);
    if (round % 4 == 3) hst.flush();
  end
  if (gc_sb < 0) begin
    tb_error("the partition never stood at one free superblock with an OPEN GC superblock");
    return;
  end
  read_free(0, free_now[0]);
  tb_note($sformatf("gc_cut_last_free: cut with %0d free (model), PART_FREE %0d, GC superblock %0d open",
                    mdl_sbt_free(0), free_now[0], gc_sb));
  power_cut(-1, "one free superblock");
  mount_and_check(capacity, "gc_cut_last_free", ok);
  if (!ok) return;

  // The mounted block takes traffic again and settles
  random_writes(0, 64, capacity, 8, -1);
  hst.flush();
  gc_drain(3_000_000);
  wait_gc_idle(50_000, 4_000_000);
  rules_summary("gc_cut_last_free");
  check_superblocks(0, 0);
  for (int lba = 0; lba < capacity; lba += 256) hst.read(0, lba, (capacity - lba) < 256 ? (capacity - lba) : 256);
  gc_drain();
endtask

// Add up STAT_GC_SET_ASIDE and check it against every superblock seen SET_ASIDE in the window
task automatic gc_set_aside_count(ref bit seen[int], ref longint unsigned counted);
  logic [31:0] value;
  int state;
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++) begin
    read_state(sb, state);
    if (state == int'(SbSetAside)) seen[sb] = 1;
  end
  regs.rd(RegStatGcSetAside, value);
  counted += value;
  tb_note($sformatf("gc_set_aside: STAT_GC_SET_ASIDE total %0d, %0d superblocks seen SET_ASIDE", counted, seen.num()));
  if (counted != longint'(seen.num()))
    tb_error($sformatf("STAT_GC_SET_ASIDE total %0d, %0d superblocks seen SET_ASIDE", counted, seen.num()));
endtask

// Victims whose units cannot be rebuilt are set aside, and GC goes on with others
task automatic test_gc_set_aside();
  tb_cfg_t c = rules_cfg(16, 2, 2);
  localparam int Victims = 5;
  bit aside_seen[int];
  longint unsigned aside_counted = 0;
  int capacity;
  int unsigned sbs[$];
  int unsigned targets[$];
  int unsigned stuck[$];
  int unsigned lbas[$];
  int set_aside;
  int others;
  longint unsigned start;
  c.bucket_shift = 5;
  rules_bring_up(c, 1);
  capacity = int'(hst.part_capacity[0]);
  fill_range(0, 0, capacity);
  gc_drain(3_000_000);
  hst.flush();
  gc_drain();
  closed_sbs(0, sbs);
  if (sbs.size() < Victims + 2) begin
    tb_error($sformatf("%0d CLOSED superblocks after the fill, the test needs %0d", sbs.size(), Victims + 2));
    return;
  end

  // In each target, one page on two members of a row reads uncorrectable with its OOB,
  // so neither data nor OOB can be rebuilt. Keep those units and 24 others, trim the rest.
  for (int i = 0; i < Victims; i++) begin
    int unsigned trim_set[$];
    int entry;
    ppa_t bad;
    int sb = int'(sbs[i]);
    targets.push_back(sb);
    lbas_in_sb(0, sb, 0, capacity, lbas);
    entry = mdl_map_entry(int'(hst.part_map_base[0]) + int'(lbas[lbas.size() / 2]));
    bad = ppa_t'(entry[29:0]);
    force_page(bad);
    begin
      ppa_t partner = bad;
      partner.ch = bad.ch ^ 1;
      force_page(partner);
    end
    foreach (lbas[k]) begin
      ppa_t p;
      entry = mdl_map_entry(int'(hst.part_map_base[0]) + int'(lbas[k]));
      p = ppa_t'(entry[29:0]);
      if (p.die == bad.die && p.plane == bad.plane && p.page == bad.page) stuck.push_back(lbas[k]);
      else if (k + 24 < lbas.size()) trim_set.push_back(lbas[k]);
    end
    trim_lbas(0, trim_set, trim_set.size());
    gc_drain();
    tb_note($sformatf("gc_set_aside: superblock %0d keeps %0d units, page %0d of ch%0d/ch%0d die %0d plane %0d unreadable",
                      sb, mdl_sbt_count(sb), bad.page, bad.ch, bad.ch ^ 1, bad.die, bad.plane));
  end
  tb_note($sformatf("gc_set_aside: %0d live units cannot be rebuilt", stuck.size()));
  foreach (stuck[i]) avoid_lbas[stuck[i]] = 1;
  foreach (stuck[i])
    if (mdl_fault_gc_source(int'(ppa_of_lba(0, int'(stuck[i])))) != 2)
      tb_error($sformatf("the fault model does not expect lba %0d to keep its count", stuck[i]));
  foreach (stuck[i]) hst.read(0, stuck[i], 1, StMediaError);
  gc_drain();

  // Rewrite the trimmed LBAs, which runs the pool down to GC_START
  start = cycle;
  set_aside = 0;
  while (set_aside < Victims && cycle - start < 6_000_000 && errors == 0) begin
    random_writes(0, 16, capacity, 8, -1);
    gc_drain(3_000_000);
    set_aside = 0;
    foreach (targets[i]) begin
      read_state(int'(targets[i]), state_now);
      if (state_now == int'(SbSetAside)) set_aside++;
    end
    read_free(0, free_now[0]);
    tb_note($sformatf("gc_set_aside: %0d of %0d targets SET_ASIDE, %0d victims, PART_FREE %0d", set_aside, Victims,
                      victim_log.size(), free_now[0]));
  end

  // Let GC go quiet first, because an erase during the window scan changes PART_FREE
  wait_gc_idle();
  check_superblocks(0, 1);
  if (set_aside < Victims) tb_error($sformatf("%0d of %0d targets SET_ASIDE", set_aside, Victims));
  gc_set_aside_count(aside_seen, aside_counted);
  check_part_space(0, 16 - set_aside, "gc_set_aside");

  // BELOW was clear after the format, so setting it raises SPACE_LOW
  begin
    logic [31:0] irq_now;
    regs.rd(RegIrqStatus, irq_now);
    if (!irq_now[IrqSpaceLow]) tb_error("IRQ_STATUS.SPACE_LOW not set when the set-asides took PART_SPACE below the bound");
  end

  // GC goes on with other victims after the five set-asides
  others = victim_log.size();
  start = cycle;
  while (victim_log.size() < others + 2 && cycle - start < 3_000_000 && errors == 0) begin
    random_writes(0, 16, capacity, 8, -1);
    gc_drain(3_000_000);
  end
  if (victim_log.size() < others + 2) tb_error("GC chose no further victims after the set-asides");
  foreach (victim_log[i])
    if (i >= others && victim_log[i] inside {targets})
      tb_error($sformatf("SET_ASIDE superblock %0d chosen again with a nonzero count", victim_log[i]));

  // The units stay readable as before, and trimming them empties the superblock for an erase
  foreach (stuck[i]) hst.read(0, stuck[i], 1, StMediaError);
  gc_drain();
  begin
    int target = int'(targets[0]);
    int erases = mdl_sbt_erase_count(target);
    lbas_in_sb(0, target, 0, capacity, lbas);
    trim_lbas(0, lbas, lbas.size());
    gc_drain();
    start = cycle;
    while (mdl_sbt_erase_count(target) == erases && cycle - start < 2_000_000 && errors == 0) begin
      random_writes(0, 8, capacity, 8, -1);
      gc_drain();
    end
    read_state(target, state_now);
    tb_note($sformatf("gc_set_aside: superblock %0d emptied by TRIM, state %0d, erase count %0d to %0d", target,
                      state_now, erases, mdl_sbt_erase_count(target)));
    if (mdl_sbt_erase_count(target) == erases) tb_error($sformatf("SET_ASIDE superblock %0d was not erased at count zero",
                                                                    target));
  end
  wait_gc_idle();
  gc_set_aside_count(aside_seen, aside_counted);
  if (aside_seen.num() != Victims)
    tb_error($sformatf("%0d superblocks seen SET_ASIDE, %0d expected", aside_seen.num(), Victims));
  clear_forced();
  fault_model_check();
  rules_summary("gc_set_aside");
  gc_summary("gc_set_aside", Victims + 2);
  hst.flush();
  gc_drain();
  wait_gc_idle();
  check_superblocks(0, 1);
  check_map_dram();
endtask

// Static wear leveling under uniform random 4 KiB writes, with the free-space wait bounded
task automatic test_wear_level_random();
  tb_cfg_t c = rules_cfg(16, 2, 2);
  int capacity;
  int cold;
  int round = 0;
  int unsigned worst = 0;
  int unsigned cold_sbs[$];
  int erase_start[$];
  int moved = 0;
  c.wl_threshold = 3;
  rules_bring_up(c);
  capacity = int'(hst.part_capacity[0]);

  // Cold data in the cold stream, hot data over the rest
  cold = 2 * sb_units_of(c);
  fill_range(0, 0, cold, HintCold);
  fill_range(0, cold, capacity - cold, HintHot);
  gc_drain(3_000_000);
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++)
    if (mdl_sbt_state(sb) == int'(SbClosed) && mdl_sbt_owner(sb) == 1) begin
      cold_sbs.push_back(sb);
      erase_start.push_back(mdl_sbt_erase_count(sb));
    end
  tb_note($sformatf("wear_level_random: cold superblocks %p", cold_sbs));
  gc_stats_read();

  // Random 4 KiB writes over the hot range until every cold superblock has moved
  while (round < 3000 && errors == 0) begin
    random_4k_hot(64, cold, capacity);
    gc_stats_read();
    if (gc_stat_wait_read[0] > worst) worst = gc_stat_wait_read[0];
    round++;
    moved = 0;
    foreach (cold_sbs[i]) if (mdl_sbt_erase_count(int'(cold_sbs[i])) > erase_start[i]) moved++;
    if (round % 20 == 0)
      tb_note($sformatf("wear_level_random: round %0d, %0d victims (%0d nominated), %0d of %0d cold moved, STAT_WAIT_MAX so far %0d",
                        round, victim_log.size(), mdl_sbt_stat_rules(0, 3), moved, cold_sbs.size(), worst));
    if (moved == cold_sbs.size() && mdl_sbt_stat_rules(0, 3) >= 2) break;
  end
  gc_drain(3_000_000);
  gc_stats_read();
  if (gc_stat_wait_read[0] > worst) worst = gc_stat_wait_read[0];
  $display("MEASURE wear_level_random: STAT_WAIT_MAX %0d cycles over %0d rounds of 64 random 4 KiB writes, %0d nominated of %0d victims (target 2,000 cycles)",
           worst, round, mdl_sbt_stat_rules(0, 3), victim_log.size());
  if (mdl_sbt_stat_rules(0, 3) == 0) tb_error("wear leveling nominated no victim");
  if (moved != cold_sbs.size()) tb_error($sformatf("%0d of %0d cold superblocks moved", moved, cold_sbs.size()));
  if (worst > 2000) tb_error($sformatf("a host unit waited %0d cycles for free space, above 2,000", worst));
  rules_summary("wear_level_random");
  gc_summary("wear_level_random", 2);
  gc_quiet_check(0, capacity);
endtask

// One-unit writes at random LBAs of [first, last), skipping LBAs still in flight
task automatic random_4k_hot(int n, int first, int last);
  for (int i = 0; i < n; i++) begin
    int lba = first + int'($urandom % (last - first));
    bit busy = 0;
    foreach (hst.pending[k]) if (hst.pending[k].lba == lba && hst.pending[k].opcode == OpcWrite) busy = 1;
    if (!busy) hst.write(0, lba, 1, HintDefault, StSuccess);
  end
endtask

// The small geometry of the requirements, two partitions of ten superblocks at
// the lowest OP_PCT the bound accepts, filled several times under both policies.
// Ten superblocks keep a fill of both partitions near 18,000 units.
task automatic test_gc_small_fills();
  tb_cfg_t c = small_cfg();
  localparam int Fills = 3;
  int window;
  c.part_first = '{0, 10};
  c.part_last = '{9, 19};
  c.gc_start = 2;
  c.gc_reserve = 2;
  c.part_policy = '{0, 1};
  c.part_op = '{0, 0};
  c = fit_op(c);
  t_prog = 300;
  t_read = 60;
  t_erase = 500;
  space_rules_strict = 1;
  bring_up(c);
  gc_stats_clear();
  port_check = 1;
  for (int p = 0; p < 2; p++)
    tb_note($sformatf("gc_small_fills: partition %0d, %0d superblocks, OP_PCT %0d, capacity %0d", p,
                      c.part_last[p] - c.part_first[p] + 1, c.part_op[p], hst.part_capacity[p]));

  for (int fill = 0; fill < Fills && errors == 0; fill++) begin
    int runs[$];
    window = int'(hst.part_capacity[0] < hst.part_capacity[1] ? hst.part_capacity[0] : hst.part_capacity[1]);
    for (int lba = 0; lba < window; lba += 32) runs.push_back(lba);
    if (fill > 0) runs.shuffle();
    foreach (runs[i]) begin
      for (int p = 0; p < 2; p++) hst.write(p, runs[i], (window - runs[i]) < 32 ? (window - runs[i]) : 32, HintDefault,
                                              StSuccess);
      if (i % 256 == 255) begin
        read_free(0, free_now[0]);
        read_free(1, free_now[1]);
        tb_note($sformatf("gc_small_fills: fill %0d, %0d of %0d runs, %0d victims, PART_FREE %0d and %0d", fill, i + 1,
                          runs.size(), victim_log.size(), free_now[0], free_now[1]));
      end
    end
    gc_drain(4_000_000);
    gc_summary("gc_small_fills");
    wait_gc_idle();
    check_superblocks(0, 1);
    if (fill + 1 < Fills) gc_mode_change(cfg);
  end
  if (hst.status_seen.exists(StNoSpace)) tb_error($sformatf("%0d NO_SPACE completions", hst.status_seen[StNoSpace]));
  rules_summary("gc_small_fills");
  gc_summary("gc_small_fills", 4);
  gc_quiet_check(0, window);
  for (int lba = 0; lba < window; lba += 256) hst.read(1, lba, (window - lba) < 256 ? (window - lba) : 256);
  gc_drain();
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
    "gc_copy_rate_32": test_gc_copy_rate_32();
    "gc_idle_quiet": test_gc_idle_quiet();
    "gc_shrunken_head": test_gc_shrunken_head();
    "gc_no_victim_nospace": test_gc_no_victim_nospace();
    "gc_prog_fail_last_free": test_gc_prog_fail_last_free();
    "gc_cut_last_free": test_gc_cut_last_free();
    "gc_set_aside": test_gc_set_aside();
    "wear_level_random": test_wear_level_random();
    "gc_small_fills": test_gc_small_fills();
    "gc_reserve_one": test_gc_reserve_one();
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
