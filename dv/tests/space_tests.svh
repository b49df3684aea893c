// Space bound and idle stop tests

// Tiny superblocks of 48 units on four members, metadata in superblocks 0 to 7:
// the smallest range that FORMAT accepts with both partitions at CKPT_RATE 1
function automatic tb_cfg_t tiny_cfg();
  tb_cfg_t c = small_cfg();
  c.channels = 2;
  c.dies = 1;
  c.planes = 2;
  c.pages = 4;
  c.blocks = 24;
  c.meta_first = 0;
  c.meta_last = 7;
  c.part_first = '{8, 16};
  c.part_last = '{15, 23};
  c.part_enable = '{1, 0};
  c.part_op = '{0, 0};
  c.gc_start = 2;
  c.gc_reserve = 1;
  c.bucket_shift = 2;
  return c;
endfunction

// Grow the metadata range of a tiny configuration ahead of its partitions until
// the FORMAT rule holds for the partitions enabled
function automatic tb_cfg_t tiny_cfg_fit(tb_cfg_t c);
  while (meta_range_min(meta_sbs_needed(fit_space_bound(c))) > c.meta_last - c.meta_first + 1) begin
    c.blocks++;
    c.meta_last++;
    for (int p = 0; p < 2; p++) begin
      c.part_first[p]++;
      c.part_last[p]++;
    end
  end
  return c;
endfunction

// Window of one superblock
task automatic sb_info(int sb, output int count, output int capacity, output int state, output int erase);
  logic [31:0] value;
  regs.wr(RegSbInfoSel, sb);
  regs.rd(RegSbInfoCount, value);
  count = int'(value[19:0]);
  regs.rd(RegSbInfoCapacity, value);
  capacity = int'(value[19:0]);
  regs.rd(RegSbInfoState, value);
  state = int'(value[2:0]);
  regs.rd(RegSbInfoErase, value);
  erase = int'(value[15:0]);
endtask

// Wear picture of a partition from the window
typedef struct {
  int erase[int];
  int state[int];
  int highest;
  int lowest_closed;
  int victims;
  int erase_sum;
  longint invalid_closed;
  int free;
} wear_view_t;

