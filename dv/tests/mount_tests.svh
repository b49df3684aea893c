// Power cuts, mount and recovery tests

localparam int unsigned StatusMountBusy = 3;
localparam int unsigned StatusMountError = 4;
localparam int unsigned ReadBackUnits = 64;
localparam int ReadBackAttempts = 4;
localparam int unsigned MountLimit = 3_000_000;
localparam int unsigned RetiringReadHold = 400_000;

int unsigned     cuts;
longint unsigned mount_start_cycle;
longint unsigned mount_cycles;

// Outcome of the last read-back: generation and PPA of every unit read
int unsigned     back_gen[int unsigned];
int unsigned     back_ppa[int unsigned];
bit              read_back_all;  // read unwritten chunks too

// Journal at the last cut: durable pointer, head and the generation each
// record installed, and the state that the records started from
typedef struct {
  longint lo;
  longint hi;
} span_t;

longint          cut_durable;
longint          cut_head;
rec_gen_t        cut_rec_gens[int unsigned][$];
int unsigned     base_gen[int unsigned];
int unsigned     base_formats;
bit              cut_seen;

// ---------------------------------------------------------------------------
// Cut and mount
// ---------------------------------------------------------------------------

// Keep the journal as the block left it at a cut. A second cut before the
// models are restored adds nothing, because no record is watched meanwhile.
function automatic void note_cut();
  if (model_stale) return;
  cut_durable = longint'(tb_jrnl_durable);
  cut_head = jrnl_last_seq + 1 > cut_durable ? jrnl_last_seq + 1 : cut_durable;
  cut_rec_gens = rec_gens;
  rec_gens.delete();
  cut_seen = 1;
  if (base_formats != formats) base_gen.delete();
  base_formats = formats;
endfunction

// Cut power, after a warning of warn_cycles when it is not negative. The flash
// keeps its contents, the operations in progress are torn and DRAM comes back
// with random contents.
task automatic power_cut(int warn_cycles = -1, string why = "");
  int unsigned torn_before = torn_programs + torn_erases;
  if (warn_cycles >= 0) begin
    raise_power_fail();
    wait_cycles(warn_cycles);
  end
  tb_note($sformatf("power cut %0d%s: %0d commands in flight, busy: %0d erases, %0d journal, %0d checkpoint, %0d host programs",
                    cuts + 1, why == "" ? "" : {" (", why, ")"}, hst.in_flight, busy_erases, busy_kind[OobJournal],
                    busy_kind[OobCkptMap] + busy_kind[OobCkptBitmap] + busy_kind[OobCkptSbt] + busy_kind[OobCkptPart]
                    + busy_kind[OobCkptBbt], busy_kind[OobHost] + busy_kind[OobGc]));
  hst.running = 0;
  @(negedge clk);
  hif.rst_n = 1'b0;
  hif.axil_req = '0;
  regs.busy = 0;
  cuts++;
  note_cut();

  // Scramble DRAM and forget what the block had in flight
  tb_dram_reset(int'(seed) * 7919 + int'(cuts));
  programs_in_flight.delete();
  gc_src_of_addr.delete();
  stale_gc_programs.delete();
  model_stale = 1;
  jrnl_ring_reset();
  jrnl_seq_of.delete();
  hst.reset_state();
  hif.pwr_fail = 1'b0;
  pwr_fail_seen = 0;
  pf_raised = 0;
  hold_kind = 0;
  hold_release = 0;
  gc_watch = 0;
  repeat (10) @(negedge clk);
  hif.rst_n = 1'b1;
  tb_note($sformatf("power back, %0d operations torn", torn_programs + torn_erases - torn_before));
endtask

