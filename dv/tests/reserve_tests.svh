// Power-fail reserve at the smallest metadata range

localparam int unsigned RsvWindow = 256;
localparam int unsigned RsvPadTimeout = 64;
localparam int unsigned RsvWarnLimit = 1_500_000;
localparam int unsigned RsvRefusalQuiet = 2_000;

// Metadata blocks seen on the die ports: planes erased and not programmed
// since, the erase batch of each superblock, and the power-fail program
bit              rsv_watching;
bit              rsv_clean[int];
die_req_t        rsv_tag_hdr[MaxChannels][1 << DieTagWidth];
int unsigned     rsv_erase_sent[int];
int unsigned     rsv_erase_open[int];
longint unsigned rsv_erase_start[int];
int unsigned     rsv_erase_batches;
int              rsv_erase_block = -1;
int              rsv_pf_block = -1;
int unsigned     rsv_pf_dirty;
int unsigned     rsv_held_breaks;

// ---------------------------------------------------------------------------
// Configuration and the format rule
// ---------------------------------------------------------------------------

// Shapes: 0 the small test geometry, 1 the full die count with 16 pages, 2 the
// small geometry with 16 pages. The partitions are fixed, so that only
// META_SB.FIRST moves with the range.
function automatic tb_cfg_t rsv_cfg(int shape, int unsigned range);
  tb_cfg_t c;
  c.channels = 2;
  c.dies = 2;
  c.planes = 2;
  c.blocks = 64;
  c.pages = 64;
  c.part_first = '{0, 30};
  c.part_last = '{29, 58};
  if (shape == 1) begin
    c.channels = 8;
    c.dies = 4;
    c.blocks = 19;
    c.pages = 16;
    c.part_first = '{0, 7};
    c.part_last = '{6, 13};
  end else if (shape == 2) begin
    c.blocks = 29;
    c.pages = 16;
    c.part_first = '{0, 12};
    c.part_last = '{11, 23};
  end
  c.meta_last = c.blocks - 1;
  c.meta_first = c.blocks - int'(range);
  c.part_enable = '{1, 1};
  c.part_seq = '{0, 0};
  c.part_op = '{7, 7};
  c.part_map_base = '{0, 32'h0010_0000};
  c.gc_start = 2;
  c.gc_reserve = 1;
  c.pad_timeout = 512;
  c.retry_max = 3;
  c.min_members = 2;
  c.ckpt_rate = 1;
  c.part_policy = '{0, 0};
  c.bucket_shift = 14;
  c.pace_limit = 4096;
  c.wl_threshold = 256;
  c.keep_op = 0;
  return c;
endfunction

// Whether FORMAT must accept the range, with the reserve and the room held
// back in every range: stream = R - 2 >= K
function automatic bit rsv_rule_holds(tb_cfg_t c);
  longint members = c.channels * c.dies * c.planes;
  longint sb_units = (members - 1) * c.pages * 4;
  longint range = c.meta_last - c.meta_first + 1;
  longint least = c.min_members > 2 ? c.min_members : 2;
  return members - c.planes >= least && range - 2 >= ml2_round_sbs(c) && range <= 33 &&
         range * sb_units < (1 << 23);
endfunction

// Smallest range of a shape that the rule accepts, 0 when none does
function automatic int unsigned rsv_range_min(int shape);
  for (int unsigned range = 1; range <= 33; range++) begin
    tb_cfg_t c = rsv_cfg(shape, range);
    if (c.meta_first <= c.part_last[1]) break;
    if (rsv_rule_holds(c)) return range;
  end
  return 0;
endfunction

function automatic string rsv_describe(tb_cfg_t c);
  return $sformatf("%0d channels, %0d dies, %0d planes, %0d blocks of %0d pages, metadata %0d to %0d, partitions %0d to %0d and %0d to %0d, CKPT_RATE %0d, PAD_TIMEOUT %0d",
                   c.channels, c.dies, c.planes, c.blocks, c.pages, c.meta_first, c.meta_last, c.part_first[0],
                   c.part_last[0], c.part_first[1], c.part_last[1], c.ckpt_rate, c.pad_timeout);
endfunction

// ---------------------------------------------------------------------------
// Port monitor
// ---------------------------------------------------------------------------