task automatic read_wear(int part, output wear_view_t view);
  view.highest = -1;
  view.lowest_closed = -1;
  view.victims = 0;
  view.erase_sum = 0;
  view.invalid_closed = 0;
  for (int sb = cfg.part_first[part]; sb <= cfg.part_last[part]; sb++) begin
    int count, capacity, state, erase;
    sb_info(sb, count, capacity, state, erase);
    view.erase[sb] = erase;
    view.state[sb] = state;
    view.erase_sum += erase;
    if (state == int'(SbBad)) continue;
    if (erase > view.highest) view.highest = erase;
    if (state == int'(SbVictim)) view.victims++;
    if (state == int'(SbClosed)) begin
      view.invalid_closed += capacity - count;
      if (view.lowest_closed < 0 || erase < view.lowest_closed) view.lowest_closed = erase;
    end
  end
  read_free(part, view.free);
endtask

function automatic string wear_text(int part, wear_view_t view);
  string text = "";
  for (int sb = cfg.part_first[part]; sb <= cfg.part_last[part]; sb++)
    text = {text, $sformatf(" %0d:%0d/%0d", sb, view.erase[sb], view.state[sb])};
  return text;
endfunction

// Superblock erases seen at the die ports, one ERASE per die of the superblock
function automatic longint unsigned sb_erases_seen();
  return gc_erases / longint'(cfg.channels * cfg.dies);
endfunction

// A partition left idle after wear leveling has moved its cold superblock
// stops erasing. After the stop at most I0 / (MIN_GAIN - PLANES * 4 + 1)
// policy victims follow, and a superblock can be nominated only while its count
// is below the highest count by more than WL_THRESHOLD. The highest count rises
// only with the erase of a policy victim or of a victim already chosen, which
// bounds every erase after the stop.
task automatic test_wear_idle_stop();
  tb_cfg_t c = tiny_cfg();
  int capacity;
  int cold_sb = -1;
  int cold_erase;
  int rounds = 0;
  int hot_writes = 0;
  wear_view_t at_stop;
  wear_view_t at_end;
  longint policy_bound;
  longint nominate_bound;
  longint erase_bound;
  longint unsigned erases_at_stop;
  longint unsigned last_erase;
  longint unsigned idle_start;
  longint unsigned erases_after;
  localparam longint unsigned QuietWindow = 200_000;
  localparam longint unsigned IdleLimit = 1_500_000;
  c.wl_threshold = 1;
  gc_fast_flash();
  bring_up(c);
  gc_stats_clear();
  capacity = int'(hst.part_capacity[0]);
  tb_note($sformatf("wear_idle_stop: %0d superblocks of %0d units, OP_PCT %0d, capacity %0d, MIN_GAIN %0d", 8,
                    sb_units_of(cfg), cfg.part_op[0], capacity, min_gain_of(cfg)));

  // Write one superblock of cold data
  hst.write(0, 0, sb_units_of(cfg), HintCold, StSuccess);
  gc_drain();
  hst.flush();
  gc_drain();
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++) begin
    int count, sb_capacity_now, state, erase;
    sb_info(sb, count, sb_capacity_now, state, erase);
    if (count == sb_units_of(cfg)) begin
      cold_sb = sb;
      cold_erase = erase;
    end
  end
  if (cold_sb < 0) begin
    tb_error("no superblock holds the cold WRITE whole");
    return;
  end
  tb_note($sformatf("wear_idle_stop: cold data in superblock %0d, erase count %0d", cold_sb, cold_erase));

  // Overwrite the rest of the capacity hot until the cold superblock has been moved
  while (rounds < 400 && errors == 0) begin
    int count, sb_capacity_now, state, erase;
    for (int i = 0; i < 16; i++) begin
      int units = 1 + $urandom % 3;
      int lba = sb_units_of(cfg) + $urandom % (capacity - sb_units_of(cfg) - units + 1);
      hst.write(0, lba, units, HintHot);
      hot_writes++;
    end
    gc_drain();
    rounds++;
    sb_info(cold_sb, count, sb_capacity_now, state, erase);
    if (rounds % 10 == 0)
      tb_note($sformatf("wear_idle_stop: round %0d, %0d victims, cold superblock state %0d erase count %0d", rounds,
                        victim_log.size(), state, erase));
    if (cold_sb inside {victim_log} && erase > cold_erase) break;
  end
  if (!(cold_sb inside {victim_log})) begin
    tb_error($sformatf("cold superblock %0d not nominated after %0d hot writes", cold_sb, hot_writes));
    return;
  end
  hst.flush();
  gc_drain();

  // Stop the host and derive the bound from the window
  read_wear(0, at_stop);
  erases_at_stop = sb_erases_seen();
  policy_bound = at_stop.invalid_closed / (min_gain_of(cfg) - cfg.planes * 4 + 1);
  nominate_bound = 0;
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++) begin
    longint top = longint'(at_stop.highest) + policy_bound + at_stop.victims;
    if (at_stop.state[sb] == int'(SbBad)) continue;
    if (top - cfg.wl_threshold - at_stop.erase[sb] > 0) nominate_bound += top - cfg.wl_threshold - at_stop.erase[sb];
  end
  erase_bound = at_stop.victims + policy_bound + nominate_bound;
  tb_note($sformatf("wear_idle_stop: host stopped after %0d hot writes at cycle %0d, PART_FREE %0d, erase counts%s",
                    hot_writes, cycle, at_stop.free, wear_text(0, at_stop)));
  tb_note($sformatf("wear_idle_stop: I0 %0d, %0d victims in collection, bound %0d erases (%0d policy, %0d nominated)",
                    at_stop.invalid_closed, at_stop.victims, erase_bound, policy_bound, nominate_bound));

  // Wait for a quiet window, failing once the erases pass the bound
  idle_start = cycle;
  last_erase = cycle;
  erases_after = 0;
  for (int step = 1; cycle - last_erase < QuietWindow && cycle - idle_start < IdleLimit; step++) begin
    longint unsigned seen;
    wait_cycles(1000);
    seen = sb_erases_seen() - erases_at_stop;
    if (seen != erases_after) begin
      erases_after = seen;
      last_erase = cycle;
    end
    if (step % 100 == 0)
      tb_note($sformatf("wear_idle_stop: %0d idle cycles, %0d superblock erases", cycle - idle_start, erases_after));
    if (longint'(erases_after) > erase_bound) break;
  end
  read_wear(0, at_end);
  $display("MEASURE wear_idle_stop: %0d superblock erases in %0d idle cycles, bound %0d, last erase %0d cycles after the stop",
           erases_after, cycle - idle_start, erase_bound, last_erase - idle_start);
  tb_note($sformatf("wear_idle_stop: PART_FREE %0d, erase counts%s", at_end.free, wear_text(0, at_end)));
  if (longint'(erases_after) > erase_bound)
    tb_error($sformatf("%0d superblock erases after the host stopped, above the bound of %0d", erases_after,
                       erase_bound));
  else if (cycle - last_erase < QuietWindow)
    tb_error($sformatf("erases still going on %0d cycles after the host stopped", cycle - idle_start));
  // A victim erased across the stop counts in the window only after it
  if (at_end.erase_sum - at_stop.erase_sum < int'(erases_after) ||
      at_end.erase_sum - at_stop.erase_sum > int'(erases_after) + at_stop.victims)
    tb_error($sformatf("SB_INFO_ERASE rose by %0d in total, %0d superblock erases seen at the die ports, %0d victims at the stop",
                       at_end.erase_sum - at_stop.erase_sum, erases_after, at_stop.victims));

  // At GC_START the room holds any nominee, so a quiet partition must meet the stop rule
  if (at_end.free >= 2 && at_end.free <= cfg.gc_start && at_end.lowest_closed >= 0 &&
      at_end.highest - at_end.lowest_closed > cfg.wl_threshold)
    tb_error($sformatf("quiet at PART_FREE %0d with an erase-count spread of %0d over the CLOSED superblocks (%0d to %0d), WL_THRESHOLD %0d",
                       at_end.free, at_end.highest - at_end.lowest_closed, at_end.lowest_closed, at_end.highest,
                       cfg.wl_threshold));
  rules_summary("wear_idle_stop");
  gc_summary("wear_idle_stop", 1);

  // Read everything back, and wait for GC to settle only when it did stop
  if (errors == 0) begin
    gc_quiet_check(0, capacity);
  end else begin
    hst.read(0, 0, capacity);
    gc_drain();
  end
endtask

// GC_START 0 and 1 fail the space bound at ENABLE, because GC would start only
// where the GC stream may not open a superblock. GC_START 2 is accepted, and GC
// then reclaims the overwritten units of a full partition.
task automatic test_gc_start_below_two();
  tb_cfg_t c = tiny_cfg();
  tb_cfg_t least = c;
  int capacity;
  int writes = 0;

  // Refuse GC_START 0 and 1 at the OP_PCT that GC_START 2 needs
  least.gc_start = 2;
  c.part_op[0] = space_op_min(least, 0);
  c.keep_op = 1;
  for (int start = 0; start < 2; start++) begin
    c.gc_start = start;
    c.gc_reserve = start;
    tb_note($sformatf("gc_start_below_two: ENABLE | FORMAT with GC_START %0d, OP_PCT %0d", start, c.part_op[0]));
    bring_up(c);
    if (space_refusals(c) != 2'b01) tb_error($sformatf("testbench bound accepts GC_START %0d", start));
  end

  // Accept GC_START 2 and write the partition over
  c = tiny_cfg();
  gc_fast_flash();
  bring_up(c);
  gc_stats_clear();
  capacity = int'(hst.part_capacity[0]);
  tb_note($sformatf("gc_start_below_two: GC_START 2 accepted, capacity %0d units", capacity));
  for (int lba = 0; lba < capacity; lba += 16)
    hst.write(0, lba, capacity - lba < 16 ? capacity - lba : 16, 0, StSuccess);
  gc_drain();
  for (int i = 0; i < 220; i++) begin
    int units = 1 + $urandom % 4;
    hst.write(0, $urandom % (capacity - units + 1), units, 0, StSuccess);
    writes++;
    if (writes % 50 == 0) tb_note($sformatf("gc_start_below_two: %0d overwrites submitted", writes));
  end
  gc_drain();
  hst.flush();
  gc_drain();
  gc_summary("gc_start_below_two", 1);
  if (gc_program_units == 0 || gc_erases == 0)
    tb_error($sformatf("GC programmed %0d units and erased %0d blocks, expected both above zero", gc_program_units,
                       gc_erases));
  hst.read(0, 0, capacity);
  gc_drain();
  check_superblocks();
endtask

// Both partitions of the tiny geometry at the smallest OP_PCT the bound accepts,
// filled and then written over at random with hot, cold and unhinted units. No
// WRITE may end NO_SPACE, and the model checks at every SB_OPEN that the
// partition held at most three OPEN superblocks before it.
task automatic test_space_open_nospace();
  tb_cfg_t c = tiny_cfg();
  logic [31:0] irq;
  int capacity[2];
  int commands = 150;
  int writes = 0;
  int reads = 0;
  int trims = 0;
  int unsigned hints[3] = '{HintDefault, HintHot, HintCold};
  void'($value$plusargs("COMMANDS=%d", commands));
  c.part_enable = '{1, 1};
  c.part_policy = '{0, 1};
  c.pad_timeout = 256;
  c.ckpt_rate = 8;
  c = tiny_cfg_fit(c);
  space_rules_strict = 1;
  gc_fast_flash();
  bring_up(c);
  hst.max_in_flight = 48;
  for (int p = 0; p < 2; p++) capacity[p] = int'(hst.part_capacity[p]);
  tb_note($sformatf("space_open_nospace: capacities %0d and %0d units, OP_PCT %0d and %0d", capacity[0], capacity[1],
                    cfg.part_op[0], cfg.part_op[1]));

  // Fill both capacities
  for (int p = 0; p < 2; p++)
    for (int lba = 0; lba < capacity[p]; lba += 16)
      hst.write(p, lba, capacity[p] - lba < 16 ? capacity[p] - lba : 16, hints[$urandom % 3], StSuccess);
  gc_drain();
  tb_note("space_open_nospace: both partitions filled");

  // Write over both partitions at random
  for (int i = 0; i < commands; i++) begin
    int p = $urandom % 2;
    int pick = $urandom % 20;
    int units = ($urandom % 4 == 0) ? 1 + $urandom % 4 : 1;
    int lba = $urandom % (capacity[p] - units + 1);
    if (pick < 15) begin
      hst.write(p, lba, units, hints[$urandom % 3], StSuccess);
      writes++;
    end else if (pick < 19) begin
      hst.read(p, lba, units, StSuccess);
      reads++;
    end else begin
      hst.trim(p, lba, units, StSuccess);
      trims++;
    end
    if ((i + 1) % 50 == 0)
      tb_note($sformatf("space_open_nospace: %0d of %0d commands submitted at cycle %0d", i + 1, commands, cycle));
  end
  gc_drain();
  hst.flush();
  gc_drain();
  tb_note($sformatf("space_open_nospace: %0d WRITEs, %0d READs and %0d TRIMs after the fill", writes, reads, trims));
  if (hst.status_seen.exists(StNoSpace))
    tb_error($sformatf("%0d commands ended NO_SPACE within the capacity", hst.status_seen[StNoSpace]));
  regs.rd(RegIrqStatus, irq);
  if (irq[IrqNoSpace]) tb_error($sformatf("IRQ_STATUS=%h has NO_SPACE set", irq));
  rules_summary("space_open_nospace");
  gc_summary("space_open_nospace");
  hst.max_in_flight = 0;
  for (int p = 0; p < 2; p++) hst.read(p, 0, capacity[p]);
  gc_drain();
  check_superblocks();
endtask
