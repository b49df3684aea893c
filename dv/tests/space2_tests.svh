// Space tests at the NO_SPACE boundary

localparam int unsigned BoundaryRounds = 6;
localparam int unsigned BoundaryRoundsLong = 24;
localparam int unsigned BoundaryWrites = 80;
localparam int unsigned FreePollCycles = 32;
localparam int unsigned FreeTraceCycles = 20_000;

// Eight superblocks of 48 units after seven metadata superblocks, partition 1
// off, at the lowest OP_PCT that the space bound accepts (capacity 61)
function automatic tb_cfg_t boundary_cfg(int gc_reserve);
  tb_cfg_t c = tiny_cfg();
  c.meta_first = 0;
  c.meta_last = 6;
  c.part_first = '{7, 15};
  c.part_last = '{14, 22};
  c.part_enable = '{1, 0};
  c.part_op = '{0, 0};
  c.gc_reserve = gc_reserve;
  c.pad_timeout = 256;
  c.ckpt_rate = 8;
  c.wl_threshold = 1000;
  return fit_op(c);
endfunction

// Short programs of 40 to 150 cycles after the format, which rules_bring_up
// runs with the fast die times of the GC tests
function automatic void boundary_programs();
  t_prog = 40;
  t_prog_max = 150;
endfunction

// PART_FREE seen by the poll, and the first NO_SPACE of a round
int              free_low;
longint unsigned free_low_cycle;
int              free_seen;
bit              free_stop;
int unsigned     nospace_base;
longint unsigned nospace_cycle;

function automatic int unsigned nospace_total();
  return hst.status_seen.exists(StNoSpace) ? hst.status_seen[StNoSpace] : 0;
endfunction

// Superblocks of a partition as the journal shows them, state/owner/count
function automatic string model_states(int part);
  string text = "";
  for (int sb = cfg.part_first[part]; sb <= cfg.part_last[part]; sb++)
    text = {text, $sformatf(" %0d:%0d/%0d/%0d", sb, mdl_sbt_state(sb), mdl_sbt_owner(sb), mdl_sbt_count(sb))};
  return text;
endfunction

// Poll PART_FREE until free_stop is set. The first zero and the first NO_SPACE
// completion of the round are logged with the superblocks, and PART_FREE is
// traced for a while after that completion.
task automatic watch_free(int part);
  int last = -1;
  longint unsigned trace_end = 0;
  while (!free_stop) begin
    int free;
    read_free(part, free);
    free_seen = free;
    if (free < free_low) begin
      free_low = free;
      free_low_cycle = cycle;
      if (free == 0) tb_note($sformatf("PART_FREE 0 at cycle %0d, superblocks from the journal:%s", cycle,
                                       model_states(part)));
    end
    if (nospace_cycle == 0 && nospace_total() != nospace_base) begin
      nospace_cycle = cycle;
      trace_end = cycle + FreeTraceCycles;
      tb_note($sformatf("first NO_SPACE completion seen at cycle %0d, PART_FREE %0d, lowest %0d at cycle %0d", cycle,
                        free, free_low, free_low_cycle));
      dump_superblocks(part);
    end
    if (cycle < trace_end && free != last) tb_note($sformatf("PART_FREE %0d at cycle %0d", free, cycle));
    last = free;
    wait_cycles(FreePollCycles);
  end
endtask

// One format and fill, then random overwrites with PART_FREE polled. Every
// WRITE stays within the capacity and must complete with SUCCESS.
task automatic within_cap_round(int round, int gc_reserve, output int low, output int nospace);
  tb_cfg_t c = boundary_cfg(gc_reserve);
  int capacity;
  logic [31:0] irq;
  rules_bring_up(c);
  boundary_programs();
  capacity = int'(hst.part_capacity[0]);
  if (capacity != 61) tb_error($sformatf("PART_CAPACITY %0d at OP_PCT %0d, expected 61", capacity, cfg.part_op[0]));

  // Fill the capacity with WRITEs of 8 units, and overwrite with the ring kept
  // full. At 16 commands in flight the host stream seldom runs out of its
  // superblock while the free count is at zero.
  hst.max_in_flight = 0;
  for (int lba = 0; lba < capacity; lba += 8)
    hst.write(0, lba, capacity - lba < 8 ? capacity - lba : 8, HintDefault, StSuccess);
  gc_drain();
  tb_note($sformatf("round %0d: fill done at cycle %0d", round, cycle));

  free_low = 1 << 12;
  free_low_cycle = 0;
  nospace_base = nospace_total();
  nospace_cycle = 0;
  free_stop = 0;
  fork
    begin
      for (int i = 0; i < BoundaryWrites; i++) begin
        int units = 1 + $urandom % 4;
        hst.write(0, $urandom % (capacity - units + 1), units, HintDefault, StSuccess);
        if ((i + 1) % 20 == 0)
          tb_note($sformatf("round %0d: %0d of %0d WRITEs submitted, %0d victims, PART_FREE %0d", round, i + 1,
                            BoundaryWrites, victim_log.size(), free_seen));
      end
      gc_drain();
      hst.flush();
      gc_drain();
      free_stop = 1;
    end
    watch_free(0);
  join
  low = free_low;
  nospace = int'(nospace_total() - nospace_base);
  tb_note($sformatf("round %0d: %0d victims, lowest PART_FREE %0d at cycle %0d, %0d NO_SPACE completions", round,
                    victim_log.size(), free_low, free_low_cycle, nospace));
  regs.rd(RegIrqStatus, irq);
  if (irq[IrqNoSpace]) tb_error($sformatf("IRQ_STATUS=%h has NO_SPACE set", irq));

  // Check counts against the journal and the map, then read everything back
  rules_summary($sformatf("%s round %0d", test_name, round));
  gc_summary($sformatf("%s round %0d", test_name, round));
  gc_quiet_check(0, capacity);
