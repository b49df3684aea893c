// Power-cut sweep and placed cuts

localparam int unsigned CutActiveWindow = 15_000;
localparam int unsigned CutWaitLimit = 500_000;
localparam int unsigned CutFillLimit = 1_500_000;
localparam int unsigned CutFillInFlight = 16;
localparam int unsigned CutEventLimit = 400_000;
localparam int unsigned CutMountLimit = 800_000;
localparam int unsigned CutWindowMax = 900;
localparam int unsigned CutRoom = 400_000;

// The sweep waits long enough for four superblocks of 448 units to fill at 3
// units per 1,000 cycles after its seeded wait. It takes at most about 200,000
// cycles from its cut to its end, so it keeps less room before the time-out.
localparam int unsigned CutSweepWaitLimit = 800_000;
localparam int unsigned CutSweepRoom = 300_000;

typedef struct {
  int max_units;
  int pct_write;
  int pct_read;
  int pct_trim;
  int pct_flush;
} cut_mix_t;

typedef enum int {
  CutOnNothing,
  CutOnMetaProgram,
  CutOnMetaErase,
  CutOnProgram,
  CutOnHostProgram,
  CutOnPfProgram
} cut_event_e;

// Last die-port operation of each kind, from headers and unit beats
bit              cut_watching;
longint unsigned cut_gc_cycle;
longint unsigned cut_ckpt_cycle;
longint unsigned cut_erase_cycle;
int unsigned     cut_gc_ops;
int unsigned     cut_ckpt_units;
int unsigned     cut_erases;
int unsigned     cut_meta_erases;
int unsigned     cut_part_erases[2];

// First header of the armed event since it was armed
cut_event_e      cut_event;
longint unsigned cut_event_cycle;
die_req_t        cut_event_hdr;
int              cut_event_ch;

cut_mix_t        cut_mix;
longint unsigned cut_mount_estimate;

// ---------------------------------------------------------------------------
// Port monitor
// ---------------------------------------------------------------------------

function automatic bit cut_is_meta(int block);
  return block >= cfg.meta_first && block <= cfg.meta_last;
endfunction

function automatic bit cut_is_ckpt(oob_kind_e kind);
  return kind inside {OobCkptMap, OobCkptBitmap, OobCkptSbt, OobCkptPart, OobCkptBbt};
endfunction

