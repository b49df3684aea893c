// Top-level tests

// Write, read back, flush, with every port rule strict
task automatic test_smoke();
  strict_all = 1;
  bring_up(small_cfg());
  hst.read(0, 0, 4);
  hst.write(0, 0, 8);
  hst.write(1, 100, 3, HintCold);
  hst.drain();
  hst.read(0, 0, 8);
  hst.read(1, 99, 5);
  hst.flush();
  hst.drain();
  check_superblocks();
endtask

// Register port: first cycle after reset, reset values, refused writes
task automatic test_reg_access();
  logic [31:0] value;
  logic [1:0] resp;
  tb_cfg_t c = small_cfg();
  strict_rule["reset_outputs"] = 1;

  // read ID in the first cycle after the reset is released
  @(negedge clk);
  hif.rst_n = 1'b0;
  wait_cycles(5);
  hif.rst_n = 1'b1;
  regs.read(RegId, value, resp, 1);
  if (value != IdValue || resp != 2'b00) tb_error($sformatf("ID=%h resp %0d in the first cycle after reset", value, resp));

  // write in the first cycle after reset
  @(negedge clk);
  hif.rst_n = 1'b0;
  wait_cycles(5);
  hif.rst_n = 1'b1;
  regs.write(RegPadTimeout, 32'd777, resp, 1);
  regs.rd(RegPadTimeout, value);
  if (resp != 2'b00 || value != 777) tb_error($sformatf("PAD_TIMEOUT=%0d resp %0d after a first-cycle write", value, resp));

  // reset values
  reset_dut();
  begin
    logic [11:0] addr[$] = '{RegGeometry, RegBlocks, RegPages, RegGcStart, RegGcReserve, RegBucketShift, RegPaceLimit,
                             RegPadTimeout, RegRetryMax, RegCkptRate, RegWlThreshold, RegMinMembers, RegPartCfg,
                             RegStatus, RegSqHead, RegCqTail};
    logic [31:0] expect_value[$] = '{32'h0000_0248, 32'd2048, 32'h0800_0800, 4, 2, 14, 4096, 4096, 3, 1, 256, 2,
                                     32'h0000_0700, 32'h0, 0, 0};
    foreach (addr[i]) begin
      regs.rd(addr[i], value);
      if (addr[i] == RegStatus) value[StatusBbtReady] = 1'b0;
      if (value != expect_value[i])
        tb_error($sformatf("register %h resets to %h, expected %h", addr[i], value, expect_value[i]));
    end
  end

  // refused accesses
  regs.read(12'hFFC, value, resp);
  if (resp != 2'b10 || value != 0) tb_error($sformatf("unmapped read: %h resp %0d", value, resp));
  regs.write(RegId, 32'h1, resp);
  if (resp != 2'b10) tb_error("write of ID not refused");
  regs.write(RegSqTail, 32'h1, resp);
  if (resp != 2'b10) tb_error("doorbell while disabled not refused");
  regs.write(RegCtrl, 1 << CtrlFormat, resp);
  if (resp != 2'b10) tb_error("FORMAT while disabled not refused");

  // configuration check: zero channels
  c.channels = 0;
  regs.wr(RegGeometry, c.channels | (c.dies << 4) | (c.planes << 8));
  regs.write(RegCtrl, 1 << CtrlEnable, resp);
  regs.rd(RegStatus, value);
  if (resp != 2'b10 || !value[StatusConfigError] || value[StatusEnabled])
    tb_error($sformatf("bad geometry: resp %0d STATUS=%h", resp, value));

  // Check the capacity example of the specification, which the space bound
  // refuses at OP_PCT 7, so its capacity is read after the refusal
  c = small_cfg();
  c.part_first = '{0, 40};
  c.part_last = '{31, 58};
  c.gc_start = 4;
  c.part_op[1] = space_op_min(c, 1);
  c.keep_op = 1;
  if (space_op_min(c, 0) != 27)
    tb_error($sformatf("space bound of the example needs %0d, expected 27", space_op_min(c, 0)));
  bring_up(c);
  regs.rd(RegPartCapacity, value);
  if (value != 53329) tb_error($sformatf("capacity example gives %0d", value));

  // refuse the example one below its bound, accept it at the bound
  c.part_op[0] = 26;
  bring_up(c);
  c.part_op[0] = 27;
  bring_up(c);

  // protected register while enabled, MOUNT and FORMAT together
  regs.write(RegGeometry, 32'h0000_0111, resp);
  if (resp != 2'b10) tb_error("protected write while enabled not refused");
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFormat) | (1 << CtrlMount), resp);
  if (resp != 2'b10) tb_error("FORMAT and MOUNT together not refused");
  regs.rd(RegGeometry, value);
  if (value != 32'h0000_0222) tb_error($sformatf("GEOMETRY=%h after a refused write", value));
  hst.write(0, 5, 2);
  hst.drain();
  hst.read(0, 4, 4);
  hst.drain();
endtask

// Every command type and every decode status
task automatic test_cmd_status();
  tb_cfg_t c = small_cfg();
  host_cmd cmd;
  c.part_enable = '{1, 0};
  bring_up(c);
  hst.write(0, 10, 4, HintDefault, StSuccess);
  hst.write(0, 20, 2, HintHot, StSuccess);
  hst.write(0, 30, 2, HintCold, StSuccess);
  hst.drain();
  hst.read(0, 8, 8, StSuccess);
  hst.trim(0, 11, 1, StSuccess);
  hst.flush(StSuccess);
  hst.drain();
  hst.read(0, 8, 8, StSuccess);

  // decode failures, in the order of the checks
  cmd = new();
  cmd.raw_opcode = 8'h09;
  cmd.expect_status = StInvalidOp;
  hst.submit(cmd);
  cmd = new();
  cmd.raw_opcode = 8'h00;
  cmd.opcode = opcode_e'(8'h00);
  cmd.expect_status = StInvalidOp;
  hst.submit(cmd);
  hst.write(0, 0, 0, 0, StInvalidField);
  hst.read(0, 0, 65537, StInvalidField);
  hst.write(0, 0, 1, 3, StInvalidField);
  cmd = new();
  cmd.opcode = OpcWrite;
  cmd.units = 1;
  cmd.buffer = BufferBase + 64'h800;
  cmd.expect_status = StInvalidField;
  hst.submit(cmd);
  cmd = new();
  cmd.opcode = OpcRead;
  cmd.units = 1;
  cmd.buffer = 64'h100_0000_0000;
  cmd.expect_status = StInvalidField;
  hst.submit(cmd);
  hst.write(1, 0, 1, 0, StPartDisabled);
  hst.read(1, 0, 1, StPartDisabled);
  hst.trim(1, 0, 1, StPartDisabled);
  hst.write(0, hst.part_capacity[0], 1, 0, StLbaRange);
  hst.read(0, hst.part_capacity[0] - 1, 2, StLbaRange);
  hst.trim(0, hst.part_capacity[0] - 10, 11, StLbaRange);
  // the LBA is a full 32-bit field, so high LBAs fail the range check
  hst.trim(0, 32'h4000_0000, 1, StLbaRange);
  hst.read(0, 32'hffff_fffe, 4, StLbaRange);
  hst.read(0, hst.part_capacity[0] - 1, 1, StSuccess);
  // a TRIM ignores BUF
  cmd = new();
  cmd.opcode = OpcTrim;
  cmd.lba = 8;
  cmd.units = 2;
  cmd.buffer = 64'hFFFF_FFFF_FFFF_F123;
  cmd.expect_status = StSuccess;
  hst.submit(cmd);
  hst.drain();
  hst.read(0, 0, 40, StSuccess);
  hst.drain();

  // MEDIA_ERROR: two members of one row uncorrectable at every level, so the
  // unit cannot be rebuilt, and one unit recovered at level 2
  begin
    int e0 = mdl_map_entry(int'(hst.part_map_base[0]) + 20);
    int e1 = mdl_map_entry(int'(hst.part_map_base[0]) + 30);
    ppa_t p0 = ppa_t'(e0[29:0]);
    ppa_t p1 = ppa_t'(e1[29:0]);
    forced_ecc[page_key(p0.ch, p0.die, p0.plane, p0.block, p0.page)] = 8;
    forced_ecc[page_key(p0.ch, p0.die, p0.plane ^ 1'b1, p0.block, p0.page)] = 8;
    forced_ecc[page_key(p1.ch, p1.die, p1.plane, p1.block, p1.page)] = 2;
    cmd = new();
    cmd.opcode = OpcRead;
    cmd.lba = 20;
    cmd.units = 1;
    cmd.expect_status = StMediaError;
    cmd.raw_opcode = 0;
    hst.submit(cmd);
    hst.read(0, 30, 2, StSuccess);
    hst.drain();
    forced_ecc.delete();
  end
  check_superblocks();
endtask

// Unmapped and trimmed units read as zeros
task automatic test_zero_reads();
  bring_up(small_cfg());
  hst.read(0, 0, 16);
  hst.read(1, 500, 3);
  hst.write(0, 0, 16);
  hst.write(1, 498, 8);
  hst.drain();
  hst.trim(0, 4, 4);
  hst.trim(0, 14, 10);
  hst.trim(1, 400, 99);
  hst.drain();
  hst.read(0, 0, 24);
  hst.read(1, 395, 20);
  hst.trim(0, 0, hst.part_capacity[0]);
  hst.drain();
  hst.read(0, 0, 16);
  hst.drain();
  check_superblocks();
endtask

// Overlapping writes, trims and reads at high depth
task automatic test_overlap();
  bring_up(small_cfg());
  random_traffic(600, 64, 8, 50, 30, 20);
  hst.drain();
  hst.read(0, 0, 64);
  hst.read(1, 0, 64);
  hst.drain();
  check_superblocks();
endtask

// FLUSH against earlier and later commands
task automatic test_flush_order();
  strict_rule["journal_slot"] = 1;
  bring_up(small_cfg());
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < 8; i++) hst.write($urandom % 2, $urandom % 2000, 1 + $urandom % 8);
    hst.trim(0, $urandom % 2000, 16);
    hst.flush();
    for (int i = 0; i < 6; i++) hst.read($urandom % 2, $urandom % 2000, 2);
    hst.write(1, 3000 + round * 8, 8);
  end
  hst.drain();
  check_superblocks();
endtask

// Several passes around both rings
task automatic test_ring_wrap();
  bring_up(small_cfg());
  for (int i = 0; i < 400; i++) begin
    if (i % 3 == 0) hst.write(i % 2, i, 1);
    else hst.read(i % 2, i + 3, 2);
  end
  hst.drain();
  check_superblocks();
endtask

// The completion ring fills while the host does not consume it
task automatic test_cq_full();
  logic [31:0] tail;
  int written;
  bring_up(small_cfg());
  hst.consume = 0;
  written = cq_write_cycles.size();
  for (int i = 0; i < 90; i++) hst.read(0, i, 1);
  for (int n = 0; n < 400 && cq_write_cycles.size() - written < RingEntries - 1; n++) wait_cycles(500);
  wait_cycles(5000);
  regs.rd(RegCqTail, tail);
  if (cq_write_cycles.size() - written != RingEntries - 1)
    tb_error($sformatf("%0d completions written into a ring with room for %0d", cq_write_cycles.size() - written,
                       RingEntries - 1));
  if (tail != RingEntries - 1) tb_error($sformatf("CQ_TAIL=%0d with the ring full", tail));
  hst.consume = 1;
  hst.drain();
  check_superblocks();
endtask

// 64 commands in flight, the 65th waits for a free slot
task automatic test_inflight64();
  logic [31:0] head;
  bring_up(small_cfg());
  t_prog = 40000;
  for (int i = 0; i < 63; i++) hst.write(0, 8 * i, 1);
  wait_cycles(3000);
  hst.write(0, 8 * 63, 1);
  wait_cycles(3000);
  regs.rd(RegSqHead, head);
  if (head != 0 || hst.completions != 0)
    tb_error($sformatf("SQ_HEAD=%0d with %0d completions, expected 64 fetched and none complete", head, hst.completions));
  hst.read(0, 1, 1);
  wait_cycles(3000);
  regs.rd(RegSqHead, head);
  if (head != 0 && hst.completions == 0) tb_error("a 65th command was fetched with 64 in flight");
  hst.drain();
  t_prog = 1500;
  hst.read(0, 0, 256);
  hst.read(0, 256, 256);
  hst.drain();
  check_superblocks();
endtask

// Heavy backpressure on DRAM and the die ports
task automatic test_backpressure();
  strict_rule["axi_outstanding"] = 1;
  dram_ready_pct = 25;
  dram_valid_pct = 30;
  die_ready_pct = 20;
  die_valid_pct = 25;
  bring_up(small_cfg());
  random_traffic(300, 512, 16, 45, 40, 10, 5);
  hst.drain(4_000_000);
  check_superblocks();
endtask

// Kill a thread of register accesses at seeded points, some inside an access.
// The next caller must get the port at once, and IRQ_ENABLE must hold the last
// write that began or the one before it, never a write taken twice or lost.
task automatic test_reg_kill_access();
  localparam int Rounds = 64;
  logic [31:0] written[2] = '{0, 0};
  int killed_busy = 0;
  bring_up(small_cfg());
  for (int round = 0; round < Rounds; round++) begin
    logic [31:0] value;
    longint unsigned start;

    // Start the accesses and kill their thread
    fork
      begin
        fork
          forever begin
            logic [31:0] id;
            written[0] = written[1];
            written[1] = ($urandom % 2) << IrqMountDone;
            regs.wr(RegIrqEnable, written[1]);
            regs.rd(RegId, id);
            if (id != IdValue) tb_error($sformatf("ID=%h", id));
          end
        join_none
        wait_cycles(1 + int'($urandom % 12));
        if (regs.busy) killed_busy++;
        disable fork;
      end
    join

    // Read back through the port the killed thread may have held
    start = cycle;
    regs.rd(RegIrqEnable, value);
    if (cycle - start > 20)
      tb_error($sformatf("round %0d: the read after the kill took %0d cycles", round, cycle - start));
    if (value != written[1] && value != written[0])
      tb_error($sformatf("round %0d: IRQ_ENABLE=%h, the last writes were %h and %h", round, value, written[0],
                         written[1]));
  end
  tb_note($sformatf("reg_kill_access: %0d of %0d threads killed while they held the port", killed_busy, Rounds));
  if (killed_busy == 0) tb_error("no thread was killed while it held the port");

  // Traffic through the same port afterwards
  regs.wr(RegIrqEnable, 0);
  random_traffic(200, 512, 8, 50, 40, 10);
  hst.drain();
  check_superblocks();
endtask

// Reset in mid-traffic, format, traffic again
task automatic test_reset_traffic();
  strict_rule["reset_outputs"] = 1;
  bring_up(small_cfg());
  fork
    begin
      fork
        random_traffic(400, 1024, 8, 50, 40, 10);
      join_none
      wait_cycles(30000 + $urandom % 20000);
      disable fork;
    end
  join
  tb_note($sformatf("reset with %0d commands in flight", hst.in_flight));
  hst.running = 0;
  bring_up(small_cfg(), 0);
  hst.read(0, 0, 64);
  random_traffic(200, 1024, 8, 50, 40, 10);
  hst.drain();
  check_superblocks();
endtask

// Read retry and uncorrectable units
task automatic test_ecc();
  ecc_retry_permille = 300;
  ecc_level_max = 3;
  bring_up(small_cfg());
  random_traffic(300, 256, 8, 40, 60, 0);
  hst.drain();
  hst.read(0, 0, 256);
  hst.drain();
  check_superblocks();
endtask

// Program failures on the way: units are written again elsewhere
task automatic test_prog_fail();
  strict_rule["write_seq"] = 1;
  strict_rule["retired_block_used"] = 1;
  bring_up(small_cfg());
  prog_fail_permille = 40;
  random_traffic(300, 2048, 16, 70, 30, 0);
  hst.drain();
  prog_fail_permille = 0;
  hst.read(0, 0, 256);
  hst.read(1, 0, 256);
  hst.drain();
  tb_note($sformatf("%0d program failures injected, %0d failed blocks journaled", stat_prog_fails,
                    mdl_sbt_retires()));
  if (stat_prog_fails != 0 && mdl_sbt_retires() == 0) tb_error("no failed block was journaled");
  check_superblocks();
endtask

// Static wear leveling: a cold range written once is moved by GC once the
// erase-count spread of the partition passes WL_THRESHOLD
task automatic test_wear_level();
  tb_cfg_t c = gc_cfg(12, 16);
  int cold;
  int hot;
  int passes;
  int erase_start[int];
  int cold_sbs[$];
  int low;
  int high;
  logic [31:0] value;
  c.wl_threshold = 2;
  gc_fast_flash();
  bring_up(c);

  // Write the cold range once in the cold stream and note where it lives
  cold = 3 * sb_capacity(0);
  hot = sb_capacity(0);
  fill_range(0, 0, cold, HintCold);
  gc_drain();
  hst.flush();
  gc_drain();
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++) begin
    regs.wr(RegSbInfoSel, sb);
    regs.rd(RegSbInfoErase, value);
    erase_start[sb] = int'(value[15:0]);
    if (mdl_sbt_count(sb) > sb_capacity(0) / 2) cold_sbs.push_back(sb);
  end
  tb_note($sformatf("wear_level: cold range of %0d units in %0d superblocks", cold, cold_sbs.size()));
  if (cold_sbs.size() < 2) tb_error("the cold range did not fill two superblocks");

  // Rewrite a hot range in the hot stream until every cold superblock has been erased
  passes = 0;
  while (passes < 60) begin
    int moved = 0;
    fill_range(0, cold, hot, HintHot);
    gc_drain();
    passes++;
    foreach (cold_sbs[i]) begin
      regs.wr(RegSbInfoSel, cold_sbs[i]);
      regs.rd(RegSbInfoErase, value);
      if (int'(value[15:0]) > erase_start[cold_sbs[i]]) moved++;
    end
    if (passes % 5 == 0)
      tb_note($sformatf("wear_level: %0d hot passes, %0d of %0d cold superblocks erased, %0d victims", passes, moved,
                        cold_sbs.size(), mdl_sbt_stat(0, 0)));
    if (moved == cold_sbs.size()) break;
  end
  hst.flush();
  gc_drain();
  wait_gc_idle();

  // Every cold superblock was moved, and the spread ends near the threshold
  low = -1;
  high = -1;
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++) begin
    logic [31:0] state;
    regs.wr(RegSbInfoSel, sb);
    regs.rd(RegSbInfoState, state);
    regs.rd(RegSbInfoErase, value);
    if (state[2:0] == SbBad) continue;
    if (low < 0 || int'(value[15:0]) < low) low = int'(value[15:0]);
    if (high < 0 || int'(value[15:0]) > high) high = int'(value[15:0]);
  end
  foreach (cold_sbs[i]) begin
    regs.wr(RegSbInfoSel, cold_sbs[i]);
    regs.rd(RegSbInfoErase, value);
    if (int'(value[15:0]) == erase_start[cold_sbs[i]])
      tb_error($sformatf("cold superblock %0d was never moved after %0d hot passes", cold_sbs[i], passes));
  end
  tb_note($sformatf("wear_level: %0d hot passes, erase counts %0d to %0d, threshold %0d", passes, low, high,
                    c.wl_threshold));
  if (high - low > c.wl_threshold + 2)
    tb_error($sformatf("erase-count spread %0d after wear leveling, threshold %0d", high - low, c.wl_threshold));
  gc_summary("wear_level", 1);
  gc_quiet_check(0, cold + hot);
endtask

// Factory bad blocks and erase failures during format
task automatic test_bad_blocks();
  tb_cfg_t c = small_cfg();
  c.min_members = 6;
  strict_rule["erase_failed_program"] = 1;
  for (int i = 0; i < 40; i++) factory_bad[block_key($urandom % 2, $urandom % 2, $urandom % 2, $urandom % 60)] = 1;
  for (int m = 0; m < 3; m++) factory_bad[block_key(m / 2, m % 2, 0, 7)] = 1;
  erase_fail_permille = 10;
  bring_up(c);
  erase_fail_permille = 0;
  tb_note($sformatf("%0d erase failures during format", stat_erase_fails));
  show_format_states();
  random_traffic(200, 4096, 32, 70, 30, 0);
  hst.drain();
  if (stat_bad_touched != 0) tb_error($sformatf("%0d operations on factory bad blocks", stat_bad_touched));
  check_superblocks();
endtask

// Writes beyond the free space complete with NO_SPACE, reads carry on
task automatic test_no_space();
  tb_cfg_t c = small_cfg();
  logic [31:0] irq;
  int written = 0;
  c.part_first = '{0, 10};
  c.part_last = '{6, 58};
  c.part_op = '{0, 7};
  c.gc_reserve = 0;

  // Keep two members of each superblock, so that the flash holds less than
  // the capacity that the space bound leaves at seven superblocks
  for (int sb = 0; sb < 7; sb++)
    for (int m = 0; m < 8; m++)
      if (m != sb % 4 && m != 4 + (sb + 1) % 4) factory_bad[block_key(m / 4, (m / 2) % 2, m % 2, sb)] = 1;
  bring_up(c);
  while (written < hst.part_capacity[0] && !hst.status_seen.exists(StNoSpace)) begin
    hst.write(0, written, hst.part_capacity[0] - written < 32 ? hst.part_capacity[0] - written : 32);
    written += 32;
  end
  hst.drain();
  if (!hst.status_seen.exists(StNoSpace)) tb_error("no NO_SPACE after filling the partition");
  regs.rd(RegIrqStatus, irq);
  if (!irq[IrqNoSpace]) tb_error("IRQ_STATUS.NO_SPACE not set");
  hst.read(0, 0, 64);
  hst.write(1, 0, 8, 0, StSuccess);
  hst.drain();
  check_superblocks();
endtask

// SEQ_APPEND partition
task automatic test_seq_append();
  tb_cfg_t c = small_cfg();
  logic [31:0] wptr;
  c.part_seq = '{0, 1};
  bring_up(c);
  hst.write(1, 0, 4, 0, StSuccess);
  hst.write(1, 4, 8, HintHot, StSuccess);
  hst.write(1, 13, 1, 0, StSeqError);
  hst.write(1, 0, 1, 0, StSeqError);
  hst.write(1, 12, 20, 0, StSuccess);
  hst.drain();
  regs.rd(RegPartWptr + PartStride, wptr);
  if (wptr != 32) tb_error($sformatf("PART_WPTR[1]=%0d, expected 32", wptr));
  hst.read(1, 0, 40);
  hst.read(0, 0, 4);
  hst.drain();
  check_superblocks();
endtask

// Host read latency from descriptor to die port on a map hit
longint unsigned latency_idle[$];
longint unsigned latency_busy[$];

task automatic measure_read(int lba, ref longint unsigned into[$]);
  int entry = mdl_map_entry(int'(hst.part_map_base[0]) + lba);
  int slot = hst.sq_tail;
  int seen = read_hdr_cycle.size();
  longint unsigned start;
  host_cmd c = new();
  c.opcode = OpcRead;
  c.lba = lba;
  c.units = 1;
  hst.submit(c);
  while (!c.done) @(negedge clk);
  for (int i = seen; i < read_hdr_cycle.size(); i++)
    if (read_hdr_ppa[i] == (entry & 32'h3fff_ffff)) begin
      start = desc_last_beat[slot];
      into.push_back(read_hdr_cycle[i] - start);
      return;
    end
  tb_error($sformatf("no READ header seen for lba %0d", lba));
endtask

task automatic test_read_latency_r7();
  longint unsigned worst;
  die_ready_pct = 100;
  die_valid_pct = 100;
  bring_up(small_cfg());
  hst.write(0, 0, 16);
  hst.drain();
  for (int i = 0; i < 16; i++) begin
    hst.read(0, i, 1);
    hst.drain();
    measure_read(i, latency_idle);
  end

  // programs on the same channel while reads run
  fork
    for (int i = 0; i < 12; i++) hst.write(1, 64 * i, 16);
    begin
      wait_cycles(3000);
      for (int i = 0; i < 16; i++) begin
        wait_cycles(200);
        measure_read(i, latency_busy);
      end
    end
  join
  worst = 0;
  foreach (latency_idle[i]) worst = latency_idle[i] > worst ? latency_idle[i] : worst;
  $display("MEASURE read_latency_r7 idle: min %0d max %0d cycles (target 10)", latency_idle.min()[0], worst);
  worst = 0;
  foreach (latency_busy[i]) worst = latency_busy[i] > worst ? latency_busy[i] : worst;
  if (latency_busy.size() != 0)
    $display("MEASURE read_latency_r7 under programs: min %0d max %0d cycles (target 10)", latency_busy.min()[0], worst);
  foreach (latency_idle[i])
    if (latency_idle[i] > 10) tb_error($sformatf("read latency %0d cycles above the 10-cycle target", latency_idle[i]));
  foreach (latency_busy[i])
    if (latency_busy[i] > 10) tb_error($sformatf("read latency under programs %0d cycles above 10", latency_busy[i]));
  hst.drain();
endtask

bit reads_on;

// Saturating reads in one partition, writes in the other complete within a bound
task automatic test_read_starve_r6();
  longint unsigned alone = 0;
  longint unsigned loaded = 0;
  longint unsigned bound;
  host_cmd probe;
  bring_up(small_cfg());
  hst.write(1, 0, 16);
  hst.drain();

  // write latency alone
  for (int i = 0; i < 4; i++) begin
    hst.write(0, 8 * i, 8);
    probe = hst.pending[$];
    hst.drain();
    alone = (probe.done_cycle - probe.submit_cycle) > alone ? (probe.done_cycle - probe.submit_cycle) : alone;
  end

  // the same writes under a read stream that keeps every die's read queue full
  reads_on = 1;
  fork
    begin
      while (reads_on) begin
        while (hst.in_flight > 56) @(negedge clk);
        hst.read(1, ($urandom % 4) * 4, 4);
      end
    end
    begin
      wait_cycles(5000);
      for (int i = 0; i < 8; i++) begin
        host_cmd w = new();
        w.opcode = OpcWrite;
        w.part = 0;
        w.lba = 100 + 8 * i;
        w.units = 8;
        hst.submit(w);
        while (!w.done && cycle - w.submit_cycle < 2_000_000) @(negedge clk);
        loaded = (w.done_cycle - w.submit_cycle) > loaded ? (w.done_cycle - w.submit_cycle) : loaded;
      end
      reads_on = 0;
    end
  join
  hst.drain();
  bound = 2 * alone + 8 * t_read;
  $display("MEASURE read_starve_r6: write latency alone %0d cycles, under saturating reads %0d cycles, bound %0d",
           alone, loaded, bound);
  if (loaded > bound) tb_error($sformatf("writes starved by reads: %0d cycles above the bound %0d", loaded, bound));
endtask

// Write throughput at the 32-die geometry, 32-unit writes beside 4 KiB writes
task automatic throughput_run(int units_per_cmd, int total, output real rate, output real util_min,
                              output real util_mean, output real util_steady);
  longint unsigned start;
  longint unsigned busy_start[MaxDies];
  int base = 0;
  int dies = cfg.channels * cfg.dies;
  bit steady_done = 0;
  real steady = 0.0;
  start = cycle;
  busy_start = stat_die_busy;
  first_host_prog_cycle = 0;

  // Measure the dies over eight program times from the first host program
  fork
    begin
      longint unsigned busy_from[MaxDies];
      wait (first_host_prog_cycle != 0);
      busy_from = stat_die_busy;
      repeat (8 * t_prog) @(negedge clk);
      for (int c = 0; c < cfg.channels; c++)
        for (int d = 0; d < cfg.dies; d++)
          steady += real'(stat_die_busy[c * MaxDiesPerCh + d] - busy_from[c * MaxDiesPerCh + d]) /
                         (8.0 * real'(t_prog) * real'(dies));
      steady_done = 1;
    end
  join_none

  for (int done = 0; done < total; done += units_per_cmd) begin
    hst.write(0, base, units_per_cmd);
    base += units_per_cmd;
  end
  hst.drain(8_000_000);
  rate = real'(total) * 64.0e6 / real'(cycle - start);

  // Die utilization: busy cycles of each die over the run, seen at the die ports
  util_min = 1.0;
  util_mean = 0.0;
  for (int c = 0; c < cfg.channels; c++) begin
    for (int d = 0; d < cfg.dies; d++) begin
      automatic int i = c * MaxDiesPerCh + d;
      automatic real util = real'(stat_die_busy[i] - busy_start[i]) / real'(cycle - start);
      util_mean += util / real'(dies);
      if (util < util_min) util_min = util;
    end
  end
  wait (steady_done);
  util_steady = steady;
  tb_note($sformatf("%0d-unit writes: %0d units in %0d cycles, %0.0f units/s, die utilization min %0.1f%% mean %0.1f%%, %0.1f%% over 8 program times from the first host program",
                    units_per_cmd, total, cycle - start, rate, 100.0 * util_min, 100.0 * util_mean,
                    100.0 * util_steady));
endtask

task automatic test_throughput_r11();
  real rate_big, rate_small;
  real util_big_min, util_big_mean, util_big_steady, util_small_min, util_small_mean, util_small_steady;
  tb_cfg_t c = wide_cfg();
  t_prog = 41943;
  t_read = 3200;
  t_erase = 3000;
  bring_up(c);
  throughput_run(32, 2048, rate_big, util_big_min, util_big_mean, util_big_steady);
  throughput_run(1, 768, rate_small, util_small_min, util_small_mean, util_small_steady);
  $display("MEASURE throughput_r11: %0.0f units/s with 32-unit writes (die utilization min %0.1f%%, mean %0.1f%%, %0.1f%% over 8 program times from the first host program), %0.0f units/s with 4 KiB writes (min %0.1f%%, mean %0.1f%%, %0.1f%%) (full program bandwidth 390,000)",
           rate_big, 100.0 * util_big_min, 100.0 * util_big_mean, 100.0 * util_big_steady, rate_small,
           100.0 * util_small_min, 100.0 * util_small_mean, 100.0 * util_small_steady);
  if (rate_big < 0.5 * 390000.0) tb_error($sformatf("32-unit write throughput %0.0f units/s below half of 390,000", rate_big));
endtask

// TRIM journals one record per mapped unit with its old PPA
task automatic test_trim_r3_records();
  int entries[64];
  int found = 0;
  strict_rule["journal_slot"] = 1;
  bring_up(small_cfg());
  for (int i = 0; i < 32; i += 4) hst.write(0, 1000 + i, 2);
  hst.drain();
  for (int i = 0; i < 32; i++) entries[i] = mdl_map_entry(int'(hst.part_map_base[0]) + 1000 + i);
  hst.trim(0, 1000, 32);
  hst.flush();
  hst.drain();
  for (int i = 0; i < 32; i++) begin
    longint key = jrnl_key(JrTrim, int'(hst.part_map_base[0]) + 1000 + i, entries[i]);
    if (entries[i] != 0) begin
      if (!jrnl_seq_of.exists(key)) tb_error($sformatf("no TRIM record for mapped lba %0d", 1000 + i));
      else found++;
    end else if (jrnl_seq_of.exists(key)) tb_error($sformatf("TRIM record for unmapped lba %0d", 1000 + i));
  end
  $display("MEASURE trim_r3_records: %0d TRIM records for 16 mapped units of a 32-unit range", found);
  hst.read(0, 1000, 32);
  hst.drain();
  check_superblocks();
endtask

// Map update rate from completion spacing, single-unit writes on a warm cache
task automatic test_update_rate();
  longint unsigned gaps[$];
  longint unsigned sum = 0;
  int first;
  tb_cfg_t c = wide_cfg();
  t_prog = 200;
  die_ready_pct = 100;
  die_valid_pct = 100;
  dram_lat_min = 40;
  dram_lat_max = 60;
  bring_up(c);

  // warm the map lines, then overwrite the same units
  for (int i = 0; i < 32; i++) hst.write(0, 32 * i, 32);
  hst.drain();
  first = cq_write_cycles.size();
  for (int i = 0; i < 1024; i++) hst.write(0, i, 1);
  hst.drain();
  for (int i = first + 1; i < cq_write_cycles.size(); i++) gaps.push_back(cq_write_cycles[i] - cq_write_cycles[i-1]);
  gaps.sort();
  foreach (gaps[i]) sum += gaps[i];
  if (gaps.size() != 0)
    $display("MEASURE update_rate: %0d completions, mean spacing %0.1f cycles, median %0d, 10th percentile %0d (target 16)",
             gaps.size() + 1, real'(sum) / gaps.size(), gaps[gaps.size() / 2], gaps[gaps.size() / 10]);
  $display("MEASURE update_rate: completion spacing includes parity reads, program issue and the completion path, so it bounds the update pipeline from above only");
endtask

// Metadata superblocks the stream must be allowed to use for a round of the
// given items: the oldest superblock, the partly filled one and the die
// programs of the round while the log is short, each superblock counted
// without one die. A batch of four copies and the journal unit it waits for
// take one die program each, for the round, eight items in flight and two
// programs open when the log goes short.
function automatic longint meta_round_sbs(tb_cfg_t c, longint unsigned items);
  longint dies = c.channels * c.dies;
  longint kept = dies - 1 - (c.planes == 1 ? 1 : 0);
  longint per_sb = kept * c.pages;
  longint programs = 2 * ((longint'(items) + 11) / 4) + 2;
  if (per_sb <= 0) return 64'h7fff_ffff;
  return (programs + per_sb - 1) / per_sb + 2;
endfunction

// Metadata superblocks a format needs for the configuration
function automatic int unsigned meta_sbs_needed(tb_cfg_t c);
  longint unsigned items = (c.blocks + 255) / 256 + 1 + (c.blocks + 511) / 512;
  longint unsigned cap;
  for (int p = 0; p < 2; p++) begin
    if (!c.part_enable[p]) continue;
    cap = capacity_at(c, p, c.part_op[p]);
    items += (c.part_last[p] - c.part_first[p] + 1) * ((c.pages + 127) / 128);
    if (cap != 0) items += (c.part_map_base[p] + cap - 1) / 1024 - c.part_map_base[p] / 1024 + 1;
  end
  return int'(meta_round_sbs(c, items));
endfunction

// Smallest metadata range whose stream holds the needed superblocks beside the
// reserve and the restart room
function automatic int unsigned meta_range_min(int unsigned needed);
  return needed + 2;
endfunction

// Format refused with one metadata superblock too few, accepted at the minimum
task automatic test_fmt_meta_range();
  tb_cfg_t c = small_cfg();
  logic [31:0] value;
  logic [1:0] resp;
  int unsigned needed;
  int unsigned range;
  c.ckpt_rate = 8;
  c = fit_space_bound(c);
  needed = meta_sbs_needed(c);
  range = meta_range_min(needed);
  tb_note($sformatf("metadata range: %0d superblocks needed, smallest range %0d", needed, range));
  if (needed != 3) tb_error($sformatf("small geometry needs %0d metadata superblocks, expected 3", needed));

  // Refuse one superblock short
  c.meta_first = c.meta_last - range + 2;
  cfg = c;
  reset_dut();
  poll_status(StatusBbtReady, 1, 20000, "bad-block table clear");
  write_config(c);
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFormat), resp);
  regs.rd(RegStatus, value);
  if (resp != 2'b10 || !value[StatusConfigError] || value[StatusEnabled] || value[StatusSpaceError+:2] != 2'b00)
    tb_error($sformatf("format with %0d metadata superblocks: resp %0d, STATUS=%h", range - 1, resp, value));
  else tb_note("format refused one superblock short");

  // Format at the minimum, then traffic
  c.meta_first = c.meta_last - range + 1;
  bring_up(c);
  tb_note($sformatf("format accepted with metadata %0d to %0d", c.meta_first, c.meta_last));
  hst.write(0, 0, 8);
  hst.write(1, 100, 3, HintCold);
  hst.drain();
  hst.read(0, 0, 8);
  hst.read(1, 99, 5);
  hst.flush();
  hst.drain();
  check_superblocks();
endtask

task automatic run_test(string name);
  knobs_default();

  // Check every superblock table copy against the journal in every test
  strict_rule["ckpt_table"] = 1;

  case (name)
    "smoke": test_smoke();
    "fmt_meta_range": test_fmt_meta_range();
    "reg_access": test_reg_access();
    "cmd_status": test_cmd_status();
    "zero_reads": test_zero_reads();
    "overlap": test_overlap();
    "flush_order": test_flush_order();
    "ring_wrap": test_ring_wrap();
    "cq_full": test_cq_full();
    "inflight64": test_inflight64();
    "backpressure": test_backpressure();
    "reset_traffic": test_reset_traffic();
    "reset_traffic_12": test_reset_traffic();
    "reg_kill_access": test_reg_kill_access();
    "reset_port_idle": test_reset_port_idle();
    "ecc": test_ecc();
    "pad_rebuild": test_pad_rebuild();
    "prog_fail": test_prog_fail();
    "wear_level": test_wear_level();
    "bad_blocks": test_bad_blocks();
    "no_space": test_no_space();
    "seq_append": test_seq_append();
    "read_latency_r7": test_read_latency_r7();
    "read_starve_r6": test_read_starve_r6();
    "throughput_r11": test_throughput_r11();
    "trim_r3_records": test_trim_r3_records();
    "update_rate": test_update_rate();
    "wear_idle_stop": test_wear_idle_stop();
    "gc_start_below_two": test_gc_start_below_two();
    "space_open_nospace": test_space_open_nospace();
    default: begin
      bit found = 0;
      run_gc_test(name, found);
      if (!found) run_recovery_test(name, found);
      if (!found) run_fault_test(name, found);
      if (!found) run_mount_test(name, found);
      if (!found) run_cut_test(name, found);
      if (!found) run_recovery2_test(name, found);
      if (!found) run_mount_full_test(name, found);
      if (!found) run_metalog_test(name, found);
      if (!found) run_metalog2_test(name, found);
      if (!found) run_gc_pf_test(name, found);
      if (!found) run_pf_rules_test(name, found);
      if (!found) run_space2_test(name, found);
      if (!found) run_ckpt_table_test(name, found);
      if (!found) run_metalog3_test(name, found);
      if (!found) run_reserve_test(name, found);
      if (!found) run_holdrun_test(name, found);
      if (!found) run_logroom_test(name, found);
      if (!found) run_holdcut_test(name, found);
      if (!found) run_lostdie_log_test(name, found);
      if (!found) run_jcost_test(name, found);
      if (!found) run_holdrun2_test(name, found);
      if (!found) tb_error($sformatf("unknown test %s", name));
    end
  endcase
endtask