endtask

// Rounds of format, fill and overwrites on the smallest partition that the
// space bound accepts, alternating GC_RESERVE 1 and 2. The data never exceeds
// the capacity, so no WRITE may end NO_SPACE, also while the GC stream's last
// fit holds the free count at zero. The rounds end at the first failed one.
task automatic test_nospace_within_cap(int rounds);
  int lowest = 1 << 12;
  int nospace = 0;
  int played = 0;
  dram_lat_min = 20;
  dram_lat_max = 60;
  for (int round = 0; round < rounds && errors == 0; round++) begin
    int low;
    int count;
    int gc_reserve = 1 + round % 2;

    // Seed the stimulus of each round apart from the rounds before it
    void'($urandom(seed * 1000 + round));
    tb_note($sformatf("%s: round %0d of %0d, GC_RESERVE %0d, stimulus seed %0d", test_name, round, rounds, gc_reserve,
                      seed * 1000 + round));
    within_cap_round(round, gc_reserve, low, count);
    if (low < lowest) lowest = low;
    nospace += count;
    played++;
  end
  $display("MEASURE %s: %0d rounds, %0d NO_SPACE completions, lowest PART_FREE %0d", test_name, played, nospace,
           lowest);
endtask

// The partition of nospace_within_cap with four of its superblocks BAD, so the
// host streams may hold no more than two superblocks and writes must end
// NO_SPACE. Each WRITE must still complete within WriteBound cycles, whatever
// GC has in collection, and reads go on.
localparam int unsigned BelowBoundBad = 4;
localparam int unsigned BelowBoundWrites = 220;
localparam longint unsigned WriteBound = 100_000;

task automatic test_nospace_below_bound();
  tb_cfg_t c = boundary_cfg(1);
  int capacity;
  int free;
  int slowest = 0;
  int counts[int unsigned];
  host_cmd writes[$];
  logic [31:0] irq;
  dram_lat_min = 20;
  dram_lat_max = 60;

  // Keep one member of each of the last four superblocks, which makes them BAD
  for (int sb = c.part_last[0] - BelowBoundBad + 1; sb <= c.part_last[0]; sb++)
    for (int m = 1; m < 4; m++) factory_bad[block_key(m / 2, 0, m % 2, sb)] = 1;
  rules_bring_up(c);
  boundary_programs();
  capacity = int'(hst.part_capacity[0]);
  hst.max_in_flight = 16;
  check_part_space(0, 8 - BelowBoundBad, test_name);

  // Fill the capacity, then overwrite at random, keeping every WRITE
  for (int lba = 0; lba < capacity; lba += 8) begin
    host_cmd w = new();
    w.opcode = OpcWrite;
    w.lba = lba;
    w.units = capacity - lba < 8 ? capacity - lba : 8;
    hst.submit(w);
    writes.push_back(w);
  end
  for (int i = 0; i < BelowBoundWrites; i++) begin
    host_cmd w = new();
    w.opcode = OpcWrite;
    w.units = 1 + $urandom % 4;
    w.lba = $urandom % (capacity - w.units + 1);
    hst.submit(w);
    writes.push_back(w);
    if ((i + 1) % 55 == 0) begin
      read_free(0, free);
      tb_note($sformatf("%s: %0d of %0d overwrites submitted, %0d victims, PART_FREE %0d, %0d NO_SPACE so far",
                        test_name, i + 1, BelowBoundWrites, victim_log.size(), free, nospace_total()));
    end
  end
  gc_drain();
  hst.flush();
  gc_drain();

  // Check that every WRITE ended SUCCESS or NO_SPACE within the bound
  foreach (writes[i]) begin
    host_cmd w = writes[i];
    int waited = int'(w.done_cycle - w.submit_cycle);
    if (!w.done) continue;
    counts[w.status] = counts.exists(w.status) ? counts[w.status] + 1 : 1;
    if (waited > slowest) slowest = waited;
    if (w.status != StSuccess && w.status != StNoSpace)
      tb_error($sformatf("WRITE %0d lba %0d units %0d: status %02h", w.id, w.lba, w.units, w.status));
    if (longint'(waited) > WriteBound)
      tb_error($sformatf("WRITE %0d lba %0d units %0d took %0d cycles to end with status %02h", w.id, w.lba, w.units,
                         waited, w.status));
  end
  read_free(0, free);
  $display("MEASURE %s: %0d WRITEs, %0d SUCCESS, %0d NO_SPACE, slowest %0d cycles, %0d victims, PART_FREE %0d",
           test_name, writes.size(), counts.exists(StSuccess) ? counts[StSuccess] : 0,
           counts.exists(StNoSpace) ? counts[StNoSpace] : 0, slowest, victim_log.size(), free);
  if (!counts.exists(StNoSpace)) tb_error("no WRITE ended NO_SPACE, although the host streams may hold two superblocks");
  regs.rd(RegIrqStatus, irq);
  if (!irq[IrqNoSpace]) tb_error($sformatf("IRQ_STATUS=%h without NO_SPACE", irq));

  // Check reads and counts against the journal
  rules_summary(test_name);
  gc_summary(test_name);
  gc_quiet_check(0, capacity);
endtask

task automatic run_space2_test(string name, output bit found);
  found = 1;
  case (name)
    "nospace_within_cap": test_nospace_within_cap(BoundaryRounds);
    "nospace_within_cap_long": test_nospace_within_cap(BoundaryRoundsLong);
    "nospace_below_bound": test_nospace_below_bound();
    default: found = 0;
  endcase
endtask
