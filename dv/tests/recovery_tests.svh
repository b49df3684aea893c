// Power-fail and recovery tests

localparam int unsigned StatusPowerFail = 5;
localparam int unsigned PowerFailBound = 64_000;

function automatic void pf_monitor_clear();
  pf_raised = 0;
  pf_programs = 0;
  pf_last_unit_cycle = 0;
  pf_late_programs = 0;
  pf_headers.delete();
  pf_header_ch.delete();
  pf_units.delete();
  for (int c = 0; c < MaxChannels; c++) begin
    pf_owed_beats[c].delete();
    pf_owed_pf[c].delete();
  end
endfunction

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------

// Small geometry with a partition large enough for a 65,536-unit TRIM
function automatic tb_cfg_t trim_cfg();
  tb_cfg_t c = small_cfg();
  c.part_last = '{44, 58};
  c.part_first = '{0, 45};
  return c;
endfunction

// Full die count with five metadata superblocks and no checkpoint credit. With
// two, the log is short of space from the start, and the checkpoint copies that
// wait for JRNL_DURABLE pad the open journal unit, so the ring never holds 768
// records.
function automatic tb_cfg_t wide_ring_cfg();
  tb_cfg_t c = wide_cfg();
  c.part_last = '{6, 13};
  c.meta_first = 14;
  c.ckpt_rate = 0;
  return c;
endfunction

task automatic raise_power_fail();
  @(negedge clk);
  hif.pwr_fail = 1'b1;
  pf_edge_cycle = cycle;
  pf_raised = 1;
  tb_note("pwr_fail_i raised");
endtask