// Good members of a metadata superblock
function automatic int unsigned rsv_members(int block);
  return $countones(expected_mask(block));
endfunction

// An erase batch of the superblock has members still queued or in flight
function automatic bit rsv_erasing(int block);
  return rsv_erase_sent.exists(block) && (rsv_erase_sent[block] < rsv_members(block) || rsv_erase_open[block] != 0);
endfunction

function automatic void rsv_header(int c, die_req_t h);
  int block = int'(h.block);
  rsv_tag_hdr[c][h.tag] = h;
  if (!cut_is_meta(block) || !(h.op inside {DieErase, DieProgram})) return;

  // Open an erase batch at its first header
  if (h.op == DieErase) begin
    if (!rsv_erasing(block)) begin
      rsv_erase_sent[block] = 0;
      rsv_erase_open[block] = 0;
      rsv_erase_start[block] = cycle;
      rsv_erase_block = block;
      rsv_erase_batches++;
    end
    rsv_erase_sent[block] += $countones(h.plane_mask);
    rsv_erase_open[block]++;
  end

  // Judge the place of the power-fail program before its planes are marked
  for (int p = 0; p < MaxPlanes; p++) begin
    int key = block_key(c, int'(h.die), p, block);
    if (!h.plane_mask[p]) continue;
    if (h.op == DieProgram && h.pf && rsv_pf_block < 0 && !(rsv_clean.exists(key) && rsv_clean[key])) rsv_pf_dirty++;
    rsv_clean[key] = 0;
  end
  if (h.op == DieProgram && h.pf && rsv_pf_block < 0) rsv_pf_block = block;
endfunction

function automatic void rsv_response(int c, die_rsp_t r);
  die_req_t h = rsv_tag_hdr[c][r.tag];
  int block = int'(h.block);
  if (h.op != DieErase || !cut_is_meta(block)) return;
  if (rsv_erase_open.exists(block) && rsv_erase_open[block] != 0) rsv_erase_open[block]--;
  if (r.status != DieOk) return;
  for (int p = 0; p < MaxPlanes; p++)
    if (h.plane_mask[p]) rsv_clean[block_key(c, int'(h.die), p, block)] = 1;
endfunction

// Sample at the falling edge, where a handshake seen completes at the next rising edge
task automatic rsv_monitor();
  forever begin
    @(negedge clk);

    // Drop the batches that a cut tore
    if (!hif.rst_n) begin
      rsv_erase_sent.delete();
      rsv_erase_open.delete();
      continue;
    end
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) rsv_header(c, die_req[c]);
      if (die_rsp_valid[c] && die_rsp_ready[c]) rsv_response(c, die_rsp[c]);
    end
  end
endtask

function automatic void rsv_clear();
  rsv_erase_sent.delete();
  rsv_erase_open.delete();
  rsv_erase_start.delete();
  rsv_erase_batches = 0;
  rsv_erase_block = -1;
  rsv_pf_block = -1;
  rsv_pf_dirty = 0;
  rsv_held_breaks = 0;
endfunction

// Start before the format, so that every metadata plane is seen erased
task automatic rsv_monitor_start();
  rsv_clear();
  if (rsv_watching) return;
  rsv_watching = 1;
  fork
    rsv_monitor();
  join_none
endtask

// ---------------------------------------------------------------------------
// Checks and steps
// ---------------------------------------------------------------------------

// FORMAT refused with SLVERR, the block left disabled and unformatted, the
// capacities computed, and no die operation started
task automatic rsv_check_refusal(tb_cfg_t c, string what);
  logic [31:0] status;
  logic [31:0] irq;
  logic [1:0] resp;
  int busy_cycles = 0;
  c = fit_space_bound(c);
  cfg = c;

  // Take the geometry and a fresh flash as for a format, so that a format
  // accepted against the rule runs on models that expect it
  geo_channels = c.channels;
  geo_dies = c.dies;
  geo_planes = c.planes;
  geo_blocks = c.blocks;
  geo_pages = c.pages;
  for (int p = 0; p < 2; p++) begin
    part_sb_first[p] = c.part_first[p];
    part_sb_last[p] = c.part_last[p];
  end
  meta_sb_first = c.meta_first;
  meta_sb_last = c.meta_last;
  gc_watch = 0;
  tb_dram_reset(int'(seed));
  tb_nand_reset();
  flash_epoch++;
  mdl_format();
  sbt_format(c);
  seq_seen.delete();
  page_seqs.delete();
  jrnl_seq_of.delete();
  jrnl_ring_reset();

  // Stop the completion poller, because this enable writes no entry
  wait_cycles(1);
  hst.running = 0;
  reset_dut();
  poll_status(StatusBbtReady, 1, 20000, "bad-block table clear");
  write_config(c);
  tb_note($sformatf("%s: FORMAT with %s", what, rsv_describe(c)));
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFormat), resp);
  regs.rd(RegStatus, status);
  if (resp != 2'b10 || !status[StatusConfigError] || status[StatusEnabled] || status[StatusReady] ||
      status[StatusFormatBusy] || status[StatusSpaceError+:2] != 2'b00)
    tb_error($sformatf("%s: metadata range of %0d superblocks answered %0d with STATUS=%h, expected SLVERR, CONFIG_ERROR and the block disabled",
                       what, c.meta_last - c.meta_first + 1, resp, status));
  else tb_note($sformatf("%s: FORMAT refused with STATUS=%h", what, status));
  for (int p = 0; p < 2; p++) begin
    logic [31:0] value;
    regs.rd(RegPartCapacity + PartStride * p, value);
    if (value != capacity_of(c, p))
      tb_error($sformatf("%s: PART_CAPACITY[%0d]=%0d after the refusal, expected %0d", what, p, value,
                         capacity_of(c, p)));
  end

  // Watch the die ports stay idle
  repeat (RsvRefusalQuiet) begin
    @(negedge clk);
    if (die_req_valid != '0) busy_cycles++;
  end
  regs.rd(RegStatus, status);
  regs.rd(RegIrqStatus, irq);
  if (busy_cycles != 0 || status[StatusReady] || status[StatusFormatBusy] || irq[IrqFormatDone])
    tb_error($sformatf("%s: %0d cycles with a die request, STATUS=%h IRQ_STATUS=%h in the %0d cycles after the refusal",
                       what, busy_cycles, status, irq, RsvRefusalQuiet));

  // Let a format that was accepted against the rule end before the next reset
  if (resp == 2'b00) begin
    poll_status(StatusReady, 1, 2_000_000, "format accepted against the rule");
    tb_note($sformatf("%s: the format accepted against the rule ran to READY", what));
  end else begin
    regs.wr(RegCtrl, 0);
  end
endtask

// Format a shape at a range and write, read and flush a few commands
task automatic rsv_check_accepted(tb_cfg_t c, string what);
  tb_note($sformatf("%s: FORMAT with %s", what, rsv_describe(fit_space_bound(c))));
  bring_up(c);
  tb_note($sformatf("%s: format accepted and finished", what));
  hst.write(0, 0, 8);
  hst.write(1, 100, 3, HintCold);
  hst.drain();
  hst.read(0, 0, 8);
  hst.read(1, 99, 5);
  hst.flush();
  hst.drain();
  check_superblocks();
endtask

// Format at the smallest range with every die good, then fill the window
task automatic rsv_start(tb_cfg_t c, int unsigned window, output bit ok);
  ok = 0;
  if (c.meta_first > c.meta_last) begin
    tb_error("no metadata range of the shape meets the format rule");
    return;
  end
  strict_rule["write_seq"] = 1;
  strict_rule["journal_slot"] = 1;
  strict_rule["pf_erase"] = 1;
  gc_fast_flash();
  track_start();
  pf_monitor_clear();
  pr_monitor_start();
  cut_monitor_start();
  rsv_monitor_start();
  tb_note($sformatf("configuration: %s", rsv_describe(fit_space_bound(c))));
  bring_up(c);
  hst.max_in_flight = 24;
  fill_window(window);
  tb_note($sformatf("window of %0d units written in each partition, stream in metadata superblock %0d", window,
                    track_meta_block));
  ok = 1;
endtask

// The power-fail program went to planes erased since their last program
task automatic rsv_check_erased_place(string label);
  if (rsv_pf_block < 0) return;
  if (rsv_pf_dirty != 0)
    tb_error($sformatf("%s: power-fail program to superblock %0d on %0d planes not erased since their last program",
                       label, rsv_pf_block, rsv_pf_dirty));
  else tb_note($sformatf("%s: power-fail program to erased planes of superblock %0d", label, rsv_pf_block));
endtask

// The stream never writes the two erased superblocks that the log holds back
function automatic void rsv_check_held(ref int ahead[$]);
  if (ahead.size() >= 2 || track_meta_block < 0) return;
  rsv_held_breaks++;
  if (rsv_held_breaks == 1)
    tb_error($sformatf("stream in metadata superblock %0d with %0d erased ahead (%p), so it wrote into the reserve or the room",
                       track_meta_block, ahead.size(), ahead));
endfunction

// Traffic until the log is short, a cut a seeded while later, and a mount
task automatic rsv_cut_short(int unsigned window, output bit ok);
  int ahead[$];
  int unsigned offset = $urandom % 20_000;
  bit seen = 0;
  ok = 0;
  fork
    begin
      longint unsigned start = cycle;
      fork
        ml2_traffic(window);
      join_none
      while (!seen && cycle - start < RsvWarnLimit) begin
        @(negedge clk);
        meta_erased_ahead(pr_meta_erased, ahead);
        seen = ahead.size() <= 3;
      end
      if (seen) begin
        tb_note($sformatf("stream in superblock %0d with erased ahead %p, cut in %0d cycles", track_meta_block, ahead,
                          offset));
        wait_cycles(int'(offset));
      end
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  if (!seen) begin
    tb_error($sformatf("the stream never had at most one usable superblock ahead in %0d cycles", RsvWarnLimit));
    return;
  end
  power_cut(-1, "while the log is short");
  cut_mount_round(window, "mount before the warning", ok, 0);
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// FORMAT one superblock below the smallest range is refused and the smallest
// is accepted, at the small test geometry and at the full die count
task automatic test_reserve_format_edge();
  for (int shape = 0; shape < 2; shape++) begin
    string what = shape == 0 ? "small geometry" : "full die count";
    int unsigned range = rsv_range_min(shape);
    tb_cfg_t c = fit_space_bound(rsv_cfg(shape, range));
    longint round_sbs = ml2_round_sbs(c);
    tb_note($sformatf("%s: round of %0d items, K = %0d, smallest range %0d", what, ml2_round(c), round_sbs, range));
    if (range < 2) begin
      tb_error($sformatf("%s: no metadata range below the partitions meets the rule", what));
      continue;
    end
    if (shape == 0 && (round_sbs != 3 || range != 5))
      tb_error($sformatf("%s: K = %0d and smallest range %0d, expected 3 and 5", what, round_sbs, range));
    rsv_check_refusal(rsv_cfg(shape, range - 1), what);
    rsv_check_accepted(rsv_cfg(shape, range), what);
  end
  $display("MEASURE %s: FORMAT checked one superblock below and at the smallest metadata range at two shapes",
           test_name);
endtask

// Power fail as the metadata stream writes a journal unit with at most one
// usable erased superblock ahead of it besides the reserve and the room. A
// CKPT_RATE of 0 lets the checkpoint run only while the log is short. The
// power-fail program must go to the next erased superblock, which is the
// spare or, with only the two held back left, the reserve, within the
// 64,000-cycle target. The mount must restart after it and restore every
// record that it carried. +RSV_STAY picks a later stay in that state,
// +RSV_WATCH sets the cycles watched, and +RSV_CUT puts a cut while the log
// is short and a mount ahead of the watch.
task automatic test_reserve_last_free(int shape);
  int unsigned range = rsv_range_min(shape);
  int unsigned window = RsvWindow;
  int wanted = 1 + int'($urandom % 3);
  int stay_wanted = 1;
  int unsigned watch = RsvWarnLimit;
  int ahead[$];
  int at_warning[$];
  int fewest = -1;
  int stays = 0;
  int journals = 0;
  string place;
  logic [31:0] head;
  logic [31:0] durable;
  bit raised = 0;
  bit ok;
  tb_cfg_t c = rsv_cfg(shape, range);
  c.ckpt_rate = 0;
  c.pad_timeout = RsvPadTimeout;
  rsv_start(c, window, ok);
  if (!ok) return;
  void'($value$plusargs("RSV_STAY=%d", stay_wanted));
  void'($value$plusargs("RSV_WATCH=%d", watch));
  if ($test$plusargs("RSV_CUT")) begin
    rsv_cut_short(window, ok);
    if (!ok) return;
  end
  tb_note($sformatf("warning at journal program %0d of stay %0d with at most one usable superblock ahead", wanted,
                    stay_wanted));

  // Run until the wanted journal program goes out with the fewest superblocks ahead
  fork
    begin
      longint unsigned start = cycle;
      int unsigned seen = pr_meta_journals;
      bit last = 0;
      fork
        ml2_traffic(window);
      join_none
      while (!raised && cycle - start < watch) begin
        @(negedge clk);
        meta_erased_ahead(pr_meta_erased, ahead);
        rsv_check_held(ahead);
        if (fewest < 0 || ahead.size() < fewest) fewest = ahead.size();
        if (ahead.size() <= 3 && !last) begin
          stays++;
          journals = 0;
          tb_note($sformatf("stay %0d: stream in superblock %0d with erased ahead %p", stays, track_meta_block, ahead));
        end
        last = ahead.size() <= 3;
        if (pr_meta_journals != seen) begin
          seen = pr_meta_journals;
          if (last && pr_meta_journal_block == track_meta_block) begin
            journals++;
            if ((stays >= stay_wanted && journals == wanted) || ahead.size() == 2) begin
              at_warning = ahead;
              raise_power_fail();
              raised = 1;
            end
          end
        end
      end
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  tb_note($sformatf("%0d stays with at most one usable superblock ahead, %0d journal programs in the last, fewest erased ahead %0d",
                    stays, journals, fewest));
  if (!raised) begin
    tb_error($sformatf("journal program %0d of stay %0d with at most one usable metadata superblock ahead never came in %0d cycles",
                       wanted, stay_wanted, watch));
    return;
  end

  // Flush into the next erased superblock, in time and with every record
  place = at_warning.size() == 2 ? "the reserve" : "the spare";
  regs.rd(RegJrnlHead, head);
  regs.rd(RegJrnlDurable, durable);
  tb_note($sformatf("warning with the stream in superblock %0d, erased ahead %p, JRNL_HEAD %0d JRNL_DURABLE %0d",
                    track_meta_block, at_warning, head, durable));
  if (head == durable) begin
    wait_cycles(PowerFailBound);
    if (pf_programs != 0) tb_error($sformatf("%0d power-fail programs with every record on flash", pf_programs));
    tb_error("every record was on flash at the warning, so no power-fail program was due");
  end else begin
    check_power_fail_flush(test_name);
    check_pf_place(at_warning[0], place);
    rsv_check_erased_place(test_name);
  end
  pf_cut_and_mount(window, {"mount after the flush into ", place}, ok);
  if (ok)
    $display("MEASURE %s: power-fail program in %s (superblock %0d, %0d erased ahead, fewest seen %0d) at journal program %0d of stay %0d, every flushed write and every record before the warning read back",
             test_name, place, at_warning[0], at_warning.size(), fewest, journals, stays);
endtask

// Power fail while the log erases a metadata superblock, with some of its
// members queued or in flight. The warning waits in each erase batch for a
// record off flash, and in the last batch tried it comes at the seeded offset
// alone. No erase may follow it. With records off flash the power-fail
// program must go out to erased planes and hold them, otherwise none may go
// out, and the mount must restore every flushed write. +RSV_TRIES sets the
// batches tried (2 by default), +RSV_PROG and +RSV_ERASE the die times after
// the window is written, and +RSV_WATCH the cycles watched.
task automatic test_reserve_erase_dropped(int shape);
  int unsigned range = rsv_range_min(shape);
  int unsigned window = RsvWindow;
  int unsigned delay;
  int unsigned batches_seen;
  int unsigned tries = 0;
  int unsigned tries_most = 2;
  int unsigned watch = RsvWarnLimit;
  int block = -1;
  int ahead[$];
  logic [31:0] head;
  logic [31:0] durable;
  bit raised = 0;
  bit ok;
  tb_cfg_t c = rsv_cfg(shape, range);
  c.ckpt_rate = 8;
  c.pad_timeout = RsvPadTimeout;
  rsv_start(c, window, ok);
  if (!ok) return;
  batches_seen = rsv_erase_batches;
  delay = $urandom % (t_erase / 2);
  void'($value$plusargs("RSV_TRIES=%d", tries_most));
  void'($value$plusargs("RSV_WATCH=%d", watch));

  // Slow the dies when asked, so that erases queue behind programs and batches stay open longer
  if ($value$plusargs("RSV_PROG=%d", t_prog)) tb_note($sformatf("programs now take %0d cycles", t_prog));
  if ($value$plusargs("RSV_ERASE=%d", t_erase)) tb_note($sformatf("erases now take %0d cycles", t_erase));
  tb_note($sformatf("warning from %0d cycles into a metadata erase batch", delay));

  // Watch the erase batches of the log
  fork
    begin
      longint unsigned start = cycle;
      longint ring_head = -1;
      bit armed = 0;
      fork
        ml2_traffic(window);
      join_none
      while (!raised && cycle - start < watch) begin
        @(negedge clk);
        meta_erased_ahead(pr_meta_erased, ahead);
        rsv_check_held(ahead);

        // Take each new batch
        if (rsv_erase_batches != batches_seen) begin
          batches_seen = rsv_erase_batches;
          block = rsv_erase_block;
          armed = 1;
          ring_head = -1;
          tries++;
        end
        if (!armed) continue;
        if (!rsv_erasing(block)) begin
          tb_note($sformatf("erase batch %0d of superblock %0d ended without a record off flash", tries, block));
          armed = 0;
          continue;
        end
        if (cycle < rsv_erase_start[block] + delay) continue;

        // Warn at a record off flash, or at the offset in the last batch tried
        if (ring_head < 0) begin
          regs.rd(RegJrnlHead, head);
          regs.rd(RegJrnlDurable, durable);
          ring_head = longint'(head);
          if (!rsv_erasing(block)) continue;
          if (head != durable || tries >= tries_most) begin
            raise_power_fail();
            raised = 1;
          end
        end else if (jrnl_last_seq + 1 > ring_head) begin
          raise_power_fail();
          raised = 1;
        end
      end
      ml2_stop_traffic();
      disable fork;
      regs.busy = 0;
    end
  join
  if (!raised) begin
    tb_error($sformatf("no metadata erase batch to warn into in %0d cycles (%0d batches seen)", watch, tries));
    return;
  end
  regs.rd(RegJrnlHead, head);
  regs.rd(RegJrnlDurable, durable);
  tb_note($sformatf("warning in erase batch %0d, %0d cycles into the erase of superblock %0d: %0d of %0d members sent, %0d in flight, stream in superblock %0d, erased ahead %p, JRNL_HEAD %0d JRNL_DURABLE %0d",
                    tries, cycle - rsv_erase_start[block], block, rsv_erase_sent[block], rsv_members(block),
                    rsv_erase_open[block], track_meta_block, ahead, head, durable));

  // Flush with records off flash, nothing otherwise
  if (head != durable) begin
    check_power_fail_flush(test_name);
    rsv_check_erased_place(test_name);
  end else begin
    wait_cycles(PowerFailBound);
    if (pf_programs != 0) tb_error($sformatf("%0d power-fail programs with every record on flash", pf_programs));
    tb_note("every record was on flash at the warning, so no power-fail program was due");
  end
  if (pf_late_erases != 0) tb_error($sformatf("%0d erase headers after the warning", pf_late_erases));
  pf_cut_and_mount(window, "mount after the warning in a metadata erase", ok);
  if (ok)
    $display("MEASURE %s: warning in erase batch %0d of metadata superblock %0d with %0d records off flash, %0d power-fail programs%s, every flushed write read back",
             test_name, tries, block, head - durable, pf_programs,
             rsv_pf_block >= 0 ? $sformatf(" to superblock %0d", rsv_pf_block) : string'(""));
endtask

task automatic run_reserve_test(string name, output bit found);
  found = 1;
  if (name == "reserve_format_edge") test_reserve_format_edge();
  else if (ml2_named(name, "reserve_last_free_small_")) test_reserve_last_free(0);
  else if (ml2_named(name, "reserve_last_free_")) test_reserve_last_free(2);
  else if (ml2_named(name, "reserve_erase_dropped_small_")) test_reserve_erase_dropped(0);
  else if (ml2_named(name, "reserve_erase_dropped_")) test_reserve_erase_dropped(2);
  else found = 0;
endtask