function automatic void cut_header(int c, die_req_t h);
  bit hit = 0;

  // Stamp GC, checkpoint and erase activity
  if (h.op == DieErase) begin
    cut_erases++;
    cut_erase_cycle = cycle;
    if (cut_is_meta(int'(h.block))) cut_meta_erases++;
    for (int p = 0; p < 2; p++)
      if (cfg.part_enable[p] && int'(h.block) >= cfg.part_first[p] && int'(h.block) <= cfg.part_last[p])
        cut_part_erases[p]++;
  end
  if ((h.op == DieRead && is_gc_buffer(longint'(h.first.addr))) ||
      (h.op == DieProgram && h.first.oob.kind == OobGc)) begin
    cut_gc_ops++;
    cut_gc_cycle = cycle;
  end
  if (h.op == DieProgram && cut_is_ckpt(h.first.oob.kind)) begin
    cut_ckpt_units++;
    cut_ckpt_cycle = cycle;
  end

  // Catch the armed event
  if (cut_event == CutOnNothing || cut_event_cycle != 0) return;
  case (cut_event)
    CutOnMetaProgram: hit = h.op == DieProgram && !h.pf && cut_is_meta(int'(h.block));
    CutOnMetaErase: hit = h.op == DieErase && cut_is_meta(int'(h.block));
    CutOnProgram: hit = h.op == DieProgram && !h.pf;
    CutOnHostProgram: hit = h.op == DieProgram && !h.pf && h.first.oob.kind == OobHost;
    CutOnPfProgram: hit = h.op == DieProgram && h.pf;
    default: hit = 0;
  endcase
  if (hit) begin
    cut_event_cycle = cycle;
    cut_event_hdr = h;
    cut_event_ch = c;
  end
endfunction

// Sample at the falling edge, where a handshake seen completes at the next rising edge
task automatic cut_monitor();
  forever begin
    @(negedge clk);
    if (!hif.rst_n) continue;
    for (int c = 0; c < MaxChannels; c++) begin
      if (die_req_valid[c] && die_req_ready[c]) cut_header(c, die_req[c]);
      if (die_unit_valid[c] && die_unit_ready[c] && cut_is_ckpt(die_unit[c].oob.kind)) begin
        cut_ckpt_units++;
        cut_ckpt_cycle = cycle;
      end
    end
  end
endtask

task automatic cut_monitor_start();
  if (cut_watching) return;
  cut_watching = 1;
  fork
    cut_monitor();
  join_none
endtask

function automatic void cut_arm(cut_event_e kind);
  cut_event = kind;
  cut_event_cycle = 0;
endfunction

function automatic longint unsigned cut_age(longint unsigned stamp);
  return stamp == 0 ? 64'hffff_ffff : cycle - stamp;
endfunction

function automatic bit cut_all_active();
  return cut_age(cut_gc_cycle) < CutActiveWindow && cut_age(cut_ckpt_cycle) < CutActiveWindow &&
         cut_age(cut_erase_cycle) < CutActiveWindow;
endfunction

// Wait for the armed event and then offset cycles more
task automatic cut_wait_event(int offset, int limit, string what, output bit seen);
  longint unsigned start = cycle;
  while (cut_event_cycle == 0 && cycle - start < limit) @(negedge clk);
  seen = cut_event_cycle != 0;
  cut_event = CutOnNothing;
  if (!seen) return;
  tb_note($sformatf("%s: ch%0d die%0d %s of block %0d page %0d (%s), pf %0d, cut %0d cycles later", what,
                    cut_event_ch, cut_event_hdr.die, cut_event_hdr.op.name(), cut_event_hdr.block, cut_event_hdr.page,
                    cut_event_hdr.first.oob.kind.name(), cut_event_hdr.pf, offset));
  wait_cycles(offset);
endtask

// Stop the traffic at the event and cut
task automatic cut_traffic_to_event(cut_event_e kind, int offset, int limit, int unsigned window, string what,
                                    output bit seen);
  fork
    begin
      fork
        cut_traffic(window);
      join_none
      cut_arm(kind);
      cut_wait_event(offset, limit, what, seen);
      disable fork;
    end
  join
  if (seen) power_cut(-1, what);
endtask

// ---------------------------------------------------------------------------
// Seeded choices
// ---------------------------------------------------------------------------

// Geometry, policy, checkpoint rate and metadata range from the seed
function automatic tb_cfg_t cut_sweep_cfg();
  tb_cfg_t c = cut_cfg();
  int shape = $urandom % 3;
  int sbs = 9 + $urandom % 3;
  c.dies = shape == 2 ? 1 : 2;
  c.planes = shape == 1 ? 1 : 2;
  c.pages = ($urandom % 6) == 0 ? 16 : 8;
  c.part_first = '{0, sbs};
  c.part_last = '{sbs - 1, 2 * sbs - 1};
  c.part_enable = '{1'b1, ($urandom % 4) == 0};
  c.part_policy = '{bit'($urandom % 2), bit'($urandom % 2)};
  case ($urandom % 4)
    0: c.ckpt_rate = 2;
    1: c.ckpt_rate = 4;
    2: c.ckpt_rate = 8;
    default: c.ckpt_rate = 15;
  endcase
  c.pad_timeout = ($urandom % 2) ? 64 : 512;
  c.meta_first = 60 - 2 * ($urandom % 3);
  c.meta_last = 63;

  // Keep one partition at 16 pages, where two fill too slowly for GC to start in time
  if (c.pages == 16) c.part_enable[1] = 1'b0;

  // Widen the metadata range down until FORMAT accepts it. A low CKPT_RATE on
  // a shape of one die per channel needs more superblocks than the seeded range.
  while (!ml2_rule_holds(c) && c.meta_first > c.part_last[1] + 1) c.meta_first--;
  return c;
endfunction

function automatic cut_mix_t cut_sweep_mix();
  cut_mix_t m;
  case ($urandom % 4)
    0: m.max_units = 1;
    1: m.max_units = 4;
    2: m.max_units = 16;
    default: m.max_units = 32;
  endcase
  m.pct_write = 40 + $urandom % 36;
  m.pct_read = 5 + $urandom % 21;
  m.pct_trim = $urandom % 16;
  m.pct_flush = 2 + $urandom % 14;
  return m;
endfunction

function automatic string cut_describe(tb_cfg_t c, cut_mix_t m);
  int parts = int'(c.part_enable[0]) + int'(c.part_enable[1]);
  string geometry = $sformatf("%0d x %0d x %0d members, %0d pages, %0d partitions of %0d superblocks, policy %0d/%0d",
                              c.channels, c.dies, c.planes, c.pages, parts, c.part_last[0] + 1, c.part_policy[0],
                              c.part_policy[1]);
  string rest = $sformatf("CKPT_RATE %0d, PAD_TIMEOUT %0d, metadata %0d to %0d, commands up to %0d units, %0d%% write %0d%% read %0d%% trim %0d%% flush",
                          c.ckpt_rate, c.pad_timeout, c.meta_first, c.meta_last, m.max_units, m.pct_write,
                          m.pct_read, m.pct_trim, m.pct_flush);
  return {geometry, ", ", rest};
endfunction

// Warning before the cut: none, inside the power-fail flush, or after it
function automatic int cut_warning();
  case ($urandom % 3)
    0: return -1;
    1: return int'($urandom % 200);
    default: return int'($urandom % 4000);
  endcase
endfunction

// ---------------------------------------------------------------------------
// Steps
// ---------------------------------------------------------------------------

// Bring up the seeded geometry, fill the window and start watching the ports
task automatic cut_setup(tb_cfg_t c, output int unsigned window);
  strict_rule["write_seq"] = 1;
  gc_fast_flash();
  tb_note($sformatf("configuration: %s", cut_describe(c, cut_mix)));
  bring_up(c);
  cut_monitor_start();

  // Keep the live data under a third of the partition, because GC after the
  // mount otherwise never raises the free count above GC_START and the
  // journal never goes quiet for the read-back
  window = hst.part_capacity[0] * (20 + $urandom % 13) / 100;
  if (window > CutWindowMax) window = CutWindowMax;
  fill_window(window);
  tb_note($sformatf("window of %0d units per partition filled and flushed", window));
endtask

// Traffic of the seeded mix until the task is disabled
task automatic cut_traffic(int unsigned window);
  forever
    random_traffic(20, int'(window), cut_mix.max_units, cut_mix.pct_write, cut_mix.pct_read, cut_mix.pct_trim,
                   cut_mix.pct_flush);
endtask

// Overwrite the window until GC has started in every partition. GC can raise
// PART_FREE above GC_START again between two reads, so an erase of a data
// superblock, which after the format only GC issues, also counts.
task automatic cut_fill_to_gc_start(int unsigned window, output bit reached);
  longint unsigned start = cycle;
  int unsigned units = 0;
  int unsigned chunk = window < 32 ? window : 32;
  bit done[2] = '{0, 0};
  reached = 0;

  // Keep few commands queued, so that little is written past GC_START
  hst.max_in_flight = CutFillInFlight;
  while (!reached && cycle - start < CutFillLimit) begin
    reached = 1;
    for (int p = 0; p < 2; p++) begin
      logic [31:0] free;
      if (!cfg.part_enable[p] || cfg.part_seq[p] || done[p]) continue;

      // Check the free count and the victim erases
      regs.rd(RegPartFree + PartStride * p, free);
      if (free <= cfg.gc_start || cut_part_erases[p] != 0) begin
        done[p] = 1;
        tb_note($sformatf("partition %0d: PART_FREE %0d, %0d data erases after %0d fill units, %0d cycles", p, free,
                          cut_part_erases[p], units, cycle - start));
        continue;
      end
      reached = 0;

      // Overwrite one chunk at a random place
      hst.write(p, $urandom % (window - chunk + 1), chunk, $urandom % 3);
      units += chunk;
    end
  end
  hst.max_in_flight = 0;
endtask

// Traffic for at least min_cycles, then until GC, the checkpoint and an erase
// have each been seen on a die port within the last CutActiveWindow cycles.
// With after_gc the count starts only once a GC operation has been seen. The
// wait ends after limit cycles or room cycles before the time-out, to leave
// time for the cut and the mount.
task automatic cut_traffic_until_active(int min_cycles, int unsigned window, output bit active,
                                        input bit after_gc = 0, input int unsigned limit = CutWaitLimit,
                                        input int unsigned room = CutRoom);
  longint unsigned start = cycle;
  longint unsigned deadline = timeout_cycles > room ? timeout_cycles - room : 0;
  active = 0;
  fork
    begin
      fork
        cut_traffic(window);
      join_none

      // Wait for the first GC operation
      if (after_gc) begin
        while (cut_gc_ops == 0 && cycle - start < limit && cycle < deadline) wait_cycles(50);
        tb_note($sformatf("first GC operation %0s after %0d cycles of mixed traffic",
                          cut_gc_ops == 0 ? "not seen" : "seen", cycle - start));
        start = cycle;
      end
      wait_cycles(min_cycles);
      if (after_gc) tb_note($sformatf("seeded wait of %0d cycles over, %s", min_cycles, cut_activity()));
      while (!cut_all_active() && cycle - start < limit && cycle < deadline) wait_cycles(50);
      active = cut_all_active();
      if (active) wait_cycles(int'($urandom % 1000));
      disable fork;
    end
  join
endtask

function automatic string cut_activity();
  return $sformatf("last GC operation %0d, checkpoint program %0d, erase %0d cycles ago; %0d GC operations, %0d checkpoint units, %0d erases (%0d metadata) so far",
                   cut_age(cut_gc_cycle), cut_age(cut_ckpt_cycle), cut_age(cut_erase_cycle), cut_gc_ops,
                   cut_ckpt_units, cut_erases, cut_meta_erases);
endfunction

// Print the free counts against GC_START, for a wait that ended without GC
task automatic cut_show_free();
  for (int p = 0; p < 2; p++) begin
    logic [31:0] free;
    if (!cfg.part_enable[p]) continue;
    regs.rd(RegPartFree + PartStride * p, free);
    tb_note($sformatf("partition %0d: PART_FREE %0d, GC_START %0d, %0d data erases", p, free, cfg.gc_start,
                      cut_part_erases[p]));
  end
endtask

// Reset alone, released with a register read and a doorbell already presented
task automatic cut_reset_with_access(string why);
  int edges;
  tb_note($sformatf("reset %0d (%s): %0d commands in flight", cuts + 1, why, hst.in_flight));
  hst.running = 0;
  @(negedge clk);
  hif.rst_n = 1'b0;
  hif.axil_req = '0;
  regs.busy = 0;
  cuts++;
  note_cut();

  // Forget DRAM and what the block had in flight, as power_cut does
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
  gc_watch = 0;
  release_with_access(edges);
  tb_note($sformatf("reset released, register read and doorbell answered within %0d edges", edges));
endtask

// Print the superblock window and free counts, for a mount that did not end
task automatic cut_dump_superblocks();
  for (int p = 0; p < 2; p++) begin
    logic [31:0] free;
    if (!cfg.part_enable[p]) continue;
    regs.rd(RegPartFree + PartStride * p, free);
    tb_note($sformatf("partition %0d: PART_FREE %0d", p, free));
    for (int sb = cfg.part_first[p]; sb <= cfg.part_last[p]; sb++) begin
      logic [31:0] count, state, capacity;
      regs.wr(RegSbInfoSel, sb);
      regs.rd(RegSbInfoCount, count);
      regs.rd(RegSbInfoState, state);
      regs.rd(RegSbInfoCapacity, capacity);
      tb_note($sformatf("  superblock %0d: state %0d, count %0d of %0d, stream %0d", sb, state[2:0], count[19:0],
                        capacity[19:0], state[10:8]));
    end
  end
endtask

// Mount with a limit of its own, and show the table when it does not end
task automatic cut_mount(output bit ok);
  logic [31:0] status;
  ok = 0;
  mount_start();
  do begin
    wait_cycles(500);
    regs.rd(RegStatus, status);
  end while ((status[StatusMountBusy] || !(status[StatusReady] || status[StatusMountError])) &&
             cycle - mount_start_cycle < CutMountLimit);
  if (status[StatusMountBusy] || !(status[StatusReady] || status[StatusMountError])) begin
    tb_error($sformatf("mount still busy after %0d cycles, STATUS=%h", CutMountLimit, status));
    cut_dump_superblocks();
    return;
  end
  mount_finish(ok);
  if (!ok) cut_dump_superblocks();
endtask

// Mount and read every chunk of the window back, then run checked traffic and read again
task automatic cut_mount_round(int unsigned window, string label, output bit ok, input bit traffic_after = 1);
  cut_mount(ok);
  if (!ok) return;
  read_back_all = 1;
  read_back(window, label);
  check_replay_prefix(label);
  restore_models(label);
  cut_mount_estimate = mount_cycles;
  $display("MEASURE %s: %s mount took %0d cycles, %0d units read back", test_name, label, mount_cycles,
           back_gen.size());
  if (!traffic_after) begin
    read_back_all = 0;
    return;
  end
  random_traffic(24, int'(window), cut_mix.max_units, cut_mix.pct_write, cut_mix.pct_read, cut_mix.pct_trim,
                 cut_mix.pct_flush);
  hst.flush();
  hst.drain();
  if (hst.in_flight != 0) begin
    logic [31:0] status;
    logic [31:0] wait_max;
    regs.rd(RegStatus, status);
    regs.rd(RegStatWaitMax, wait_max);
    tb_note($sformatf("%s: commands stuck after the mount, STATUS=%h STAT_WAIT_MAX[0]=%0d", label, status, wait_max));
    cut_dump_superblocks();
    ok = 0;
    return;
  end
  read_back(window, {label, ", after traffic"}, 1);
  read_back_all = 0;
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// One cut at a seeded cycle of mixed traffic with GC, checkpoint and erases
// running, then a mount and a full read-back
task automatic test_cut_sweep();
  int unsigned window;
  int warn;
  bit active;
  bit ok;
  bit reached;
  tb_cfg_t c = cut_sweep_cfg();
  cut_mix = cut_sweep_mix();
  cut_setup(c, window);
  cut_fill_to_gc_start(window, reached);
  if (!reached) begin
    tb_error($sformatf("GC did not start in every partition within %0d cycles of the fill", CutFillLimit));
    return;
  end

  // GC runs only at or below GC_START, and its nearly empty victims raise
  // PART_FREE by up to four, so the next GC can be 100,000 cycles or more
  // away. Extra writes do not bring it closer, because the mix already fills
  // the ring at the block's write rate.
  cut_traffic_until_active(5_000 + int'($urandom % 80_000), window, active, 1, CutSweepWaitLimit, CutSweepRoom);
  tb_note(cut_activity());
  if (!active) begin
    tb_error("GC, checkpoint and erases never ran together before the cut");
    cut_show_free();
    return;
  end
  warn = cut_warning();
  if (warn < 0) power_cut(warn, "sweep without warning");
  else power_cut(warn, $sformatf("sweep, %0d cycles after the warning", warn));
  cut_mount_round(window, "sweep", ok, 0);
endtask

// Several rounds of traffic and a cut or a reset alone, some with a second cut
// during the mount
task automatic test_cut_repeat();
  int unsigned window;
  int rounds = 3 + int'($urandom % 3);
  int mount_cuts = 0;
  bit ok;
  tb_cfg_t c = cut_sweep_cfg();
  cut_mix = cut_sweep_mix();
  cut_mount_estimate = 100_000;
  cut_setup(c, window);
  strict_rule["reset_outputs"] = 1;
  for (int r = 0; r < rounds; r++) begin
    int warn = cut_warning();
    bit active;
    cut_traffic_until_active(5_000 + int'($urandom % 40_000), window, active);
    tb_note($sformatf("round %0d: %s", r, cut_activity()));
    if ($urandom % 4 == 0) cut_reset_with_access($sformatf("round %0d", r));
    else power_cut(warn, $sformatf("round %0d", r));

    // Cut the mount at a seeded point, at most once more
    if ($urandom % 2) begin
      longint unsigned at = 500 + $urandom % (cut_mount_estimate + 1);
      mount_start();
      wait_cycles(int'(at));
      mount_irq_armed = 0;
      mount_cuts++;
      power_cut(-1, $sformatf("round %0d, %0d cycles into the mount", r, at));
    end
    cut_mount_round(window, $sformatf("round %0d", r), ok);
    if (!ok) return;
  end
  $display("MEASURE cut_repeat: %0d rounds, %0d mounts cut, every round read back", rounds, mount_cuts);
endtask

// Metadata range of five superblocks with one good die per channel, so that
// the log reclaims superblocks under short traffic. One die less per superblock
// leaves the stream too little room beside the reserve and the restart room.
function automatic tb_cfg_t cut_small_log_cfg();
  tb_cfg_t c = cut_cfg();
  c.meta_first = 59;
  c.meta_last = 63;
  c.ckpt_rate = 15;
  for (int sb = c.meta_first; sb <= c.meta_last; sb++)
    for (int ch = 0; ch < c.channels; ch++)
      for (int d = 0; d < c.dies; d++)
        for (int p = 0; p < c.planes; p++) if (d != 0) factory_bad[block_key(ch, d, p, sb)] = 1;
  return c;
endfunction

// Cut inside or just after a program of a metadata page
task automatic test_cut_meta_prog();
  int unsigned window;
  bit seen;
  bit ok;
  tb_cfg_t c = cut_sweep_cfg();
  cut_mix = cut_sweep_mix();
  cut_setup(c, window);
  cut_traffic_until_active(2_000 + int'($urandom % 30_000), window, seen);
  cut_traffic_to_event(CutOnMetaProgram, int'($urandom % (t_prog + 300)), CutEventLimit, window, "metadata program",
                       seen);
  if (!seen) begin
    tb_error("no metadata program was seen on a die port");
    return;
  end
  cut_mount_round(window, "metadata program cut", ok);
endtask

// Cut inside an erase of a metadata superblock, by the log in traffic or by
// the mount
task automatic test_cut_meta_erase();
  int unsigned window;
  bit seen;
  bit ok;
  bit in_mount = $urandom % 2;
  tb_cfg_t c = in_mount ? cut_sweep_cfg() : cut_small_log_cfg();
  cut_mix = cut_sweep_mix();
  cut_mix.pct_flush = 20;
  if (in_mount) c.meta_first = 56;
  cut_setup(c, window);
  if (in_mount) begin
    cut_traffic_until_active(5_000 + int'($urandom % 20_000), window, seen);
    power_cut(-1, "before the mount");
    mount_start();
    cut_arm(CutOnMetaErase);
    cut_wait_event(int'($urandom % t_erase), CutEventLimit, "metadata erase by the mount", seen);
    mount_irq_armed = 0;
    if (seen) power_cut(-1, "metadata erase by the mount");
  end else begin
    cut_traffic_to_event(CutOnMetaErase, int'($urandom % t_erase), int'(timeout_cycles) - 600_000, window,
                         "metadata erase by the log", seen);
  end
  if (!seen) begin
    tb_error("no erase of a metadata superblock was seen on a die port");
    return;
  end
  tb_note($sformatf("%0d metadata erases before the cut", cut_meta_erases));
  cut_mount_round(window, "metadata erase cut", ok);
endtask

// Cut inside the first program after a mount: the mount's own first program,
// or the first host program after READY
task automatic test_cut_first_prog();
  int unsigned window;
  bit seen;
  bit ok;
  bit after_ready = $urandom % 2;
  tb_cfg_t c = cut_sweep_cfg();
  cut_mix = cut_sweep_mix();
  cut_setup(c, window);
  cut_traffic_until_active(5_000 + int'($urandom % 40_000), window, seen);
  power_cut(cut_warning(), "before the mount");
  if (after_ready) begin
    cut_mount_round(window, "first mount", ok, 0);
    if (!ok) return;
    cut_traffic_to_event(CutOnHostProgram, int'($urandom % (t_prog + 300)), CutEventLimit, window,
                         "first host program after READY", seen);
  end else begin
    mount_start();
    cut_arm(CutOnProgram);
    cut_wait_event(int'($urandom % (t_prog + 300)), CutEventLimit, "first program of the mount", seen);
    mount_irq_armed = 0;
    if (seen) power_cut(-1, "first program of the mount");
  end
  if (!seen) begin
    tb_error("no program was seen on a die port after the mount started");
    return;
  end
  cut_mount_round(window, "first program cut", ok);
endtask

// Cut during the power-fail flush, before or inside its program, with the
// host still ringing doorbells after the warning
task automatic test_cut_pf_flush();
  int unsigned window;
  logic [31:0] head;
  logic [31:0] durable;
  bit early = ($urandom % 4) == 0;
  int offset = early ? int'($urandom % 100) : int'($urandom % (t_prog + 100));
  bit seen;
  bit ok;
  tb_cfg_t c = cut_sweep_cfg();
  cut_mix = cut_sweep_mix();
  cut_mix.pct_flush = 0;
  cut_setup(c, window);

  // Put a whole checkpoint round on flash, because the cut may come before
  // the traffic alone finishes one, and a mount with an item missing fails
  complete_round(0, window);
  fork
    begin
      fork
        cut_traffic(window);
      join_none
      wait_cycles(5_000 + int'($urandom % 40_000));
      pf_monitor_clear();
      cut_arm(CutOnPfProgram);
      raise_power_fail();
      if (early) begin
        wait_cycles(offset);
        seen = cut_event_cycle != 0;
        cut_event = CutOnNothing;
      end else begin
        regs.rd(RegJrnlHead, head);
        regs.rd(RegJrnlDurable, durable);
        tb_note($sformatf("after the warning JRNL_HEAD %0d, JRNL_DURABLE %0d", head, durable));
        cut_wait_event(offset, 2 * PowerFailBound, "power-fail program", seen);
      end
      disable fork;
    end
  join
  if (!early && !seen && head != durable) begin
    tb_error($sformatf("no power-fail program within %0d cycles with records %0d to %0d off flash", 2 * PowerFailBound,
                       durable, head));
    return;
  end
  if (early) power_cut(-1, $sformatf("%0d cycles after the warning, power-fail program sent %0d", offset, seen));
  else power_cut(-1, $sformatf("power-fail program sent %0d", seen));
  cut_mount_round(window, "power-fail flush cut", ok);
endtask

// FORMAT answers on the sweep's shapes: one or two partitions of eleven
// superblocks of eight pages, every CKPT_RATE the sweep picks and metadata
// ranges of four to eight superblocks, each against the round rule
task automatic test_cut_format_ranges();
  int checked = 0;
  int accepted_count = 0;
  int rates[4] = '{2, 4, 8, 15};
  for (int shape = 0; shape < 3; shape++)
    for (int parts = 1; parts <= 2; parts++)
      foreach (rates[k])
        for (int range = 4; range <= 8; range++) begin
          tb_cfg_t c = cut_cfg();
          logic [31:0] status;
          bit accepted;
          bit expected;
          c.dies = shape == 2 ? 1 : 2;
          c.planes = shape == 1 ? 1 : 2;
          c.pages = 8;
          c.part_first = '{0, 11};
          c.part_last = '{10, 21};
          c.part_enable = '{1'b1, parts == 2};
          c.ckpt_rate = rates[k];
          c.meta_first = 64 - range;
          c.meta_last = 63;
          expected = ml2_rule_holds(c);

          // Ask for a format and compare the answer with the rule
          ml2_format_answer(c, accepted, status);
          checked++;
          if (accepted) accepted_count++;
          if (accepted != expected || status[StatusSpaceError+:2] != 2'b00)
            tb_error($sformatf("%0d x %0d x %0d members, %0d partitions, CKPT_RATE %0d, metadata %0d to 63: FORMAT %s, the rule %s (K %0d), STATUS=%h",
                               c.channels, c.dies, c.planes, parts, c.ckpt_rate, c.meta_first,
                               accepted ? string'("accepted") : string'("refused"),
                               expected ? string'("accepts") : string'("refuses"), ml2_round_sbs(fit_space_bound(c)),
                               status));
        end
  tb_note($sformatf("%0d configurations asked for FORMAT, %0d accepted", checked, accepted_count));
  if (accepted_count == 0 || accepted_count == checked)
    tb_error("the ranges did not reach both sides of the round rule");
endtask

task automatic run_cut_test(string name, output bit found);
  found = 1;
  if (name.len() > 10 && name.substr(0, 9) == "cut_sweep_") test_cut_sweep();
  else if (name.len() > 11 && name.substr(0, 10) == "cut_repeat_") test_cut_repeat();
  else if (name.len() > 14 && name.substr(0, 13) == "cut_meta_prog_") test_cut_meta_prog();
  else if (name.len() > 15 && name.substr(0, 14) == "cut_meta_erase_") test_cut_meta_erase();
  else if (name.len() > 15 && name.substr(0, 14) == "cut_first_prog_") test_cut_first_prog();
  else if (name.len() > 13 && name.substr(0, 12) == "cut_pf_flush_") test_cut_pf_flush();
  else if (name == "cut_format_ranges") test_cut_format_ranges();
  else found = 0;
endtask