// Wait until the journal head stops while at least min_off records are off flash
task automatic wait_ring_full(int min_off, int limit);
  logic [31:0] head;
  logic [31:0] durable;
  logic [31:0] last_head = 0;
  int still = 0;
  int waited = 0;
  while (still < 4) begin
    wait_cycles(500);
    waited += 500;
    regs.rd(RegJrnlHead, head);
    regs.rd(RegJrnlDurable, durable);
    if (head == last_head && int'(head - durable) >= min_off) still++;
    else still = 0;
    last_head = head;
    if (waited > limit) begin
      tb_error($sformatf("journal never filled: head %0d durable %0d after %0d cycles", head, durable, waited));
      return;
    end
  end
  tb_note($sformatf("journal full: head %0d durable %0d, %0d records off flash", head, durable, head - durable));
endtask

// Wait for the power-fail program, then check its timing and contents
task automatic check_power_fail_flush(string label);
  logic [31:0] value;
  logic [31:0] head;
  longint unsigned first_seen[$];
  int journal_units = 0;
  longint unsigned covered_to;
  bit journal_done = 0;

  longint ring_last;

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

  // Journal units first, in sequence order, then pads
  foreach (pf_units[i]) begin
    oob_t oob = pf_units[i].oob;
    if (oob.kind == OobJournal) begin
      logic [127:0] word;
      jrec_t rec;
      if (journal_done) tb_error($sformatf("%s: journal unit after a pad in the power-fail program", label));
      if (pf_units[i].addr < JournalRing || pf_units[i].addr >= JournalRing + 16384 || pf_units[i].addr[11:0] != 0)
        tb_error($sformatf("%s: journal unit at %h, outside the ring", label, pf_units[i].addr));
      tb_dram_rd128(longint'(pf_units[i].addr), word);
      rec = jrec_t'(word);
      if (rec.seq != oob.word)
        tb_error($sformatf("%s: journal unit at %h starts with record %0d, OOB says %0d", label, pf_units[i].addr,
                           rec.seq, oob.word));
      if (journal_units != 0 && longint'(oob.word) <= longint'(first_seen[$]))
        tb_error($sformatf("%s: journal units out of sequence order", label));
      first_seen.push_back(oob.word);
      journal_units++;
    end else if (oob.kind == OobPad) begin
      journal_done = 1;
    end else begin
      tb_error($sformatf("%s: unit of kind %s in the power-fail program", label, oob.kind.name()));
    end
  end

  // The units cover every record written to the ring that was not yet on flash
  ring_last = jrnl_last_seq;
  regs.rd(RegJrnlHead, head);
  if (longint'(head) != ring_last + 1)
    tb_error($sformatf("%s: JRNL_HEAD %0d, the ring holds records up to %0d", label, head, ring_last));
  if (journal_units == 0) begin
    tb_error($sformatf("%s: no journal unit in the power-fail program", label));
  end else begin
    covered_to = first_seen[0];
    foreach (first_seen[i]) begin
      if (first_seen[i] > covered_to) tb_error($sformatf("%s: gap before journal unit %0d", label, first_seen[i]));
      covered_to = first_seen[i] + 256;
    end
    if (covered_to < longint'(head))
      tb_error($sformatf("%s: power-fail units end at record %0d, head is %0d", label, covered_to, head));
  end
  $display("MEASURE %s: %0d journal units (records from %0d) and %0d pads in the power-fail program to block %0d",
           label, journal_units, journal_units != 0 ? first_seen[0] : 0, pf_units.size() - journal_units,
           pf_headers.size() != 0 ? pf_headers[0].block : 0);
  if (pf_headers.size() != 0 && (pf_headers[0].page != 0 || pf_headers[0].block < cfg.meta_first ||
                                 pf_headers[0].block > cfg.meta_last))
    tb_error($sformatf("%s: power-fail program to block %0d page %0d", label, pf_headers[0].block,
                       pf_headers[0].page));

  // The warning is visible in the registers
  regs.rd(RegStatus, value);
  if (!value[StatusPowerFail]) tb_error($sformatf("%s: STATUS=%h without POWER_FAIL", label, value));
  regs.rd(RegIrqStatus, value);
  if (!value[IrqPowerFail]) tb_error($sformatf("%s: IRQ_STATUS=%h without POWER_FAIL", label, value));
endtask

// Cut power after the flush and forget the commands in flight
task automatic cut_power();
  wait_cycles(200);
  hst.running = 0;
  reset_dut();
  hif.pwr_fail = 1'b0;
  hst.reset_state();
  pf_raised = 0;
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// Power fail with the journal ring full and the update pipeline stalled on it
task automatic test_pf_r9_full_ring(tb_cfg_t c, string label);
  int unsigned done_before;
  strict_rule["journal_slot"] = 1;
  strict_rule["write_seq"] = 1;
  pf_monitor_clear();

  // No timeout pads, so the three units of the ring fill completely
  c.pad_timeout = 60_000;
  bring_up(c);

  // Map 1,024 units, then hold every program that starts from now on
  for (int i = 0; i < 1024; i += 32) hst.write(0, i, 32);
  hst.flush();
  hst.drain();
  t_prog = 50_000_000;
  tb_note("programs now hold their die");

  // TRIM records fill the ring, and the update pipeline waits for space
  hst.trim(0, 0, 1024);
  wait_ring_full(768, 200_000);
  if (hst.in_flight == 0) tb_error($sformatf("%s: the TRIM completed, so no update waits for journal space", label));
  done_before = hst.completions;
  raise_power_fail();
  check_power_fail_flush(label);
  wait_cycles(2000);
  if (hst.completions != done_before)
    tb_error($sformatf("%s: %0d commands completed after pwr_fail_i", label, hst.completions - done_before));
  cut_power();
endtask

// Power fail in the middle of a 65,536-unit TRIM
task automatic test_pf_r3_trim();
  logic [31:0] head_early;
  logic [31:0] head_late;
  logic [31:0] sq_head;
  int unsigned done_before;
  tb_cfg_t c = trim_cfg();
  strict_rule["journal_slot"] = 1;
  strict_rule["write_seq"] = 1;
  c.pad_timeout = 60_000;
  pf_monitor_clear();
  bring_up(c);

  // Mapped units spread over the range
  for (int i = 0; i < 64; i++) hst.write(0, i * 1000, 8);
  hst.flush();
  hst.drain();

  // Cut the TRIM part way, then check that nothing more is fetched or recorded
  hst.trim(0, 0, 65536);
  wait_cycles(30_000 + $urandom % 20_000);
  done_before = hst.completions;

  // Flush against the slowest DRAM and die ports the models allow
  dram_lat_min = 100;
  dram_lat_max = 100;
  dram_ready_pct = 30;
  die_ready_pct = 30;
  raise_power_fail();
  hst.read(0, 0, 4);
  check_power_fail_flush("pf_r3_trim");
  regs.rd(RegJrnlHead, head_early);
  regs.rd(RegSqHead, sq_head);
  wait_cycles(5000);
  regs.rd(RegJrnlHead, head_late);
  if (head_late != head_early) tb_error($sformatf("journal head moved from %0d to %0d after the flush", head_early, head_late));
  if (hst.completions != done_before) tb_error("a command completed after pwr_fail_i");
  if (sq_head == hst.sq_tail) tb_error("a descriptor was fetched after pwr_fail_i");
  $display("MEASURE pf_r3_trim: TRIM cut after %0d records, uncompleted", head_early);
  cut_power();
endtask

// Power fail when the metadata stream holds only the format's copies of the
// tables, so the flush opens the superblock after the first one
task automatic test_pf_fresh_meta();
  tb_cfg_t c = small_cfg();
  strict_rule["journal_slot"] = 1;
  strict_rule["write_seq"] = 1;
  pf_monitor_clear();
  c.pad_timeout = 60_000;
  bring_up(c);

  // The write's superblock open record is appended, and its units wait for it to become durable
  hst.write(0, 100, 8);
  wait_cycles(3000);
  raise_power_fail();
  check_power_fail_flush("pf_fresh_meta");
  if (pf_headers.size() != 0 && pf_headers[0].block != cfg.meta_first + 1)
    tb_error($sformatf("power-fail program to block %0d, the superblock after the format's copies is %0d",
                       pf_headers[0].block, cfg.meta_first + 1));
  cut_power();
endtask

// Release a reset that is already asserted with a read of ID and a doorbell
// presented, and check that both are taken at the second edge after it
task automatic release_with_access(output int edges);
  bit ar_seen = 0;
  bit aw_seen = 0;
  bit w_seen = 0;
  bit r_seen = 0;
  bit b_seen = 0;
  edges = 0;
  regs.hold();
  hif.axil_req = '0;
  wait_cycles(10);
  hif.axil_req.ar_addr = RegId;
  hif.axil_req.ar_valid = 1'b1;
  hif.axil_req.r_ready = 1'b1;
  hif.axil_req.aw_addr = RegSqTail;
  hif.axil_req.aw_valid = 1'b1;
  hif.axil_req.w_data = 32'd5;
  hif.axil_req.w_strb = 4'hf;
  hif.axil_req.w_valid = 1'b1;
  hif.axil_req.b_ready = 1'b1;
  hif.rst_n = 1'b1;

  // Sample at falling edges: a handshake seen here happens at the next rising edge
  while (!(r_seen && b_seen) && edges < 20) begin
    bit ar_now = hif.axil_req.ar_valid && hif.axil_rsp.ar_ready;
    bit aw_now = hif.axil_req.aw_valid && hif.axil_rsp.aw_ready;
    bit w_now = hif.axil_req.w_valid && hif.axil_rsp.w_ready;
    bit r_now = hif.axil_req.r_ready && hif.axil_rsp.r_valid;
    bit b_now = hif.axil_req.b_ready && hif.axil_rsp.b_valid;
    if (edges == 0 && (hif.axil_rsp.ar_ready || hif.axil_rsp.aw_ready || hif.axil_rsp.w_ready))
      tb_error("register port ready before the first edge after reset");
    if (r_now && (hif.axil_rsp.r_data != IdValue || hif.axil_rsp.r_resp != 2'b00))
      tb_error($sformatf("ID read after reset: %h response %0d", hif.axil_rsp.r_data, hif.axil_rsp.r_resp));
    if (b_now && !(aw_seen && w_seen)) tb_error("B before the doorbell write was accepted");
    if (b_now && hif.axil_rsp.b_resp != 2'b10)
      tb_error($sformatf("doorbell after reset answered %0d, a disabled block refuses it", hif.axil_rsp.b_resp));
    @(negedge clk);
    edges++;
    if (ar_now) begin
      ar_seen = 1;
      hif.axil_req.ar_valid = 1'b0;
      if (edges != 2) tb_error($sformatf("AR accepted at edge %0d after reset, expected the second", edges));
    end
    if (aw_now) begin
      aw_seen = 1;
      hif.axil_req.aw_valid = 1'b0;
      if (edges != 2) tb_error($sformatf("AW accepted at edge %0d after reset, expected the second", edges));
    end
    if (w_now) begin
      w_seen = 1;
      hif.axil_req.w_valid = 1'b0;
    end
    if (r_now) begin
      r_seen = 1;
      hif.axil_req.r_ready = 1'b0;
    end
    if (b_now) begin
      b_seen = 1;
      hif.axil_req.b_ready = 1'b0;
    end
  end
  if (!(r_seen && b_seen)) tb_error("register accesses after reset never finished");
  hif.axil_req = '0;
  regs.busy = 0;
endtask

// Reset in traffic, then a register read and a doorbell in the first cycle after it
task automatic test_reset_first_access();
  logic [31:0] value;
  int edges;
  strict_rule["reset_outputs"] = 1;
  bring_up(small_cfg());
  fork
    begin
      fork
        random_traffic(400, 1024, 8, 50, 40, 10);
      join_none
      wait_cycles(20_000 + $urandom % 20_000);
      disable fork;
    end
  join
  tb_note($sformatf("reset with %0d commands in flight", hst.in_flight));
  hst.running = 0;

  // Hold reset, release it at a falling edge with both accesses already presented
  @(negedge clk);
  hif.rst_n = 1'b0;
  release_with_access(edges);
  $display("MEASURE reset_first_access: read and doorbell presented at release, both answered within %0d edges", edges);
  hst.reset_state();

  // The block comes up idle and disabled
  for (int i = 0; i < 3000; i++) begin
    @(negedge clk);
    if (|{die_req_valid, die_unit_valid} || m_axi_req.aw_valid || m_axi_req.ar_valid || m_axi_req.w_valid ||
        m_axi_par_req.aw_valid || m_axi_par_req.ar_valid || hif.irq)
      tb_error("activity on a port of the block after reset");
  end
  regs.rd(RegStatus, value);
  if ((value & ~(32'd1 << StatusBbtReady)) != 0) tb_error($sformatf("STATUS=%h after reset", value));
  regs.rd(RegSqHead, value);
  if (value != 0) tb_error($sformatf("SQ_HEAD=%0d after reset", value));
  regs.rd(RegSqTail, value);
  if (value != 0) tb_error($sformatf("SQ_TAIL=%0d after reset, the refused doorbell must not set it", value));
  regs.rd(RegJrnlHead, value);
  if (value != 0) tb_error($sformatf("JRNL_HEAD=%0d after reset", value));
  regs.rd(RegIrqStatus, value);
  if (value != 0) tb_error($sformatf("IRQ_STATUS=%h after reset", value));

  // Format again and carry on
  bring_up(small_cfg(), 0);
  random_traffic(100, 1024, 8, 50, 40, 10);
  hst.drain();
  check_superblocks();
endtask

// Metadata log under traffic. Five metadata superblocks with two good members
// each hold 256 units apiece, so the log must erase and reuse them. Small
// partitions keep a checkpoint round at 57 items.
task automatic test_ckpt_log_wrap();
  tb_cfg_t c = small_cfg();
  int erases_start;
  int meta_erases;
  c.part_first = '{0, 10};
  c.part_last = '{9, 19};
  c.ckpt_rate = 15;
  for (int sb = c.meta_first; sb <= c.meta_last; sb++)
    for (int ch = 0; ch < 2; ch++)
      for (int d = 0; d < 2; d++)
        for (int p = 0; p < 2; p++)
          if (ch != 0 || d != 0) factory_bad[block_key(ch, d, p, sb)] = 1;
  bring_up(c);
  ckpt_pace_clear();
  ckpt_pace_name = "ckpt_log_wrap";
  ckpt_meta_lo = c.meta_first;
  ckpt_meta_hi = c.meta_last;
  erases_start = stat_erases;
  for (int batch = 0; batch < 120 && (stat_erases - erases_start) < 4; batch++) begin
    random_traffic(40, 1024, 8, 60, 30, 5, 5);
    hst.drain();
    tb_note($sformatf("batch %0d: %0d metadata erases, %0d journal records", batch, stat_erases - erases_start,
                      jrnl_records));
  end
  meta_erases = stat_erases - erases_start;
  for (int p = 0; p < 2; p++)
    for (int lba = 0; lba < 1024; lba += 64) hst.read(p, lba, 64);
  hst.drain();
  check_superblocks();
  tb_note($sformatf("%0d metadata superblock erases, %0d map segments with %0d entries and %0d superblock table segments checked",
                    meta_erases, ckpt_map_checked, ckpt_entries_checked, ckpt_sbt_checked));
  if (ckpt_map_checked == 0 || ckpt_entries_checked == 0) tb_error("no map segment checked");
  if (ckpt_sbt_checked == 0) tb_error("no superblock table segment checked");
  if (meta_erases < 4) tb_error($sformatf("metadata range reclaimed only %0d times", meta_erases));
endtask

// Metadata log with a round longer than eight metadata superblocks, in the
// smallest range that a format accepts. Three-page superblocks on two
// single-die channels give metadata superblocks of 36 units, which the format
// counts as 12 after the loss of a die. The format counts a copy as one unit
// per plane, so a round of 156 items over 150 data superblocks needs a range
// of 31 and spans about nine real superblocks. Ranges above 33 are refused,
// which caps the data superblocks near 160. Seven sequential passes wrap the
// metadata range. Three pages need OP_PCT 48 under the space bound.
task automatic test_ckpt_long_round();
  tb_cfg_t c = long_wait_cfg();
  int meta_erases;
  int capacity;
  int sbs = 150;
  int passes = 7;
  int unsigned range;
  void'($value$plusargs("SBS=%d", sbs));
  void'($value$plusargs("PASSES=%d", passes));
  c.pages = 3;
  c.part_op = '{50, 50};
  c.ckpt_rate = 15;
  c.part_last = '{sbs - 1, sbs - 1};
  c.meta_first = sbs;

  // Take the smallest range, counted again for the table segments it adds
  range = 4;
  for (int i = 0; i < 3; i++) begin
    c.blocks = sbs + range;
    range = meta_range_min(meta_sbs_needed(c));
  end
  c.blocks = sbs + range;
  c.meta_last = sbs + range - 1;
  tb_note($sformatf("ckpt_long_round: %0d data superblocks, metadata range of %0d (%0d needed)", sbs, range,
                    meta_sbs_needed(c)));
  if (range > 33) tb_error($sformatf("a range of %0d superblocks is past what a format accepts", range));
  t_prog = 200;
  t_read = 50;
  t_erase = 300;
  dram_ready_pct = 100;
  dram_valid_pct = 100;
  bring_up(c);
  ckpt_pace_clear();
  ckpt_pace_name = "ckpt_long_round";
  ckpt_meta_lo = c.meta_first;
  ckpt_meta_hi = c.meta_last;
  capacity = int'(hst.part_capacity[0]);
  for (int pass = 0; pass < passes; pass++) begin
    for (int first = 0; first < capacity; first += 2048) begin
      fill_range(0, first, capacity - first < 2048 ? capacity - first : 2048);
      tb_note($sformatf("pass %0d: %0d of %0d units submitted, %0d metadata erases", pass,
                        first + 2048 < capacity ? first + 2048 : capacity, capacity, ckpt_meta_erases));
    end
    gc_drain(20_000_000);
  end
  meta_erases = int'(ckpt_meta_erases);
  for (int lba = 0; lba < capacity; lba += 997) hst.read(0, lba, 1);
  hst.drain();
  check_superblocks();
  tb_note($sformatf("ckpt_long_round: %0d units written %0d times, %0d metadata erases after the format", capacity,
                    passes, meta_erases));
  if (meta_erases < int'(range) * c.channels * c.dies)
    tb_error($sformatf("only %0d erases, the metadata range did not wrap", meta_erases));
endtask

// Mount directory: after flushed traffic and a cut, a mount finds an intact copy
// of every item and enters it in the recovery directory with a label that was
// durable before the cut
task automatic check_directory_slot(longint addr, int unsigned durable, string what);
  bit [127:0] slot;
  tb_dram_rd128(addr, slot);
  if (!slot[31]) tb_error($sformatf("%s: no intact copy entered in the directory", what));
  else if (slot[63:32] > durable)
    tb_error($sformatf("%s: label %0d past the durable pointer %0d", what, slot[63:32], durable));
endtask

task automatic test_mount_directory();
  tb_cfg_t c = small_cfg();
  logic [31:0] value;
  logic [31:0] durable;
  logic [1:0] resp;
  longint unsigned start;
  int slot;
  int ckpt_units;
  int victims_before;
  int unsigned items;
  bring_up(c);
  c = cfg;
  items = round_items(c);

  // One journal unit per FLUSH gives the checkpoint a credit, so flush until a
  // whole round and some more are on flash
  ckpt_units = 0;
  for (int i = 0; i < 4000 && ckpt_units < items + 20; i++) begin
    hst.write(i % 2, (i * 37) % 2000, 1 + i % 4);
    hst.flush();
    if (i % 20 == 19) begin
      hst.drain();
      regs.rd(12'h218, value);
      ckpt_units += value;
    end
    if (i % 100 == 99) tb_note($sformatf("%0d flushes, %0d checkpoint units", i + 1, ckpt_units));
  end
  hst.drain();
  if (ckpt_units < items + 20)
    tb_error($sformatf("only %0d checkpoint units written, the round has %0d items", ckpt_units, items));
  regs.rd(RegJrnlDurable, durable);
  tb_note($sformatf("durable pointer %0d before the cut", durable));
  cut_power();

  // Same configuration, then mount
  poll_status(StatusBbtReady, 1, 20000, "bad-block table clear");
  write_config(c);
  regs.wr(RegIrqEnable, 1 << IrqMountDone);
  victims_before = victim_log.size();
  mdl_sbt_mounting(1);
  mount_irq_armed = 1;
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlMount), resp);
  if (resp != 2'b00) tb_error("enable with mount refused");
  start = cycle;

  // Hold the model to the mount's victim rule until the interrupt marks READY
  while (mount_irq_armed && cycle - start < 3_000_000) @(negedge clk);
  mdl_sbt_mounting(0);
  if (mount_irq_armed) tb_error("mount did not finish");
  mount_irq_armed = 0;
  regs.rd(RegIrqStatus, value);
  if (!value[IrqMountDone]) tb_error($sformatf("IRQ_STATUS=%h after the mount, MOUNT_DONE clear", value));
  regs.wr(RegIrqStatus, 32'hffff_ffff);
  regs.wr(RegIrqEnable, 0);
  regs.rd(RegStatus, value);
  tb_note($sformatf("mount finished, STATUS=%h, %0d victims collected before READY", value,
                    victim_log.size() - victims_before));
  if (!value[StatusReady] || value[StatusMountError]) tb_error($sformatf("mount failed: STATUS=%h", value));
  $display("MEASURE mount_directory: mount of %0d metadata superblocks ended after %0d cycles",
           c.meta_last - c.meta_first + 1, cycle - start);

  // Every item of the round has a slot
  check_directory_slot(ScratchBase + 64'h41_0000, durable, "superblock table segment 0");
  check_directory_slot(ScratchBase + 64'h41_0000 + 16 * 8, durable, "partition state");
  check_directory_slot(ScratchBase + 64'h41_0000 + 16 * 9, durable, "bad-block table segment 0");
  for (int p = 0; p < 2; p++)
    for (int sb = c.part_first[p]; sb <= c.part_last[p]; sb++)
      check_directory_slot(ScratchBase + 64'h48_0000 + 16 * (16 * sb), durable,
                           $sformatf("bitmap of superblock %0d", sb));
  slot = 0;
  for (int p = 0; p < 2; p++) begin
    int first = c.part_map_base[p] / 1024;
    int last = (c.part_map_base[p] + capacity_of(c, p) - 1) / 1024;
    for (int s = first; s <= last; s++) begin
      check_directory_slot(ScratchBase + 64'h100_0000 + 16 * s, durable, $sformatf("map segment %0d", s));
      slot++;
    end
  end
  tb_note($sformatf("%0d map slots checked", slot));

  // Compare the table with the model once GC has settled
  wait_journal_quiet();
  check_superblocks(0, 1);
endtask

task automatic run_recovery_test(string name, output bit found);
  found = 1;
  case (name)
    "pf_r9_full_ring": test_pf_r9_full_ring(small_cfg(), "pf_r9_full_ring");
    "pf_r9_full_ring_wide": test_pf_r9_full_ring(wide_ring_cfg(), "pf_r9_full_ring_wide");
    "pf_r3_trim": test_pf_r3_trim();
    "pf_fresh_meta": test_pf_fresh_meta();
    "reset_first_access": test_reset_first_access();
    "ckpt_log_wrap": test_ckpt_log_wrap();
    "ckpt_long_round": test_ckpt_long_round();
    "mount_directory": test_mount_directory();
    default: found = 0;
  endcase
endtask

`include "mount_tests.svh"