// Start a mount on a block that has just come out of reset. The host side
// starts over at once, because a doorbell written during a mount is kept.
task automatic mount_start();
  logic [1:0] resp;
  poll_status(StatusBbtReady, 1, 20000, "bad-block table clear");
  write_config(cfg);
  tb_dram_fill64(CqBase, CqEntryBytes * RingEntries, 0);
  hst.reset_state();
  for (int p = 0; p < 2; p++) begin
    hst.part_map_base[p] = cfg.part_map_base[p];
    hst.part_enabled[p] = cfg.part_enable[p];
    hst.part_seq[p] = cfg.part_seq[p];
  end
  hst.running = 1;
  regs.wr(RegIrqEnable, 1 << IrqMountDone);
  mount_irq_armed = 1;
  mount_start_cycle = cycle;
  ckpt_sbt_trusted = 0;
  tb_note($sformatf("mount starts with %0d of %0d checkpoint items on flash since the format", ckpt_on_flash.size(),
                    round_items(cfg)));
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlMount), resp);
  if (resp != 2'b00) tb_error($sformatf("enable with mount answered %0d", resp));
endtask

// Wait for the mount to end and take up the host state it leaves
task automatic mount_finish(output bit ok);
  logic [31:0] status;
  logic [31:0] irq;
  ok = 0;
  do begin
    wait_cycles(50);
    regs.rd(RegStatus, status);
  end while ((status[StatusMountBusy] || !(status[StatusReady] || status[StatusMountError])) &&
             cycle - mount_start_cycle < MountLimit);
  if (mount_irq_armed) begin
    tb_error("no interrupt at the end of the mount with MOUNT_DONE enabled");
    mount_ready_cycle = cycle;
    mount_irq_armed = 0;
  end
  mount_cycles = mount_ready_cycle - mount_start_cycle;
  regs.rd(RegIrqStatus, irq);
  tb_note($sformatf("mount ended after %0d cycles: STATUS=%h IRQ_STATUS=%h", mount_cycles, status, irq));
  if (status[StatusMountBusy] || !(status[StatusReady] || status[StatusMountError])) begin
    tb_error($sformatf("mount still busy after %0d cycles", MountLimit));
    return;
  end
  if (!irq[IrqMountDone]) tb_error($sformatf("IRQ_STATUS=%h after the mount, MOUNT_DONE clear", irq));
  if (irq[IrqError] != status[StatusMountError])
    tb_error($sformatf("IRQ_STATUS.ERROR %0d but STATUS.MOUNT_ERROR %0d", irq[IrqError], status[StatusMountError]));
  if (status[StatusMountError] || !status[StatusReady] || !status[StatusEnabled]) begin
    tb_error($sformatf("mount failed: STATUS=%h", status));
    return;
  end
  regs.wr(RegIrqStatus, 32'hffff_ffff);
  regs.wr(RegIrqEnable, 0);
  for (int p = 0; p < 2; p++) begin
    logic [31:0] value;
    regs.rd(RegPartCapacity + PartStride * p, value);
    hst.part_capacity[p] = value;
    if (value != capacity_of(cfg, p))
      tb_error($sformatf("PART_CAPACITY[%0d]=%0d after the mount, expected %0d", p, value, capacity_of(cfg, p)));
    regs.rd(RegPartWptr + PartStride * p, value);
    hst.part_wptr[p] = value;
  end
  ok = 1;
endtask

// A mount while READY is set is refused and changes nothing else
task automatic check_mount_refused();
  logic [31:0] status;
  logic [31:0] irq;
  logic [1:0] resp;
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlMount), resp);
  if (resp != 2'b00) tb_error($sformatf("mount while ready answered %0d", resp));
  wait_cycles(50);
  regs.rd(RegStatus, status);
  regs.rd(RegIrqStatus, irq);
  if (status[StatusMountBusy] || !status[StatusMountError] || !status[StatusReady] || !irq[IrqMountDone] ||
      !irq[IrqError])
    tb_error($sformatf("mount while ready: STATUS=%h IRQ_STATUS=%h, expected a refusal with READY kept", status, irq));
  regs.wr(RegIrqStatus, 32'hffff_ffff);
endtask

task automatic mount_block(output bit ok);
  mount_start();
  mount_finish(ok);
endtask

// Wait until the journal head has not moved for three polls, so that GC has
// settled and no count moves while the window is read
task automatic wait_journal_quiet(int limit = 1_000_000);
  logic [31:0] head;
  logic [31:0] last = 32'hffff_ffff;
  int still = 0;
  int waited = 0;
  while (still < 3 && waited < limit) begin
    regs.rd(RegJrnlHead, head);
    if (head == last) still++;
    else still = 0;
    last = head;
    wait_cycles(5000);
    waited += 5000;
  end
  if (still < 3) tb_error($sformatf("journal head still moving after %0d cycles without host commands", limit));
endtask

// ---------------------------------------------------------------------------
// Read-back and invariants
// ---------------------------------------------------------------------------

// Read every unit below window in each enabled partition, without the model.
// Each unit must hold a generation that the shadow allows, or with exact set
// the one that the last completed FLUSH covers. Each superblock's valid count
// in the window must equal the units read from it, and a superblock with
// valid units must be OPEN, CLOSED, VICTIM or RETIRING.
//
// GC may start again while the block looks idle, because a partition at
// GC_START retries its selection every 1,024 cycles. A relocation during the
// read-back moves units that were already read, so the counts are compared
// only when the journal head stood still from the first read to the last
// count. Otherwise the read-back is repeated.
task automatic read_back(int unsigned window, string label, bit exact = 0);
  string mismatch[$];
  logic [31:0] head_before;
  logic [31:0] head_after;
  int attempt = 0;
  wait_journal_quiet();
  forever begin
    int unsigned per_sb[int];
    regs.rd(RegJrnlHead, head_before);
    read_back_units(window, label, exact, per_sb);
    read_back_counts(label, per_sb, mismatch);

    // Let a relocation that committed during the count reads append its record
    wait_cycles(1_000);
    regs.rd(RegJrnlHead, head_after);
    if (head_after == head_before) break;
    attempt++;
    if (attempt == ReadBackAttempts) begin
      tb_error($sformatf("%s: journal head moved during each of %0d read-backs (last from %0d to %0d), counts not checked",
                         label, attempt, head_before, head_after));
      return;
    end
    tb_note($sformatf("%s: journal head moved from %0d to %0d during the read-back, %0d count mismatches set aside, reading back again",
                      label, head_before, head_after, mismatch.size()));
    wait_journal_quiet();
  end
  foreach (mismatch[i]) tb_error(mismatch[i]);
endtask

// Units read back, checked against the shadow and counted per superblock
task automatic read_back_units(int unsigned window, string label, bit exact, ref int unsigned per_sb[int]);
  host_cmd reads[$];
  int bad = 0;
  int flushed = 0;
  int newer = 0;
  int older = 0;
  int mapped = 0;
  back_gen.delete();
  back_ppa.delete();
  host_read_ppa.delete();
  record_read_ppa = 1;
  for (int p = 0; p < 2; p++) begin
    int unsigned limit = window < hst.part_capacity[p] ? window : hst.part_capacity[p];
    if (!cfg.part_enable[p]) continue;
    for (int unsigned lba = 0; lba < limit; lba += ReadBackUnits) begin
      host_cmd c;
      bit written = 0;

      // Skip chunks that were never written, because their zero fill is slow
      // and a stray mapping there still shows in the superblock counts
      for (int unsigned u = 0; u < ReadBackUnits && lba + u < limit; u++)
        if (hst.shadow.exists(cfg.part_map_base[p] + lba + u)) written = 1;
      if (!written && !read_back_all) continue;
      c = new();
      c.opcode = OpcRead;
      c.part = p;
      c.lba = lba;
      c.units = limit - lba < ReadBackUnits ? limit - lba : ReadBackUnits;
      c.untracked = 1;
      hst.submit(c);
      reads.push_back(c);
    end
  end
  hst.drain();
  record_read_ppa = 0;

  // Data against the shadow
  foreach (reads[i]) begin
    host_cmd c = reads[i];
    if (!c.done) continue;
    if (c.status != StSuccess)
      tb_error($sformatf("%s: read-back of part %0d lba %0d ended with status %0h", label, c.part, c.lba, c.status));
    for (int unsigned u = 0; u < c.units; u++) begin
      int unsigned idx = c.map_idx + u;
      longint unsigned addr = c.buffer + 4096 * u;
      int unsigned gens[$];
      int floor_gen;
      longint word;
      int uniform = tb_dram_uniform(addr, 4096, word);
      int found = -1;
      hst.shadow_allowed(idx, gens, floor_gen);
      foreach (gens[g]) if (uniform && mdl_sig(int'(idx), int'(gens[g])) == word) found = int'(gens[g]);
      if (found >= 0 && exact && found != (floor_gen >= 0 ? floor_gen : 0)) found = -1;
      if (found < 0) begin
        bad++;
        if (bad <= 20)
          tb_error($sformatf("%s: map index %h reads %s%h, the last flushed generation is %0d and %0d are allowed", label,
                             idx, uniform ? "" : "mixed data from ", word, floor_gen, gens.size()));
        continue;
      end
      back_gen[idx] = found;
      if (found == floor_gen) flushed++;
      else if (floor_gen < 0 || found > floor_gen) newer++;
      else older++;
      if (host_read_ppa.exists(addr)) begin
        int sb = int'(host_read_ppa[addr] >> 19);
        if (found == 0) tb_error($sformatf("%s: map index %h reads zeros from flash", label, idx));
        back_ppa[idx] = host_read_ppa[addr];
        per_sb[sb] = per_sb.exists(sb) ? per_sb[sb] + 1 : 1;
        mapped++;
        if (sb < cfg.part_first[c.part] || sb > cfg.part_last[c.part])
          tb_error($sformatf("%s: map index %h of partition %0d points into superblock %0d", label, idx, c.part, sb));
      end else if (found != 0) begin
        tb_error($sformatf("%s: map index %h returned data without a die read", label, idx));
      end
    end
  end
  tb_note($sformatf("%s: read back %0d units, %0d mapped, %0d at the flushed generation, %0d newer, %0d older, %0d wrong",
                    label, back_gen.size(), mapped, flushed, newer, older, bad));
endtask

// Counts and states in the superblock window against the units read back
task automatic read_back_counts(string label, ref int unsigned per_sb[int], ref string mismatch[$]);
  mismatch.delete();
  for (int p = 0; p < 2; p++) begin
    if (!cfg.part_enable[p]) continue;
    for (int sb = cfg.part_first[p]; sb <= cfg.part_last[p]; sb++) begin
      logic [31:0] count;
      logic [31:0] state;
      int expected = per_sb.exists(sb) ? int'(per_sb[sb]) : 0;
      regs.wr(RegSbInfoSel, sb);
      regs.rd(RegSbInfoCount, count);
      regs.rd(RegSbInfoState, state);
      if (int'(count[19:0]) != expected)
        mismatch.push_back($sformatf("%s: superblock %0d has valid count %0d, %0d map entries point into it", label, sb,
                                     count[19:0], expected));
      if (expected > 0 && !(state[2:0] inside {SbOpen, SbClosed, SbVictim, SbRetiring}))
        mismatch.push_back($sformatf("%s: superblock %0d holds %0d valid units in state %0d", label, sb, expected,
                                     state[2:0]));
    end
  end
endtask

// The state read back must be the one that replaying the journal up to some
// sequence P gives, with P between the durable pointer and the head at the
// cut: records below the durable pointer are on flash and must be replayed.
task automatic check_replay_prefix(string label);
  span_t common[$];
  int checked = 0;
  if (!cut_seen) return;
  common.push_back('{cut_durable, cut_head});
  foreach (back_gen[idx]) begin
    int g = int'(back_gen[idx]);
    int value = (base_formats == formats && base_gen.exists(idx)) ? int'(base_gen[idx]) : 0;
    longint lo = 0;
    span_t fits[$];
    span_t next[$];
    if (cut_rec_gens.exists(idx))
      foreach (cut_rec_gens[idx][k]) begin
        if (value == g) fits.push_back('{lo, longint'(cut_rec_gens[idx][k].seq)});
        value = cut_rec_gens[idx][k].gen;
        lo = longint'(cut_rec_gens[idx][k].seq) + 1;
      end
    if (value == g) fits.push_back('{lo, 64'h7fff_ffff_ffff});

    // this index alone, then together with every index before it
    foreach (fits[f]) if (fits[f].lo <= cut_head && fits[f].hi >= cut_durable) next.push_back(fits[f]);
    if (next.size() == 0) begin
      tb_error($sformatf("%s: map index %h reads generation %0d, which no replay from the durable pointer %0d to the head %0d gives",
                         label, idx, g, cut_durable, cut_head));
      return;
    end
    next.delete();
    foreach (common[a])
      foreach (fits[f]) begin
        longint l = common[a].lo > fits[f].lo ? common[a].lo : fits[f].lo;
        longint h = common[a].hi < fits[f].hi ? common[a].hi : fits[f].hi;
        if (l <= h) next.push_back('{l, h});
      end
    if (next.size() == 0) begin
      tb_error($sformatf("%s: map index %h reads generation %0d, which no single replay point gives together with the indexes before it (durable %0d, head %0d)",
                         label, idx, g, cut_durable, cut_head));
      return;
    end
    common = next;
    checked++;
  end
  tb_note($sformatf("%s: %0d units agree with one replay point from %0d to %0d (durable %0d, head %0d)", label,
                    checked, common[0].lo, common[$].hi, cut_durable, cut_head));
  cut_seen = 0;
endtask

// The same check on a running block: with every command finished, the units
// read back must be what the journal written so far gives
task automatic check_live_journal(int unsigned window, string label);
  if (model_stale) return;
  cut_durable = longint'(tb_jrnl_durable);
  cut_head = jrnl_last_seq + 1 > cut_durable ? jrnl_last_seq + 1 : cut_durable;
  cut_rec_gens = rec_gens;
  cut_seen = 1;
  if (base_formats != formats) base_gen.delete();
  base_formats = formats;
  read_back(window, label);
  check_replay_prefix(label);
endtask

// Restart the reference models from the read-back state, so that traffic
// after a mount is checked as before the cut
task automatic restore_models(string label);
  logic [31:0] head;
  int replayed;
  int carried = mdl_errors() + mdl_sbt_errors();
  if (carried != 0) begin
    errors += carried;
    tb_note($sformatf("%s: %0d model errors from before the mount carried over", label, carried));
  end
  mdl_format();
  sbt_format(cfg);
  mdl_sbt_formatting(0);
  mdl_sbt_loose(1);
  base_gen = back_gen;
  base_formats = formats;
  foreach (back_gen[idx]) begin
    mdl_restore(int'(idx), int'(back_gen[idx]), back_ppa.exists(idx) ? int'(back_ppa[idx]) : -1);
    if (back_ppa.exists(idx)) mdl_sbt_restore_map(int'(idx), int'(32'h8000_0000 | back_ppa[idx]));
    hst.shadow_settle(idx, back_gen[idx]);
  end
  for (int p = 0; p < 2; p++) begin
    if (!cfg.part_enable[p]) continue;
    for (int sb = cfg.part_first[p]; sb <= cfg.part_last[p]; sb++) begin
      logic [31:0] count, state, capacity, erase;
      regs.wr(RegSbInfoSel, sb);
      regs.rd(RegSbInfoCount, count);
      regs.rd(RegSbInfoState, state);
      regs.rd(RegSbInfoCapacity, capacity);
      regs.rd(RegSbInfoErase, erase);
      mdl_sbt_restore(sb, int'(state[2:0]), int'(count[19:0]), int'(capacity[19:0]), int'(erase[15:0]),
                      int'(state[10:8]));
    end
  end
  regs.rd(RegJrnlHead, head);
  mdl_sbt_resume(int'(head));
  ckpt_sbt_trusted = 1;
  jrnl_ring_reset();

  // The checkpoint check starts from the mounted map, as if written at sequence 0
  foreach (back_ppa[idx]) jrnl_hist[int'(idx)].push_back('{0, 32'h8000_0000 | back_ppa[idx]});

  // Replay GC programs made since the mount whose unit still maps to the source.
  // Their RELOC records reach the ring after the restore and need the copy known.
  // Other copies lost their compare-and-swap or were read back at the new PPA.
  replayed = 0;
  foreach (stale_gc_programs[i]) begin
    automatic stale_gc_program_t g = stale_gc_programs[i];
    if (g.src_ppa >= 0 && mdl_map_entry(g.map_idx) == int'(32'h8000_0000 | g.src_ppa)) begin
      void'(mdl_gc_program(g.map_idx, g.ppa, g.src_ppa, g.uniform, g.word));
      replayed++;
    end
  end
  if (stale_gc_programs.size() != 0)
    tb_note($sformatf("%s: %0d of %0d GC programs made since the mount replayed into the model", label, replayed,
                      stale_gc_programs.size()));
  stale_gc_programs.delete();
  model_stale = 0;
endtask

// Mount, let it settle, read everything back and restart the models
task automatic mount_and_check(int unsigned window, string label, output bit ok, input bit exact = 0);
  mount_block(ok);
  if (!ok) return;
  read_back(window, label, exact);
  check_replay_prefix(label);
  restore_models(label);
endtask

// ---------------------------------------------------------------------------
// Stimulus
// ---------------------------------------------------------------------------

// One partition of nine superblocks of eight pages (1,874 units), so that
// GC, the checkpoint and erases all run within a short test. Eight metadata
// superblocks keep the mount's scan short.
function automatic tb_cfg_t cut_cfg();
  tb_cfg_t c = gc_cfg(9, 8);
  c.part_policy = '{1, 0};
  c.ckpt_rate = 4;
  c.meta_first = 56;
  c.meta_last = 63;
  return c;
endfunction

// Same geometry for the directed tests, with rounds of 13 items at a
// checkpoint rate of 15, so that little traffic puts every item on flash
function automatic tb_cfg_t directed_cfg();
  tb_cfg_t c = cut_cfg();
  c.ckpt_rate = 15;
  c.pad_timeout = 64;
  return c;
endfunction

// Items in a checkpoint round of the configuration
function automatic int unsigned round_items(tb_cfg_t c);
  int unsigned n = 0;
  for (int p = 0; p < 2; p++) begin
    if (!c.part_enable[p]) continue;
    n += (c.part_map_base[p] + capacity_of(c, p) - 1) / 1024 - c.part_map_base[p] / 1024 + 1;
    n += (c.part_last[p] - c.part_first[p] + 1) * ((c.pages + 127) / 128);
  end
  return n + (c.blocks + 255) / 256 + 1 + (c.blocks + 511) / 512;
endfunction

// A mount needs a copy of every item, and format writes none, so write and
// flush through the hot stream of a RANDOM partition until a whole round is
// on flash
task automatic complete_round(int unsigned base = 512, int unsigned span = 512);
  int unsigned n = round_items(cfg);
  int p = cfg.part_seq[0] ? 1 : 0;
  int step = 0;

  // Keep the range inside a partition that the space bound made small
  if (span > hst.part_capacity[p]) span = hst.part_capacity[p];
  if (base + span > hst.part_capacity[p]) base = hst.part_capacity[p] - span;
  while (ckpt_on_flash.size() < n && step < 200) begin
    for (int i = 0; i < 8; i++) hst.write(p, base + 32 * ((8 * step + i) % (span / 32)), 32, 1);
    hst.flush();
    hst.drain();
    step++;
  end
  tb_note($sformatf("%0d of %0d checkpoint items on flash after %0d steps", ckpt_on_flash.size(), n, step));
  if (ckpt_on_flash.size() < n) tb_error("the first checkpoint round never finished");
endtask

// Half of partition 0, so that GC finds victims with some valid units
function automatic int unsigned cut_window();
  return hst.part_capacity[0] / 2;
endfunction

// Write the whole window once and flush it
task automatic fill_window(int unsigned window);
  for (int p = 0; p < 2; p++)
    for (int unsigned lba = 0; lba < window && cfg.part_enable[p] && !cfg.part_seq[p]; lba += 32)
      hst.write(p, lba, window - lba < 32 ? window - lba : 32);
  hst.flush();
  hst.drain();
endtask

// Mixed traffic until cut_after cycles have passed, then stop submitting
task automatic traffic_for(int cut_after, int unsigned window);
  fork
    begin
      fork
        forever random_traffic(20, int'(window), 16, 55, 20, 15, 10);
      join_none
      wait_cycles(cut_after);
      disable fork;
    end
  join
endtask

// Wait until cond_kind is busy at a die: an OOB kind for programs, 0 for an erase
task automatic wait_busy(int kind, int limit, output bit seen);
  int waited = 0;
  seen = 0;
  while (waited < limit) begin
    if (kind == 0 ? busy_erases != 0 : busy_kind[kind] != 0) begin
      seen = 1;
      return;
    end
    @(negedge clk);
    waited++;
  end
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// Cuts at random cycles of mixed traffic with GC, checkpoint and erases,
// each followed by a mount and a full read-back
task automatic test_recovery_cut(int rounds);
  int unsigned window;
  bit ok;
  tb_cfg_t c = cut_cfg();
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(c);
  window = cut_window();
  fill_window(window);
  check_live_journal(window, "after the fill");
  for (int r = 0; r < rounds; r++) begin
    int warn = ($urandom % 2) ? -1 : int'($urandom % 4000);
    traffic_for(20_000 + $urandom % 60_000, window);
    power_cut(warn, $sformatf("round %0d, %s", r, warn < 0 ? "no warning" : "after a warning"));
    mount_and_check(window, $sformatf("round %0d", r), ok);
    if (!ok) return;
    $display("MEASURE recovery_cut: round %0d mount took %0d cycles", r, mount_cycles);
  end

  // A second mount is refused, and the block carries on normally
  check_mount_refused();
  random_traffic(60, int'(window), 16, 60, 25, 10, 5);
  hst.flush();
  hst.drain();
  read_back(window, "after traffic");
endtask

// Cut while a checkpoint unit is being programmed
task automatic test_cut_ckpt();
  int unsigned window;
  bit ok;
  bit seen = 0;
  tb_cfg_t c = cut_cfg();
  c.ckpt_rate = 15;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(c);
  window = cut_window();
  fill_window(window);

  // Tear a later copy, because a mount fails when an item has no copy at all
  complete_round(0, window);
  fork
    begin
      fork
        forever random_traffic(20, int'(window), 16, 60, 20, 10, 10);
      join_none
      while (!seen && cycle < timeout_cycles - 200_000) begin
        wait_cycles(1);
        seen = (busy_kind[OobCkptMap] + busy_kind[OobCkptBitmap] + busy_kind[OobCkptSbt] + busy_kind[OobCkptPart] +
                busy_kind[OobCkptBbt]) != 0;
      end
      wait_cycles($urandom % 200);
      disable fork;
    end
  join
  if (!seen) tb_error("no checkpoint program was seen at a die");
  power_cut(-1, "checkpoint program at a die");
  mount_and_check(window, "cut_ckpt", ok);
endtask

// Cut while an erase runs at a die, data or metadata superblock
task automatic test_cut_erase();
  int unsigned window;
  bit ok;
  bit seen;
  tb_cfg_t c = cut_cfg();
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(c);
  window = cut_window();
  fill_window(window);
  fork
    begin
      fork
        forever random_traffic(20, int'(window), 16, 70, 10, 10, 10);
      join_none
      wait_busy(0, int'(timeout_cycles) - 300_000, seen);
      wait_cycles($urandom % (t_erase / 2));
      disable fork;
    end
  join
  if (!seen) tb_error("no erase was seen at a die");
  power_cut(-1, "erase at a die");
  mount_and_check(window, "cut_erase", ok);
endtask

// A second cut while the mount of the first one runs
task automatic test_cut_mount();
  int unsigned window;
  bit ok;
  longint unsigned first_mount;
  tb_cfg_t c = cut_cfg();
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(c);
  window = cut_window();
  fill_window(window);
  traffic_for(30_000 + $urandom % 40_000, window);
  power_cut(-1, "before the first mount");
  mount_and_check(window, "first mount", ok);
  if (!ok) return;
  first_mount = mount_cycles;

  // Cut the next mount part way
  traffic_for(30_000 + $urandom % 40_000, window);
  power_cut(-1, "before the interrupted mount");
  mount_start();
  wait_cycles(int'(first_mount / 10 + $urandom % (first_mount * 8 / 10 + 1)));
  power_cut(-1, "during the mount");
  mount_and_check(window, "mount after the cut mount", ok);
endtask

// Reset alone in mid-traffic, an access in the first cycle after it, then mount
task automatic test_reset_mount();
  int unsigned window;
  bit ok;
  int edges;
  host_cmd early;
  tb_cfg_t c = cut_cfg();
  strict_rule["write_seq"] = 1;
  strict_rule["reset_outputs"] = 1;
  gc_fast_flash();
  bring_up(c);
  window = cut_window();
  fill_window(window);

  // Put a whole checkpoint round on flash first, because a mount with an item
  // missing ends in MOUNT_ERROR
  complete_round(0, window);
  traffic_for(20_000 + $urandom % 40_000, window);
  tb_note($sformatf("reset with %0d commands in flight", hst.in_flight));
  hst.running = 0;
  @(negedge clk);
  hif.rst_n = 1'b0;
  hif.axil_req = '0;
  note_cut();
  tb_dram_reset(int'(seed) * 7919 + 1);
  programs_in_flight.delete();
  gc_src_of_addr.delete();
  stale_gc_programs.delete();
  model_stale = 1;
  jrnl_ring_reset();
  jrnl_seq_of.delete();
  hst.reset_state();
  gc_watch = 0;
  release_with_access(edges);

  // A READ submitted during the mount is served once it ends
  mount_start();
  early = new();
  early.opcode = OpcRead;
  early.part = 0;
  early.lba = 0;
  early.units = 8;
  early.untracked = 1;
  hst.submit(early);
  mount_finish(ok);
  if (!ok) return;
  hst.drain();
  if (!early.done || early.status != StSuccess)
    tb_error($sformatf("READ submitted during the mount: done %0d status %0h", early.done, early.status));
  read_back(window, "reset_mount");
  check_replay_prefix("reset_mount");
  restore_models("reset_mount");
  random_traffic(100, int'(window), 16, 60, 30, 10);
  hst.drain();
endtask

// R1: a FLUSH whose records sit in a journal unit that finished before an
// earlier unit must not complete, and after a cut the flushed data is back
task automatic test_flush_r1_delayed_journal();
  int unsigned window = 1024;
  bit ok;
  int unsigned done_before;
  int unsigned flush_id;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(directed_cfg());
  complete_round();
  hst.write(0, 0, 32);
  hst.flush();
  hst.drain();

  // Unit k holds the records of WRITE B and unit k+1 those of TRIM C. C needs
  // no die program, so nothing of it can queue behind the held unit's die.
  hold_kind = OobJournal;
  hold_count = 1;
  hst.write(0, 32, 8);
  hst.drain();
  while (held_programs == 0 && cycle < timeout_cycles - 100_000) wait_cycles(100);
  done_before = journal_units_done;
  hst.trim(0, 0, 8);
  flush_id = hst.next_id;
  hst.flush();
  while (journal_units_done == done_before && cycle < timeout_cycles - 100_000) wait_cycles(100);
  if (journal_units_done == done_before) tb_error("no journal unit finished after the held one");
  wait_cycles(20_000);
  if (hst.flushed_below >= flush_id) tb_error("FLUSH completed while an earlier journal unit was held");
  tb_note($sformatf("FLUSH still waiting with %0d commands in flight", hst.in_flight));
  power_cut(-1, "journal unit k held, unit k+1 on flash");
  mount_and_check(window, "flush_r1_delayed_journal", ok, 1);
endtask

// R2: map segments copied while later records are never made durable
task automatic test_ckpt_cut_r2();
  int unsigned window = 512;
  bit ok;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(directed_cfg());

  // Keep the partition under a third full. With more live data GC at GC_START
  // can run without end after the mount, and the read-back never sees the
  // journal settle.
  complete_round(0);
  for (int lba = 0; lba < window; lba += 32) hst.write(0, lba, 32);
  hst.flush();
  hst.drain();

  // Overwrite with the journal held, so that no later record becomes durable
  hold_kind = OobJournal;
  hold_count = -1;
  for (int lba = 0; lba < window; lba += 16) hst.write(0, lba, 8);
  wait_cycles(60_000);
  tb_note($sformatf("%0d journal programs held, %0d commands in flight", held_programs, hst.in_flight));
  power_cut(-1, "journal held after overwrites");
  mount_and_check(window, "ckpt_cut_r2", ok, 1);
endtask

// R10: a SEQ_APPEND write pointer comes back past every flushed append
task automatic test_seqappend_r10_mount();
  int unsigned window = 1024;
  int unsigned flushed_end = 320;
  int unsigned highest = 0;
  int unsigned wptr;
  bit ok;
  tb_cfg_t c = directed_cfg();
  c.part_enable = '{1, 1};
  c.part_seq = '{0, 1};
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(c);
  complete_round();
  for (int unsigned lba = 0; lba < flushed_end; lba += 32) hst.write(1, lba, 32);
  hst.flush();
  hst.drain();
  for (int unsigned lba = flushed_end; lba < flushed_end + 96; lba += 32) hst.write(1, lba, 32);
  wait_cycles($urandom % 4000);
  power_cut(-1, "appends in flight");
  mount_and_check(window, "seqappend_r10_mount", ok);
  if (!ok) return;
  wptr = hst.part_wptr[1];
  foreach (back_gen[idx])
    if (back_gen[idx] != 0 && idx >= cfg.part_map_base[1] && idx - cfg.part_map_base[1] + 1 > highest)
      highest = idx - cfg.part_map_base[1] + 1;
  $display("MEASURE seqappend_r10_mount: PART_WPTR[1] %0d after the mount, flushed up to %0d, highest unit %0d", wptr,
           flushed_end, highest);
  if (wptr < flushed_end || wptr < highest || wptr > flushed_end + 96)
    tb_error($sformatf("PART_WPTR[1]=%0d after the mount, expected %0d to %0d and not below %0d", wptr, flushed_end,
                       flushed_end + 96, highest));

  // Appends go on from the pointer, and one below it is refused
  if (wptr > 0) hst.write(1, wptr - 1, 1, 0, StSeqError);
  hst.write(1, wptr, 16, 0, StSuccess);
  hst.flush();
  hst.drain();
  hst.read(1, 0, 64);
  hst.read(1, wptr, 16);
  hst.drain();
endtask

// R12: mount time of the small geometry after a flushed fill
task automatic test_mount_r12_time();
  int unsigned window = 4096;
  bit ok;
  logic [31:0] head;
  tb_cfg_t c = small_cfg();
  c.ckpt_rate = 8;
  strict_rule["write_seq"] = 1;
  bring_up(c);
  for (int p = 0; p < 2; p++)
    for (int unsigned lba = 0; lba < window; lba += 32) hst.write(p, lba, 32);
  hst.flush();
  hst.drain();
  complete_round(0);
  regs.rd(RegJrnlHead, head);
  power_cut(2000, "after a flushed fill");
  mount_and_check(window, "mount_r12_time", ok, 1);
  if (!ok) return;
  $display("MEASURE mount_r12_time: mount took %0d cycles, %0d items a round, %0d journal records, metadata superblocks %0d to %0d",
           mount_cycles, round_items(cfg), head, cfg.meta_first, cfg.meta_last);
  check_mount_refused();
  random_traffic(50, int'(window), 8, 50, 40, 10);
  hst.drain();
endtask

// Second review case 3: a superblock opened before the cut is not reused
// without an erase after the mount
task automatic test_reopen_case3_mount();
  int unsigned window = 1024;
  bit ok;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(directed_cfg());
  complete_round();

  // The cold stream opens a fresh superblock
  hst.write(0, 0, 40, 2);
  hst.flush();
  hst.drain();
  hst.write(0, 40, 24, 2);
  wait_cycles(500 + $urandom % 3000);
  power_cut(-1, "host superblock part written");
  mount_and_check(window, "reopen_case3_mount", ok);
  if (!ok) return;

  // Fill past the superblocks open at the cut, so that any reuse shows as a
  // page programmed twice at the die model
  for (int unsigned lba = 0; lba < window && lba < hst.part_capacity[0]; lba += 32)
    hst.write(0, lba, hst.part_capacity[0] - lba < 32 ? hst.part_capacity[0] - lba : 32, 2);
  hst.flush();
  hst.drain();
  read_back(window, "after the refill");
endtask

// Second review case 6: flushed units of an unfinished row are relocated
// during the mount, and one of them is later read back through a rebuild
task automatic test_unfinished_row_case6();
  int unsigned window = 1024;
  int unsigned old_ppa[int unsigned];
  bit ok;
  int moved = 0;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(directed_cfg());
  complete_round();

  // Six units open a fresh row in the cold stream
  hst.write(0, 400, 6, 2);
  hst.flush();
  hst.drain();
  read_back(window, "before the cut");
  for (int unsigned idx = 400; idx < 406; idx++) old_ppa[idx] = back_ppa[idx];
  gc_unit_cycle.delete();
  power_cut(-1, "unfinished row flushed");
  mount_and_check(window, "unfinished_row_case6", ok, 1);
  if (!ok) return;
  foreach (old_ppa[idx]) begin
    if (!back_ppa.exists(idx)) continue;
    if (back_ppa[idx] == old_ppa[idx])
      tb_error($sformatf("map index %h still at %h in the unfinished row after the mount", idx, old_ppa[idx]));
    else moved++;
    if (!gc_unit_cycle.exists(idx) || gc_unit_cycle[idx] > mount_ready_cycle)
      tb_error($sformatf("map index %h was not relocated before the mount ended", idx));
  end
  tb_note($sformatf("%0d of %0d units of the unfinished row relocated", moved, old_ppa.size()));

  // The relocated copy is protected: make its page uncorrectable and read it
  if (back_ppa.exists(400)) begin
    int unsigned ppa = back_ppa[400];
    forced_ecc[page_key(int'(ppa[7:5]), int'(ppa[4:3]), int'(ppa[2]), int'(ppa[29:19]), int'(ppa[18:8]))] = 8;
    tb_note($sformatf("page of map index %h at %h made uncorrectable", 400, ppa));
    hst.read(0, 400, 1, StSuccess);
    hst.drain();
  end
endtask

// A superblock retired by a failed program is a victim with units left in a
// copy of its table segment on flash when power is cut. The mount must load
// it RETIRING and collect it before READY.
task automatic test_retiring_victim_cut();
  int unsigned window = 1024;
  tb_cfg_t c = directed_cfg();
  int retiring_sb = -1;
  int copies = 0;
  int unsigned lba = 0;
  longint unsigned held_from;
  int unsigned victim_lbas[$];
  bit chunk_skipped[int unsigned];
  int unsigned chunks[$];
  logic [127:0] entry;
  bit marked = 0;
  bit ok;
  logic [31:0] count;
  logic [31:0] state;
  strict_rule["write_seq"] = 1;

  // Start GC early and allow the most pacing debt, so that the host keeps
  // writing, and the checkpoint keeps running, while the victim's reads are held
  c.gc_start = 4;
  c.pace_limit = 65535;
  gc_fast_flash();
  bring_up(c);
  if (window > hst.part_capacity[0]) window = hst.part_capacity[0] / 8 * 8;
  complete_round();
  hst.write(0, 0, 32);
  hst.flush();
  hst.drain();

  // Fail a program into the open hot superblock
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++)
    if (mdl_sbt_state(sb) == int'(SbOpen)) retiring_sb = sb;
  if (retiring_sb < 0) begin
    tb_error("no OPEN superblock to fail a program in");
    return;
  end
  watch_sb = retiring_sb;
  watch_sb_entries.delete();
  fail_program_block = retiring_sb;

  // Hold back the answers to reads of the superblock from the failure on. Only
  // GC reads it in this test, and its first reads follow the selection at once,
  // so a later start could let the victim empty before a table copy shows it.
  delay_rsp_block = retiring_sb;
  delay_rsp_op = DieRead;
  delay_rsp_cycles = RetiringReadHold;
  while (fail_program_block >= 0 && lba < window) begin
    hst.write(0, lba, 8);
    lba += 8;
    wait_cycles(200);
  end
  hst.flush();
  hst.drain();
  regs.wr(RegSbInfoSel, retiring_sb);
  regs.rd(RegSbInfoState, state);
  tb_note($sformatf("superblock %0d after its program failure: state %0d", retiring_sb, state[2:0]));
  mdl_sbt_set_retiring(retiring_sb);

  // Leave out every chunk that holds a unit of the superblock, because a host
  // overwrite empties the victim as surely as GC does
  lbas_in_sb(0, retiring_sb, 0, int'(window), victim_lbas);
  foreach (victim_lbas[i]) chunk_skipped[victim_lbas[i] / 8] = 1;
  for (int unsigned chunk = 0; chunk < window / 8; chunk++) if (!chunk_skipped.exists(chunk)) chunks.push_back(chunk);
  tb_note($sformatf("superblock %0d holds %0d units of the window, %0d chunks of 8 left to write", retiring_sb,
                    victim_lbas.size(), chunks.size()));
  if (chunks.size() == 0) begin
    tb_error("every chunk of the window holds a unit of the failed superblock");
    delay_rsp_block = -1;
    return;
  end

  // Write and flush until a table copy on flash shows the victim with its mark and units
  held_from = cycle;
  while (!marked && cycle - held_from < RetiringReadHold / 2 && errors == 0) begin
    hst.write(0, 8 * chunks[(lba / 8) % chunks.size()], 8);
    lba += 8;
    if (lba % 32 == 0) hst.flush();
    wait_cycles(100);
    while (copies < watch_sb_entries.size()) begin
      entry = watch_sb_entries[copies];
      tb_note($sformatf("table copy %0d on flash: superblock %0d state %0d, RETIRING mark %0d, count %0d", copies,
                        retiring_sb, entry[54:52], entry[111], entry[110:91]));
      marked = entry[54:52] == SbVictim && entry[111] && entry[110:91] != 0;
      copies++;
    end
  end

  // Check the newest copy and the window just before the cut
  watch_sb = -1;
  regs.wr(RegSbInfoSel, retiring_sb);
  regs.rd(RegSbInfoCount, count);
  regs.rd(RegSbInfoState, state);
  tb_note($sformatf("superblock %0d at the cut: state %0d, count %0d, %0d table copies seen", retiring_sb, state[2:0],
                    count, watch_sb_entries.size()));
  if (watch_sb_entries.size() != 0) begin
    entry = watch_sb_entries[$];
    marked = entry[54:52] == SbVictim && entry[111] && entry[110:91] != 0;
  end
  if (!marked || state[2:0] != SbVictim || count == 0) begin
    tb_error($sformatf("no table copy on flash showed superblock %0d as a victim with the RETIRING mark and units left before the cut",
                       retiring_sb));
    delay_rsp_block = -1;
    return;
  end
  delay_rsp_block = -1;
  power_cut(-1, "victim in the table copy");
  gc_fast_flash();

  // Mount and expect the superblock collected at READY
  mount_block(ok);
  if (!ok) return;
  regs.wr(RegSbInfoSel, retiring_sb);
  regs.rd(RegSbInfoCount, count);
  regs.rd(RegSbInfoState, state);
  tb_note($sformatf("superblock %0d at READY: state %0d, count %0d", retiring_sb, state[2:0], count));
  if (count != 0)
    tb_error($sformatf("superblock %0d holds %0d units in state %0d at READY, expected it collected", retiring_sb,
                       count, state[2:0]));

  // Read back the whole partition, which complete_round writes to its last unit
  read_back(hst.part_capacity[0], "retiring_victim_cut");
  check_replay_prefix("retiring_victim_cut");
  restore_models("retiring_victim_cut");
  $display("MEASURE retiring_victim_cut: superblock %0d in state %0d with %0d units at READY, %0d table copies seen, %0d units written",
           retiring_sb, state[2:0], count, copies, lba);
endtask

// Model counterexample: a segment labelled before its CLEAN, programmed after
// a TRIM and rewrite of the same unit
task automatic model_ckpt_cut(string label, bit end_with_trim);
  int unsigned window = 1024;
  int unsigned segment = 0;
  longint unsigned programmed;
  bit ok;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(directed_cfg());
  complete_round();
  hst.write(0, 5, 1);
  hst.flush();
  hst.drain();
  programmed = ckpt_map_done.exists(segment) ? ckpt_map_done[segment] : 0;

  // Keep changing unit 5 until a copy of its segment reaches flash
  for (int i = 0; i < 400; i++) begin
    hst.trim(0, 5, 1);
    if (!end_with_trim) hst.write(0, 5, 1);
    hst.write(0, 100 + i % 32, 4);
    hst.drain();
    if (ckpt_map_done.exists(segment) && ckpt_map_done[segment] != programmed) break;
  end
  if (!ckpt_map_done.exists(segment) || ckpt_map_done[segment] == programmed)
    tb_error($sformatf("%s: no copy of map segment %0d was programmed", label, segment));
  power_cut(-1, "map segment just programmed");
  mount_and_check(window, label, ok);
endtask

// Model counterexample: replay stops at the first gap in the journal
task automatic test_model_replay_stops_at_gap();
  int unsigned window = 1024;
  int unsigned done_before;
  int unsigned flushed_gen;
  bit ok;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(directed_cfg());
  complete_round();
  hst.write(0, 7, 1);
  hst.flush();
  hst.drain();
  flushed_gen = hst.shadow[hst.part_map_base[0] + 7][$].gen;

  // The rewrite's journal unit is held and the next one, with a TRIM of the
  // unit closed by a FLUSH, reaches flash
  hold_kind = OobJournal;
  hold_count = 1;
  hst.write(0, 7, 1);
  hst.drain();
  while (held_programs == 0 && cycle < timeout_cycles - 100_000) wait_cycles(100);
  done_before = journal_units_done;
  hst.trim(0, 7, 1);
  hst.flush();
  while (journal_units_done == done_before && cycle < timeout_cycles - 100_000) wait_cycles(100);
  if (journal_units_done == done_before) tb_error("the journal unit after the held one never finished");
  power_cut(-1, "gap in the journal");
  mount_and_check(window, "model_replay_stops_at_gap", ok, 1);
  if (!ok) return;
  if (back_gen[hst.part_map_base[0] + 7] != flushed_gen)
    tb_error($sformatf("unit 7 reads generation %0d after the mount, replay past the gap (flushed %0d)",
                       back_gen[hst.part_map_base[0] + 7], flushed_gen));
endtask

// Model counterexample: the first program into a superblock waits for its
// open record, and the superblock is still erased after a cut
task automatic test_model_open_record_durable();
  int unsigned window = 1024;
  bit ok;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(directed_cfg());
  complete_round(0);

  // The cold stream opens a fresh superblock while every journal program waits
  hold_kind = OobJournal;
  hold_count = -1;
  record_host_programs = 1;
  host_prog_cycle.delete();
  hst.write(0, 0, 8, 2);
  wait_cycles(30_000);
  if (host_prog_cycle.size() != 0)
    tb_error("a host program was issued before the open record of its superblock was durable");
  power_cut(-1, "open record held");
  mount_and_check(window, "model_open_record_durable", ok);
  if (!ok) return;

  // Reopen the same superblocks: a page programmed twice fails at the die
  // model. The refill stays inside the units written before, so the partition
  // stays under a third full and GC can settle for the read-back.
  record_host_programs = 0;
  for (int unsigned lba = 0; lba < 512; lba += 32) hst.write(0, lba, 32, 2);
  hst.flush();
  hst.drain();
  read_back(window, "after the reopen");
endtask

// A mount before the first checkpoint round is on flash takes the map and
// bitmap segments as zero and replays the journal from its start. A cut
// before the format's own copies of the tables are on flash leaves a table
// item without a copy, so that mount fails and a format brings the block back.
task automatic test_mount_no_round();
  logic [31:0] status;
  logic [31:0] irq;
  int unsigned flushed_gen[8];
  int unsigned held_before;
  bit ok;
  tb_cfg_t c = directed_cfg();

  // No checkpoint credit, so no item is copied while the log has room
  c.ckpt_rate = 0;
  gc_fast_flash();
  bring_up(c);
  hst.write(0, 0, 8);
  hst.flush();
  hst.drain();
  for (int u = 0; u < 8; u++) flushed_gen[u] = hst.shadow[hst.part_map_base[0] + u][$].gen;
  tb_note($sformatf("%0d of %0d checkpoint items on flash", ckpt_on_flash.size(), round_items(cfg)));
  if (ckpt_on_flash.size() >= round_items(cfg)) tb_error("a whole round reached flash, the test needs fewer writes");
  power_cut(-1, "before the first round");
  mount_and_check(1024, "mount_no_round", ok, 1);
  if (!ok) return;
  for (int u = 0; u < 8; u++) begin
    int unsigned idx = hst.part_map_base[0] + u;
    if (!back_gen.exists(idx) || back_gen[idx] != flushed_gen[u])
      tb_error($sformatf("LBA %0d reads generation %0d after the mount, %0d was flushed", u,
                         back_gen.exists(idx) ? int'(back_gen[idx]) : -1, flushed_gen[u]));
  end

  // Format again and cut while the superblock table copy waits at its die
  hold_kind = OobCkptSbt;
  hold_count = -1;
  held_before = held_programs;
  fork
    begin
      fork
        bring_up(c, 0);
      join_none
      while (held_programs == held_before && cycle < timeout_cycles - 200_000) @(negedge clk);
      disable fork;
    end
  join
  if (held_programs == held_before) begin
    tb_error("the format's superblock table copy never reached a die");
    return;
  end
  power_cut(-1, "during the format's copies");
  mount_start();
  do begin
    wait_cycles(50);
    regs.rd(RegStatus, status);
  end while ((status[StatusMountBusy] || !status[StatusMountError]) && cycle - mount_start_cycle < MountLimit);
  regs.rd(RegIrqStatus, irq);
  tb_note($sformatf("mount ended after %0d cycles: STATUS=%h IRQ_STATUS=%h", cycle - mount_start_cycle, status, irq));
  if (!status[StatusMountError] || status[StatusReady] || status[StatusMountBusy] || !irq[IrqMountDone] ||
      !irq[IrqError])
    tb_error($sformatf("mount with a table item missing: STATUS=%h IRQ_STATUS=%h, expected MOUNT_ERROR", status, irq));
  mount_irq_armed = 0;

  // Format again; nothing of the old contents is left
  model_stale = 0;
  bring_up(c, 0);
  hst.read(0, 0, 8);
  hst.drain();
endtask

// A disable stops a mount, and a reset and a new mount then succeed
task automatic test_mount_disable();
  logic [31:0] status;
  bit ok;
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  bring_up(directed_cfg());
  complete_round();
  hst.write(0, 0, 64);
  hst.flush();
  hst.drain();
  power_cut(-1, "before the stopped mount");
  mount_start();
  wait_cycles(1000 + $urandom % 50_000);
  regs.wr(RegCtrl, 0);
  wait_cycles(10);
  regs.rd(RegStatus, status);
  tb_note($sformatf("mount stopped by a disable: STATUS=%h", status));
  if (status[StatusMountBusy] || status[StatusReady] || status[StatusEnabled])
    tb_error($sformatf("STATUS=%h after a disable during the mount", status));
  mount_irq_armed = 0;
  power_cut(-1, "reset after the stopped mount");
  mount_and_check(1024, "mount_disable", ok, 1);
endtask

task automatic run_mount_test(string name, output bit found);
  found = 1;
  case (name)
    "recovery_cut_1", "recovery_cut_2", "recovery_cut_3": test_recovery_cut(2);
    "recovery_cut_long": test_recovery_cut(40);
    "cut_ckpt": test_cut_ckpt();
    "cut_erase": test_cut_erase();
    "cut_mount": test_cut_mount();
    "reset_mount": test_reset_mount();
    "flush_r1_delayed_journal": test_flush_r1_delayed_journal();
    "ckpt_cut_r2": test_ckpt_cut_r2();
    "seqappend_r10_mount": test_seqappend_r10_mount();
    "mount_r12_time": test_mount_r12_time();
    "reopen_case3_mount": test_reopen_case3_mount();
    "unfinished_row_case6": test_unfinished_row_case6();
    "retiring_victim_cut": test_retiring_victim_cut();
    "model_map_label_before_clean": model_ckpt_cut("model_map_label_before_clean", 0);
    "model_map_item_waits_pipeline": model_ckpt_cut("model_map_item_waits_pipeline", 1);
    "model_replay_stops_at_gap": test_model_replay_stops_at_gap();
    "model_open_record_durable": test_model_open_record_durable();
    "mount_no_round": test_mount_no_round();
    "mount_disable": test_mount_disable();
    default: found = 0;
  endcase
endtask
