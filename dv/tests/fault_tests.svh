// Failure, reconstruction, wear and statistics tests

// Statistics registers
localparam logic [11:0] StatRegHostRead = 12'h200;
localparam logic [11:0] StatRegHostWrite = 12'h204;
localparam logic [11:0] StatRegHostTrim = 12'h208;
localparam logic [11:0] StatRegMapcHit = 12'h20C;
localparam logic [11:0] StatRegMapcMiss = 12'h210;
localparam logic [11:0] StatRegJrnlProg = 12'h214;
localparam logic [11:0] StatRegCkptProg = 12'h218;
localparam logic [11:0] StatRegGcVictim = 12'h21C;
localparam logic [11:0] StatRegGcReloc = 12'h220;
localparam logic [11:0] StatRegGcCasFail = 12'h224;
localparam logic [11:0] StatRegErase = 12'h228;
localparam logic [11:0] StatRegRetry = 12'h240;
localparam logic [11:0] StatRegWaitMax = 12'h260;
localparam logic [11:0] StatRegProgFail = 12'h280;
localparam logic [11:0] StatRegEraseFail = 12'h284;
localparam logic [11:0] StatRegLost = 12'h288;
localparam logic [11:0] StatRegRecon = 12'h28C;
localparam logic [11:0] StatRegProgFailLimit = 12'h2A0;
localparam int unsigned StatLimitIrq = 6;

// ---------------------------------------------------------------------------
// Statistics against the model
// ---------------------------------------------------------------------------

function automatic void stat_expect(string name, longint unsigned got, longint unsigned expected,
                                    longint unsigned slack = 0);
  bit ok = (got + slack >= expected) && (got <= expected + slack);
  $display("[%0d] stats: %-16s read %0d, model %0d%s", cycle, name, got, expected,
           slack != 0 ? $sformatf(" +/- %0d", slack) : "");
  if (!ok) tb_error($sformatf("%s: register %0d, model %0d (slack %0d)", name, got, expected, slack));
endfunction

// Read every statistics register once and compare with the model's counts
task automatic stat_check_all(output longint unsigned hits, output longint unsigned misses);
  logic [31:0] value;
  regs.rd(StatRegHostRead, value);
  stat_expect("host read", value, mdl_stat(MdlHostRead), mdl_stat(MdlReadUnsure));
  regs.rd(StatRegHostWrite, value);
  stat_expect("host write", value, mdl_stat(MdlHostWrite), mdl_stat(MdlWriteUnsure));
  regs.rd(StatRegHostTrim, value);
  stat_expect("host trim", value, mdl_stat(MdlHostTrim), mdl_stat(MdlTrimUnsure));
  regs.rd(StatRegJrnlProg, value);
  stat_expect("journal units", value, mdl_stat(MdlJrnlProg));
  regs.rd(StatRegCkptProg, value);
  stat_expect("checkpoint units", value, mdl_stat(MdlCkptProg));
  regs.rd(StatRegErase, value);
  stat_expect("erases", value, mdl_stat(MdlErase));
  regs.rd(StatRegProgFail, value);
  stat_expect("program failures", value, mdl_stat(MdlProgFail));
  regs.rd(StatRegEraseFail, value);
  stat_expect("erase failures", value, mdl_stat(MdlEraseFail));
  for (int n = 1; n <= RetryLevels; n++) begin
    regs.rd(StatRegRetry + 12'(4 * (n - 1)), value);
    stat_expect($sformatf("retry level %0d", n), value, mdl_stat(MdlRetry + n - 1));
  end

  // Hits and misses together are the requests, and every line fill comes from a miss
  regs.rd(StatRegMapcHit, value);
  hits = value;
  regs.rd(StatRegMapcMiss, value);
  misses = value;
  stat_expect("map-cache hit+miss", hits + misses, mdl_stat(MdlMapcRequest));
  $display("[%0d] stats: map cache %0d hits, %0d misses, %0d line fills", cycle, hits, misses,
           mdl_stat(MdlMapcFill));
  if (misses < mdl_stat(MdlMapcFill))
    tb_error($sformatf("%0d map-cache misses for %0d line fills", misses, mdl_stat(MdlMapcFill)));
endtask

// Erase failures in the format, then a mixed run with read retries and failed data programs, and
// every counter against the model
task automatic test_stats_counts();
  logic [31:0] value;
  logic [11:0] cleared[] = '{StatRegHostRead, StatRegHostWrite, StatRegHostTrim, StatRegMapcHit,
                             StatRegMapcMiss, StatRegJrnlProg, StatRegCkptProg, StatRegErase,
                             StatRegGcVictim, StatRegGcReloc, StatRegGcCasFail, StatRegWaitMax,
                             StatRegWaitMax + 12'h4};
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned retries;
  longint unsigned requests;

  ecc_retry_permille = 300;
  ecc_level_max = 3;
  erase_fail_permille = 15;
  bring_up(small_cfg());
  erase_fail_permille = 0;
  gc_stats_clear();
  regs.wr(StatRegProgFailLimit, 1);

  // Writes and trims, then reads alone, so that every read unit is known mapped or not
  prog_fail_kind = int'(OobHost);
  for (int round = 0; round < 3; round++) begin
    $display("[%0d] stats: round %0d", cycle, round);
    prog_fail_permille = 30;
    random_traffic(100, 2048, 16, 75, 0, 25);
    hst.flush();
    hst.drain();
    prog_fail_permille = 0;
    random_traffic(60, 2048, 16, 0, 100, 0);
    hst.drain();
  end
  hst.flush();
  hst.drain();

  // Let padded journal units and their programs finish
  wait_cycles(4 * cfg.pad_timeout + 20_000);
  stat_check_all(hits, misses);
  gc_stats_check("stats_counts");

  // The run must have moved what it checks
  retries = 0;
  for (int n = 0; n < RetryLevels; n++) retries += mdl_stat(MdlRetry + n);
  if (mdl_stat(MdlReadUnsure) != 0 || mdl_stat(MdlWriteUnsure) != 0 || mdl_stat(MdlTrimUnsure) != 0)
    tb_error("the model could not tell every read, write or trim unit");
  if (mdl_stat(MdlHostRead) == 0 || mdl_stat(MdlHostWrite) == 0 || mdl_stat(MdlHostTrim) == 0
      || mdl_stat(MdlJrnlProg) == 0 || mdl_stat(MdlProgFail) == 0 || mdl_stat(MdlEraseFail) == 0 || retries == 0
      || hits == 0 || misses == 0)
    tb_error("the run left a checked counter at zero");

  // Nothing in this run needs a rebuild
  regs.rd(StatRegRecon, value);
  stat_expect("units rebuilt", value, 0);
  if (recon_writes != 0) tb_error($sformatf("%0d rebuilt units written in a run with no uncorrectable unit", recon_writes));

  // A second read of a quiet block finds the counters cleared and the totals kept
  foreach (cleared[i]) begin
    regs.rd(cleared[i], value);
    if (value != 0) tb_error($sformatf("statistics register %03h reads %0d after it was read", cleared[i], value));
  end
  regs.rd(StatRegProgFail, value);
  stat_expect("program failures kept", value, mdl_stat(MdlProgFail));

  // Three reads of one unit on a quiet block: the second and third lookups find the line
  requests = mdl_stat(MdlMapcRequest);
  for (int i = 0; i < 3; i++) begin
    hst.read(0, 5, 1);
    hst.drain();
  end
  regs.rd(StatRegMapcHit, value);
  hits = value;
  regs.rd(StatRegMapcMiss, value);
  misses = value;
  $display("[%0d] stats: three reads of one unit, %0d hits, %0d misses", cycle, hits, misses);
  if (mdl_stat(MdlMapcRequest) - requests != 3)
    tb_error($sformatf("%0d map-cache requests for three reads", mdl_stat(MdlMapcRequest) - requests));
  if (hits + misses != 3 || hits < 2) tb_error("repeated lookups of one line did not hit");

  // The first program failure reached the limit of 1
  regs.rd(RegIrqStatus, value);
  if (!value[StatLimitIrq]) tb_error($sformatf("IRQ_STATUS=%h without STAT_LIMIT after program failures", value));
endtask

// Media faults known to the model
ppa_t forced_pages[$];

function automatic int member_of(ppa_t p);
  return int'(p.ch) * 8 + int'(p.die) * 2 + int'(p.plane);
endfunction

function automatic bit page_forced(ppa_t p);
  return forced_ecc.exists(page_key(p.ch, p.die, p.plane, p.block, p.page));
endfunction

// Make a plane page uncorrectable at every retry level
function automatic void force_page(ppa_t p);
  forced_ecc[page_key(p.ch, p.die, p.plane, p.block, p.page)] = 8;
  mdl_fault_force(int'(p.block), int'(p.page), member_of(p), 1);
  forced_pages.push_back(p);
  tb_note($sformatf("plane page blk %0d pg %0d ch%0d die%0d plane %0d is uncorrectable", p.block, p.page, p.ch, p.die,
                    p.plane));
endfunction

function automatic void clear_forced();
  foreach (forced_pages[i])
    mdl_fault_force(int'(forced_pages[i].block), int'(forced_pages[i].page), member_of(forced_pages[i]), 0);
  forced_pages.delete();
  forced_ecc.delete();
endfunction

int recon_stat_total;

// Start the fault model before bring-up and give it the masks after
task automatic fault_bring_up(tb_cfg_t c);
  mdl_fault_reset(c.channels, c.dies, c.planes);
  clear_forced();
  bring_up(c);
  for (int sb = 0; sb < c.blocks; sb++) mdl_fault_mask(sb, expected_mask(sb));
  recon_stat_total = 0;
endtask

function automatic ppa_t ppa_of_lba(int part, int lba);
  int entry = mdl_map_entry(int'(hst.part_map_base[part]) + lba);
  if (entry[31] == 1'b0) tb_error($sformatf("lba %0d of partition %0d is not mapped", lba, part));
  return ppa_t'(entry[29:0]);
endfunction

// Model's outcome of a READ: units rebuilt, member reads, and whether a unit fails
function automatic void predict_read(int part, int lba, int units, bit open_rule, output int rebuilt, output int reads,
                                     output bit media_error);
  rebuilt = 0;
  reads = 0;
  media_error = 0;
  for (int i = 0; i < units; i++) begin
    int entry = mdl_map_entry(int'(hst.part_map_base[part]) + lba + i);
    int n;
    if (entry[30]) media_error = 1;
    if (!entry[31] || !page_forced(ppa_t'(entry[29:0]))) continue;
    if (mdl_fault_rebuild(entry[29:0], int'(open_rule), n) != 0) begin
      rebuilt++;
      reads += n;
    end else begin
      media_error = 1;
    end
  end
endfunction

// STAT_RECON is a running total, so each check adds the units expected since the last
task automatic recon_stat_check(int expected_new);
  logic [31:0] value;
  recon_stat_total += expected_new;
  regs.rd(StatRegRecon, value);
  stat_expect("units rebuilt", value, recon_stat_total);
endtask

task automatic fault_model_check();
  if (mdl_fault_errors() != 0) tb_error($sformatf("%0d fault model errors", mdl_fault_errors()));
endtask

// Units that stay uncorrectable are rebuilt from their closed rows
task automatic test_recon_read();
  tb_cfg_t c = small_cfg();
  int rebuilt;
  int reads;
  bit media_error;
  fault_bring_up(c);
  hst.write(0, 0, 256);
  hst.drain();

  // Break two plane pages in different rows at every retry level
  force_page(ppa_of_lba(0, 5));
  force_page(ppa_of_lba(0, 70));
  predict_read(0, 0, 112, 0, rebuilt, reads, media_error);
  tb_note($sformatf("reading 112 units, the model expects %0d rebuilt with %0d member reads", rebuilt, reads));
  if (rebuilt < 2 || media_error) tb_error("the forced pages do not give two rebuildable units");
  recon_member_reads = 0;
  recon_writes = 0;
  hst.read(0, 0, 112, media_error ? StMediaError : StSuccess);
  hst.drain();
  tb_note($sformatf("%0d rebuilt units written, %0d member reads", recon_writes, recon_member_reads));
  if (recon_writes != rebuilt) tb_error($sformatf("%0d rebuilt units written, model %0d", recon_writes, rebuilt));
  if (recon_member_reads != reads) tb_error($sformatf("%0d member reads, model %0d", recon_member_reads, reads));
  recon_stat_check(rebuilt);

  // Read the same units again from flash
  clear_forced();
  hst.read(0, 0, 112, StSuccess);
  hst.drain();
  check_superblocks();
  fault_model_check();
endtask

// Two uncorrectable members of one row end in MEDIA_ERROR, other rows rebuild
task automatic test_recon_double();
  tb_cfg_t c = small_cfg();
  ppa_t p0;
  int rebuilt[2];
  int reads[2];
  bit media_error[2];
  fault_bring_up(c);
  hst.write(0, 0, 256);
  hst.drain();

  p0 = ppa_of_lba(0, 5);
  force_page(p0);
  p0.plane = p0.plane ^ 1'b1;
  force_page(p0);
  force_page(ppa_of_lba(0, 200));
  predict_read(0, 5, 1, 0, rebuilt[0], reads[0], media_error[0]);
  predict_read(0, 200, 1, 0, rebuilt[1], reads[1], media_error[1]);
  if (!media_error[0] || media_error[1] || rebuilt[1] != 1)
    tb_error("the model does not see one failing and one rebuildable unit");
  recon_writes = 0;
  tb_note("reading a unit whose row has a second uncorrectable member");
  hst.read(0, 5, 1, StMediaError);
  hst.drain();
  tb_note("reading a unit whose row has no other failure");
  hst.read(0, 200, 1, StSuccess);
  hst.drain();
  tb_note($sformatf("%0d rebuilt units written", recon_writes));
  if (recon_writes != 1) tb_error($sformatf("%0d rebuilt units written, expected one", recon_writes));
  recon_stat_check(1);
  clear_forced();
  hst.read(0, 0, 256, StSuccess);
  hst.drain();
  check_superblocks();
  fault_model_check();
endtask

// Host reads of uncorrectable units while writes, trims and retries go on
task automatic test_recon_traffic();
  tb_cfg_t c = small_cfg();
  int rebuilt;
  int reads;
  bit media_error;
  int member_reads[$];
  logic [31:0] value;
  ecc_retry_permille = 200;
  ecc_level_max = 3;
  fault_bring_up(c);
  fill_range(0, 0, 1024);
  hst.drain();

  // One broken plane page in each of eight closed rows
  for (int k = 0; k < 8; k++) force_page(ppa_of_lba(0, 9 + 113 * k));
  predict_read(0, 0, 1024, 0, rebuilt, reads, media_error);
  tb_note($sformatf("the model expects %0d units rebuilt when all 1024 are read", rebuilt));
  if (media_error || rebuilt < 8) tb_error("the forced pages are not all rebuildable");

  // Every rebuild of a closed row reads each other good member of it once
  foreach (forced_pages[k]) begin
    int n;
    if (mdl_fault_rebuild(int'(forced_pages[k]), 0, n) != 0 && !(n inside {member_reads})) member_reads.push_back(n);
  end

  // Reads of partition 0 beside writes to both partitions and trims of partition 1
  recon_writes = 0;
  recon_member_reads = 0;
  recon_reads_per_write.delete();
  for (int i = 0; i < 240; i++) begin
    int units = 1 + $urandom % 16;
    int lba = $urandom % (1024 - units);
    case ($urandom % 6)
      0: hst.write(0, lba, units);
      1: hst.write(1, lba, units);
      2: hst.trim(1, lba, units);
      default: hst.read(0, lba, units, StSuccess);
    endcase
    if (i % 60 == 59) tb_note($sformatf("traffic: %0d commands, %0d units rebuilt", i + 1, recon_writes));
  end
  hst.drain();
  regs.rd(StatRegRecon, value);
  tb_note($sformatf("%0d rebuilt units written from %0d member units, STAT_RECON %0d", recon_writes,
                    recon_member_reads, value));
  if (recon_writes == 0) tb_error("no read reached a forced page");
  foreach (recon_reads_per_write[i])
    if (!(recon_reads_per_write[i] inside {member_reads}))
      tb_error($sformatf("rebuild %0d read %0d member units, the model expects %p", i, recon_reads_per_write[i],
                         member_reads));
  recon_stat_check(recon_writes);
  clear_forced();
  for (int lba = 0; lba < 1024; lba += 128) hst.read(0, lba, 128, StSuccess);
  hst.drain();
  check_superblocks();
  fault_model_check();
endtask

// Rebuild in a row whose parity page is not programmed yet uses the row's accumulator
task automatic test_recon_open_row();
  tb_cfg_t c = small_cfg();
  ppa_t p;
  int rebuilt;
  int reads;
  bit media_error;
  int parity;
  fault_bring_up(c);

  // Two whole rows, then one die program of the third
  hst.write(0, 0, 56);
  hst.drain();
  hst.write(0, 56, 8);
  hst.drain();
  p = ppa_of_lba(0, 57);
  parity = mdl_fault_parity_member(int'(p.block));
  if (mdl_fault_page_kind(int'(p.block), int'(p.page), parity, 0) != 0)
    tb_error("the row of lba 57 has its parity page already");
  force_page(p);
  predict_read(0, 56, 8, 1, rebuilt, reads, media_error);
  tb_note($sformatf("open row: the model expects %0d units rebuilt from %0d member reads", rebuilt, reads));
  if (media_error || rebuilt == 0) tb_error("the model cannot rebuild the open row");
  recon_writes = 0;
  hst.read(0, 56, 8, StSuccess);
  hst.drain();
  if (recon_writes != rebuilt) tb_error($sformatf("%0d rebuilt units written, model %0d", recon_writes, rebuilt));
  recon_stat_check(rebuilt);

  // Close the row and read everything back
  clear_forced();
  hst.write(0, 64, 64);
  hst.drain();
  hst.read(0, 0, 128, StSuccess);
  hst.drain();
  check_superblocks();
  fault_model_check();
endtask

// Mask of a superblock without the member blocks whose program failed
function automatic logic [63:0] retired_mask(int sb);
  logic [63:0] mask = expected_mask(sb);
  for (int m = 0; m < 64; m++)
    if (mask[m] && retired_block.exists(block_key(m / 8, (m / 2) % 4, m % 2, sb))) mask[m] = 1'b0;
  return mask;
endfunction

// Window fields of one superblock
task automatic window_read(int sb, output logic [31:0] state, output logic [63:0] mask, output logic [31:0] erase);
  logic [31:0] lo;
  logic [31:0] hi;
  regs.wr(RegSbInfoSel, sb);
  regs.rd(RegSbInfoState, state);
  regs.rd(RegSbInfoMaskLo, lo);
  regs.rd(RegSbInfoMaskHi, hi);
  regs.rd(RegSbInfoErase, erase);
  mask = {hi, lo};
endtask

// Length of the next run of unmapped units from the cursor up to end, at most
// 32 units, with the cursor moved to its start; 0 when none is left
function automatic int unmapped_run(int part, inout int cursor, input int end_lba);
  int run = 0;
  while (cursor < end_lba && mdl_map_entry(int'(hst.part_map_base[part]) + cursor) != 0) cursor++;
  while (cursor + run < end_lba && run < 32 && mdl_map_entry(int'(hst.part_map_base[part]) + cursor + run) == 0) run++;
  return run;
endfunction

// Write new LBAs until GC has chosen the superblock, then wait for its erase.
// Writing on would keep the free count at GC_START and GC busy.
task automatic collect_until_erased(int sb, int erases, inout int fresh);
  longint unsigned start;
  int reuse = 0;
  int written = 0;
  while (mdl_sbt_state(sb) != int'(SbVictim) && mdl_sbt_erase_count(sb) == erases) begin
    int run;
    if (fresh + 32 <= int'(hst.part_capacity[0])) begin
      hst.write(0, fresh, 32);
      fresh += 32;
      run = 32;
    end else begin

      // Write the trimmed units below, because under the space bound new
      // LBAs alone run out before the free count reaches GC_START
      run = unmapped_run(0, reuse, fresh);
      if (run == 0) break;
      hst.write(0, reuse, run);
      reuse += run;
    end
    written += run;
    if (written >= 256) begin
      gc_drain();
      written = 0;
    end
  end
  gc_drain();
  start = cycle;
  while (mdl_sbt_erase_count(sb) == erases && cycle - start < 600_000) wait_cycles(1000);
  tb_note($sformatf("superblock %0d: erase count %0d after %0d cycles of waiting", sb, mdl_sbt_erase_count(sb),
                    cycle - start));
  wait_gc_idle();
endtask

// A failed program in the middle of a stripe: acknowledged data stays, the block is retired
task automatic test_prog_fail_stripe();
  tb_cfg_t c = gc_cfg(13, 8);
  int unsigned sbs[$];
  int filled;
  int fresh;
  int open_sb;
  int erases;
  logic [31:0] state;
  logic [31:0] erase;
  logic [63:0] mask;
  logic [31:0] value;
  strict_rule["write_seq"] = 1;
  strict_rule["retired_block_used"] = 1;
  gc_fast_flash();
  fault_bring_up(c);
  filled = 5 * sb_capacity(0) + 50;
  fill_and_close(0, filled, 5, sbs);
  for (int i = 0; i < sbs.size(); i++) shape_count(0, int'(sbs[i]), 0, filled, 40 + 20 * i);

  // Fail the second program into the open hot superblock from here, mid-row
  open_sb = int'(ppa_of_lba(0, filled - 1).block);
  if (mdl_sbt_state(open_sb) != int'(SbOpen)) tb_error($sformatf("superblock %0d of the last write is not OPEN", open_sb));
  fail_program_block = open_sb;
  fail_program_skip = 1;
  fresh = filled;
  while (fail_program_block >= 0 && fresh + 32 <= int'(hst.part_capacity[0])) begin
    hst.write(0, fresh, 32, HintDefault, StSuccess);
    fresh += 32;
    hst.drain();
  end
  gc_drain();
  foreach (retired_block[key])
    tb_note($sformatf("program failed in superblock %0d member %0d", key % 2048, key / 2048));
  if (retired_block.size() == 0) tb_error("no program failed");

  // Every acknowledged unit reads back
  for (int lba = 0; lba < fresh; lba += 256) hst.read(0, lba, (fresh - lba) < 256 ? (fresh - lba) : 256, StSuccess);
  gc_drain();
  regs.rd(StatRegProgFail, value);
  stat_expect("program failures", value, mdl_stat(MdlProgFail));

  // The superblock retires once its updates are in the journal
  for (int i = 0; i < 200; i++) begin
    regs.wr(RegSbInfoSel, open_sb);
    regs.rd(RegSbInfoState, state);
    if (state[2:0] != SbOpen) break;
    wait_cycles(500);
  end
  tb_note($sformatf("superblock %0d after its program failure: state %0d", open_sb, state[2:0]));
  if (state[2:0] != SbRetiring && state[2:0] != SbVictim) begin
    tb_error($sformatf("superblock %0d is in state %0d after a program failure, expected RETIRING", open_sb, state[2:0]));
    return;
  end
  if (mdl_sbt_state(open_sb) != int'(SbRetiring) && mdl_sbt_state(open_sb) != int'(SbVictim))
    tb_error($sformatf("superblock %0d: the journal did not make it RETIRING in the model", open_sb));

  // GC takes it first, and its erase leaves the failed block out
  erases = mdl_sbt_erase_count(open_sb);
  mdl_sbt_mark();
  collect_until_erased(open_sb, erases, fresh);
  gc_summary("prog_fail_stripe", 1);
  if (victim_log.size() == 0 || victim_log[0] != open_sb)
    tb_error($sformatf("first victim %0d, expected the RETIRING superblock %0d", victim_log.size() ? victim_log[0] : -1,
                       open_sb));
  window_read(open_sb, state, mask, erase);
  tb_note($sformatf("superblock %0d after collection: state %0d mask %h erase count %0d", open_sb, state[2:0], mask,
                    erase[15:0]));
  if (state[2:0] == SbBad) begin
    if ($countones(retired_mask(open_sb)) >= cfg.min_members)
      tb_error($sformatf("superblock %0d is BAD with %0d good members left", open_sb, $countones(retired_mask(open_sb))));
  end else if (mask != retired_mask(open_sb)) begin
    tb_error($sformatf("superblock %0d: mask %h after collection, expected %h without the failed block", open_sb, mask,
                       retired_mask(open_sb)));
  end
  foreach (retired_block[key])
    if (!mdl_fault_bad_seen(key % 2048, key / 2048))
      tb_error($sformatf("no SB_BAD record for superblock %0d member %0d", key % 2048, key / 2048));

  // The data is still all there after GC
  for (int lba = 0; lba < fresh; lba += 256) hst.read(0, lba, (fresh - lba) < 256 ? (fresh - lba) : 256, StSuccess);
  gc_quiet_check(0, fresh);
  fault_model_check();
endtask

// Victim with one live plane page made uncorrectable
task automatic gc_fault_setup(output int victim, output int filled, output ppa_t bad, ref int unsigned page_lbas[$]);
  int unsigned sbs[$];
  int unsigned lbas[$];
  victim = -1;
  filled = 6 * sb_capacity(0) + 100;
  fill_and_close(0, filled, 6, sbs);
  if (sbs.size() < 6) return;
  for (int i = 0; i < 6; i++) shape_count(0, int'(sbs[i]), 0, filled, i == 1 ? 24 : 60);
  victim = int'(sbs[1]);
  lbas_in_sb(0, victim, 0, filled, lbas);
  bad = ppa_of_lba(0, int'(lbas[0]));
  page_lbas.delete();
  foreach (lbas[i]) begin
    ppa_t p = ppa_of_lba(0, int'(lbas[i]));
    if (p.ch == bad.ch && p.die == bad.die && p.plane == bad.plane && p.page == bad.page) page_lbas.push_back(lbas[i]);
  end
  tb_note($sformatf("victim %0d: %0d live units, %0d on the page to break", victim, lbas.size(), page_lbas.size()));
endtask

// An uncorrectable page in a GC source is rebuilt from parity and relocated
task automatic test_gc_src_rebuild();
  tb_cfg_t c = gc_cfg(14, 8);
  int unsigned page_lbas[$];
  int victim;
  int filled;
  int fresh;
  int erases;
  ppa_t bad;
  gc_fast_flash();
  fault_bring_up(c);
  gc_fault_setup(victim, filled, bad, page_lbas);
  if (victim < 0) return;
  force_page(bad);
  foreach (page_lbas[i])
    if (mdl_fault_gc_source(int'(ppa_of_lba(0, int'(page_lbas[i])))) != 0)
      tb_error($sformatf("the model cannot rebuild lba %0d", page_lbas[i]));

  recon_writes = 0;
  erases = mdl_sbt_erase_count(victim);
  fresh = filled;
  mdl_sbt_mark();
  collect_until_erased(victim, erases, fresh);
  gc_summary("gc_src_rebuild", 1);
  tb_note($sformatf("%0d rebuilt units written, %0d LOST records", recon_writes, mdl_sbt_losts()));
  if (mdl_sbt_erase_count(victim) == erases) tb_error($sformatf("victim %0d was not erased", victim));
  if (mdl_sbt_losts() != 0) tb_error($sformatf("%0d units committed LOST, the model rebuilds them all", mdl_sbt_losts()));
  if (recon_writes < page_lbas.size())
    tb_error($sformatf("%0d rebuilt units written for %0d live units on the broken page", recon_writes, page_lbas.size()));
  recon_stat_check(recon_writes);
  foreach (page_lbas[i]) hst.read(0, page_lbas[i], 1, StSuccess);
  clear_forced();
  gc_quiet_check(0, fresh);
  fault_model_check();
endtask

// An uncorrectable GC source whose member was marked bad after its row was
// written cannot be rebuilt: its units become LOST
task automatic test_gc_src_lost();
  tb_cfg_t c = gc_cfg(14, 8);
  int unsigned page_lbas[$];
  int victim;
  int filled;
  int fresh;
  int erases;
  int lost;
  ppa_t bad;
  logic [1:0] resp;
  logic [31:0] value;
  logic [31:0] state;
  logic [31:0] erase;
  logic [63:0] mask;
  gc_fast_flash();
  fault_bring_up(c);
  gc_fault_setup(victim, filled, bad, page_lbas);
  if (victim < 0) return;
  if (page_lbas.size() < 3) tb_error($sformatf("only %0d live units on the page, the test needs three", page_lbas.size()));

  // Mark the member block bad in service, on a quiet block
  gc_drain();
  hst.flush();
  gc_drain();
  wait_gc_idle();
  regs.write(RegCtrl, 0, resp);
  regs.write(RegBbtEntry, 32'h8000_0000 | (member_of(bad) << 16) | victim, resp);
  if (resp != 2'b00) tb_error("BBT_ENTRY refused while disabled");

  // The enable restarts the completion ring at phase 1, so clear the old entries
  tb_dram_fill64(CqBase, CqEntryBytes * RingEntries, 0);
  regs.write(RegCtrl, 1 << CtrlEnable, resp);
  if (resp != 2'b00) tb_error("enable after the bad-block write refused");
  poll_status(StatusReady, 1, 5000, "enable after the bad-block write");
  hst.reset_state();
  factory_bad[block_key(bad.ch, bad.die, bad.plane, victim)] = 1;
  mdl_fault_mask(victim, expected_mask(victim));
  force_page(bad);

  // The host read fails, GC commits the units LOST
  foreach (page_lbas[i])
    if (mdl_fault_gc_source(int'(ppa_of_lba(0, int'(page_lbas[i])))) != 1)
      tb_error($sformatf("the model does not expect lba %0d to become LOST", page_lbas[i]));
  hst.read(0, page_lbas[0], 1, StMediaError);
  gc_drain();
  erases = mdl_sbt_erase_count(victim);
  fresh = filled;
  mdl_sbt_mark();
  collect_until_erased(victim, erases, fresh);
  gc_summary("gc_src_lost", 1);
  if (mdl_sbt_erase_count(victim) == erases) tb_error($sformatf("victim %0d was not erased", victim));
  window_read(victim, state, mask, erase);
  mdl_sbt_sync(victim, int'(state[2:0]), state[2:0] == SbBad ? 0 : cfg.pages * 4 * ($countones(mask) - 1),
               int'(erase[15:0]));
  if (mask != expected_mask(victim))
    tb_error($sformatf("superblock %0d: mask %h, expected %h", victim, mask, expected_mask(victim)));
  clear_forced();

  // Lost units read MEDIA_ERROR until written or trimmed
  lost = 0;
  foreach (page_lbas[i]) begin
    if (mdl_is_lost(int'(hst.part_map_base[0]) + int'(page_lbas[i]))) lost++;
    else tb_error($sformatf("lba %0d is not marked LOST", page_lbas[i]));
    hst.read(0, page_lbas[i], 1, StMediaError);
  end
  gc_drain();
  regs.rd(StatRegLost, value);
  stat_expect("units lost", value, mdl_sbt_losts());
  if (mdl_sbt_losts() != lost) tb_error($sformatf("%0d LOST records for %0d lost units", mdl_sbt_losts(), lost));
  hst.write(0, page_lbas[0], 1, HintDefault, StSuccess);
  hst.trim(0, page_lbas[1], 1, StSuccess);
  gc_drain();
  hst.read(0, page_lbas[0], 1, StSuccess);
  hst.read(0, page_lbas[1], 1, StSuccess);
  for (int i = 2; i < page_lbas.size(); i++) hst.read(0, page_lbas[i], 1, StMediaError);
  gc_drain();
  check_superblocks(0, 1);
  check_map_dram();
  fault_model_check();
endtask

// Every GC erase fails, so the pool shrinks to nothing: writes end in NO_SPACE,
// reads carry on, and no acknowledged write is lost
task automatic test_erase_fail_last_free();
  tb_cfg_t c = gc_cfg(7, 8);
  logic [31:0] value;
  int bad_sbs;
  int pass;
  int pass_limit;
  int format_erases[int];
  c.part_op = '{25, 7};
  strict_rule["erase_failed_program"] = 1;
  gc_fast_flash();
  fault_bring_up(c);
  for (int sb = c.part_first[0]; sb <= c.part_last[0]; sb++) format_erases[sb] = mdl_sbt_erase_count(sb);
  fail_erase_block = -2;
  fail_erase_left = 1000;

  // Overwrite half of the partition until writes stop finding space. GC then
  // has victims with invalid units, and each of their erases fails. GC starts
  // only once the host has filled most of the pool, so the limit lets every
  // superblock be written four times over.
  pass_limit = 4 * (c.part_last[0] - c.part_first[0] + 1) * sb_capacity(0) / (int'(hst.part_capacity[0]) / 2) + 1;
  for (pass = 0; pass < pass_limit && !hst.status_seen.exists(StNoSpace); pass++) begin
    fill_range(0, 0, int'(hst.part_capacity[0]) / 2);
    gc_drain(3_000_000);
    regs.rd(RegPartFree, value);
    tb_note($sformatf("pass %0d: %0d erase failures, PART_FREE %0d, %0d NO_SPACE completions", pass, stat_erase_fails,
                      value, hst.status_seen.exists(StNoSpace) ? hst.status_seen[StNoSpace] : 0));
  end
  foreach (hst.status_seen[s])
    if (s != StSuccess && s != StNoSpace) tb_error($sformatf("%0d completions with status %02h", hst.status_seen[s], s));
  if (stat_erase_fails == 0) tb_error("no GC erase was attempted");
  if (!hst.status_seen.exists(StNoSpace)) tb_error("writes kept finding space although every GC erase failed");
  regs.rd(RegIrqStatus, value);
  if (!value[IrqNoSpace]) tb_error("IRQ_STATUS.NO_SPACE not set");

  // Superblocks whose erases failed left the pool
  bad_sbs = 0;
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++) begin
    logic [31:0] state;
    logic [31:0] erase;
    logic [63:0] mask;
    window_read(sb, state, mask, erase);
    if (state[2:0] == SbBad) bad_sbs++;
    if (state[2:0] == SbFree && int'(erase[15:0]) != format_erases[sb])
      tb_error($sformatf("superblock %0d is FREE after an erase although every GC erase fails", sb));
  end
  tb_note($sformatf("%0d superblocks BAD after %0d erase failures", bad_sbs, stat_erase_fails));
  if (bad_sbs == 0) tb_error("no superblock left the pool as BAD");
  regs.rd(StatRegEraseFail, value);
  stat_expect("erase failures", value, mdl_stat(MdlEraseFail));

  // Reads carry on and return the last acknowledged data
  fail_erase_left = 0;
  for (int lba = 0; lba < int'(hst.part_capacity[0]); lba += 256)
    hst.read(0, lba, (int'(hst.part_capacity[0]) - lba) < 256 ? (int'(hst.part_capacity[0]) - lba) : 256, StSuccess);
  gc_drain();
  check_superblocks();
  fault_model_check();
endtask

// Show the model's superblocks once, when no command has completed for the given cycles
task automatic stall_picture(longint unsigned quiet);
  longint unsigned last = cycle;
  int unsigned seen = hst.completions;
  forever begin
    wait_cycles(1000);
    if (hst.completions != seen || hst.in_flight == 0) begin
      seen = hst.completions;
      last = cycle;
    end else if (cycle - last > quiet) begin
      tb_note($sformatf("no completion for %0d cycles with %0d commands in flight, %0d free (model)", cycle - last,
                        hst.in_flight, mdl_sbt_free(0)));
      for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++)
        tb_note($sformatf("  superblock %0d: state %0d owner %0d count %0d capacity %0d", sb, mdl_sbt_state(sb),
                          mdl_sbt_owner(sb), mdl_sbt_count(sb), mdl_sbt_capacity(sb)));
      return;
    end
  end
endtask

// Failed host, GC and metadata programs on the smallest partition the space bound
// accepts at GC_START 2. The failures take members from two superblocks and can
// leave one free superblock with a victim in collection, which GC must finish
// with that superblock. No WRITE may wait for ever, and NO_SPACE is the worst
// outcome.
task automatic test_gc_fail_last_free_stall(string name, int commands);
  tb_cfg_t c = tiny_cfg();
  int capacity;
  int lba;
  int reads;
  int meta_armed;
  int free;
  longint unsigned start;
  c.pad_timeout = 256;
  c.ckpt_rate = 8;
  strict_rule["write_seq"] = 1;
  strict_rule["retired_block_used"] = 1;
  dram_lat_min = 20;
  dram_lat_max = 60;
  gc_fast_flash();
  t_prog = 40;
  t_prog_max = 150;
  bring_up(c);
  gc_stats_clear();
  capacity = int'(hst.part_capacity[0]);
  hst.max_in_flight = 16;
  fork
    stall_picture(100_000);
  join_none
  tb_note($sformatf("%s: %0d superblocks of %0d units, OP_PCT %0d, capacity %0d", name, 8, sb_units_of(cfg),
                    cfg.part_op[0], capacity));

  // Fail the 3rd host program and the 1st GC program from here
  foreach (class_programs[k]) class_programs[k] = 0;
  class_fail_at[ProgClassHost].push_back(3);
  class_fail_at[ProgClassGc].push_back(1);

  // Fill the capacity
  lba = 0;
  while (lba < capacity) begin
    int units = 1 + $urandom % 8;
    if (units > capacity - lba) units = capacity - lba;
    hst.write(0, lba, units, HintDefault, -1);
    lba += units;
  end
  gc_drain(1_000_000);
  read_free(0, free);
  tb_note($sformatf("%s: filled at cycle %0d, PART_FREE %0d, %0d host and %0d GC programs", name, cycle, free,
                    class_programs[ProgClassHost], class_programs[ProgClassGc]));

  // Overwrite with reads among the writes, and fail a later metadata program
  // once the GC program has failed
  meta_armed = 0;
  reads = 0;
  start = cycle;
  for (int i = 0; i < commands && errors == 0; i++) begin
    int units = 1 + $urandom % 4;
    int at = $urandom % (capacity - units + 1);
    if (!meta_armed && class_programs[ProgClassGc] >= 1) begin
      class_fail_at[ProgClassMeta].push_back(class_programs[ProgClassMeta] + 4);
      meta_armed = 1;
      tb_note($sformatf("%s: GC program failed by cycle %0d, metadata program %0d will fail", name, cycle,
                        class_programs[ProgClassMeta] + 4));
    end
    if ($urandom % 4 == 0) begin
      hst.read(0, at, units);
      reads++;
    end else begin
      hst.write(0, at, units, $urandom % 3, -1);
    end
    if (i % 100 == 99) begin
      read_free(0, free);
      tb_note($sformatf("%s: %0d commands by cycle %0d, PART_FREE %0d, %0d victims, %0d NO_SPACE", name, i + 1,
                        cycle, free, victim_log.size(),
                        hst.status_seen.exists(StNoSpace) ? hst.status_seen[StNoSpace] : 0));
    end
  end
  gc_drain(500_000);
  tb_note($sformatf("%s: %0d commands (%0d reads) in %0d cycles, longest WRITE %0d cycles", name, commands, reads,
                    cycle - start, hst.write_life_max[0]));
  tb_note($sformatf("%s: programs %0d host, %0d GC, %0d metadata, %0d failures", name,
                    class_programs[ProgClassHost], class_programs[ProgClassGc], class_programs[ProgClassMeta],
                    stat_prog_fails));
  if (class_programs[ProgClassHost] < 3 || class_programs[ProgClassGc] < 1)
    tb_error("the host or GC program that was to fail never came");
  if (!meta_armed || class_programs[ProgClassMeta] < class_fail_at[ProgClassMeta][0])
    tb_error("the metadata program that was to fail never came");
  foreach (hst.status_seen[st])
    if (st != StSuccess && st != StNoSpace) tb_error($sformatf("%0d completions with status %02h", hst.status_seen[st], st));

  // GC settles with no victim left over, and the data reads back
  wait_gc_idle(50_000, 1_000_000);
  dump_superblocks(0);
  for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++)
    if (mdl_sbt_state(sb) == int'(SbVictim))
      tb_error($sformatf("superblock %0d is still a victim with a count of %0d once GC is idle", sb, mdl_sbt_count(sb)));
  rules_summary(name);
  for (int at = 0; at < capacity; at += 64) hst.read(0, at, (capacity - at) < 64 ? (capacity - at) : 64, StSuccess);
  gc_drain();
  check_superblocks();
  check_map_dram();
endtask

// Failed journal and checkpoint programs and a failed metadata erase under traffic.
// Each metadata superblock keeps two dies, and random failures take at most one die
// of each, which the FORMAT rule of the metadata range covers.
task automatic test_meta_fail();
  tb_cfg_t c = small_cfg();
  int dies_kept = 2;
  int one_die = 1;
  int permille = 500;
  int erases_start;
  int meta_erases;
  int fails_before;
  int journal_fails;
  int ckpt_fails;
  bit ckpt_batch;
  logic [31:0] value;
  void'($value$plusargs("META_DIES=%d", dies_kept));
  void'($value$plusargs("ONE_DIE=%d", one_die));
  void'($value$plusargs("FAIL_PERMILLE=%d", permille));
  c.pages = 16;
  c.part_first = '{0, 10};
  c.part_last = '{9, 19};
  c.ckpt_rate = 15;
  strict_rule["erase_failed_program"] = 1;
  strict_rule["write_seq"] = 1;

  // Keep the first dies in stripe order of every metadata superblock
  for (int sb = c.meta_first; sb <= c.meta_last; sb++)
    for (int ch = 0; ch < 2; ch++)
      for (int d = 0; d < 2; d++)
        for (int p = 0; p < 2; p++)
          if (d * 2 + ch >= dies_kept) factory_bad[block_key(ch, d, p, sb)] = 1;
  tb_note($sformatf("metadata superblocks of %0d dies, failures at %0d permille, %s", dies_kept, permille,
                    one_die ? "at most one die a superblock" : "unlimited"));
  fault_bring_up(c);

  // Fail the next erase of superblock 61 and keep program failures out of it
  fail_erase_block = 61;
  fail_erase_left = 1;
  prog_fail_one_die = bit'(one_die);
  sb_die_lost.delete();
  sb_die_lost[61] = 1;
  erases_start = stat_erases;
  journal_fails = 0;
  ckpt_fails = 0;

  // Run every batch that injects program failures, even when the range has
  // already been reclaimed five times. Failures go on past batch 12 only until
  // both kinds have failed.
  for (int batch = 0; batch < 60 && (batch < 12 || (stat_erases - erases_start) < 5
                                     || (batch < 24 && (journal_fails == 0 || ckpt_fails == 0))); batch++) begin
    ckpt_batch = bit'(batch % 2);
    prog_fail_kind = !ckpt_batch ? int'(OobJournal) : (batch % 4 == 1 ? int'(OobCkptMap) : int'(OobCkptBitmap));
    prog_fail_permille = batch < 24 ? permille : 0;

    // Leave the spare dies to the kind that has not failed yet
    if ((ckpt_batch ? ckpt_fails : journal_fails) != 0 && (ckpt_batch ? journal_fails : ckpt_fails) == 0)
      prog_fail_permille = 0;
    if (batch >= 12 && journal_fails != 0 && ckpt_fails != 0) prog_fail_permille = 0;
    fails_before = int'(stat_prog_fails);
    if (prog_fail_permille != 0)
      tb_note($sformatf("batch %0d: %0d permille of %s programs fail", batch, prog_fail_permille,
                        oob_kind_e'(prog_fail_kind)));
    random_traffic(40, 1024, 8, 60, 30, 5, 5);
    hst.drain();
    if (ckpt_batch) ckpt_fails += int'(stat_prog_fails) - fails_before;
    else journal_fails += int'(stat_prog_fails) - fails_before;
    if (batch % 5 == 4)
      tb_note($sformatf("batch %0d: %0d metadata erases (%0d failed), %0d program failures", batch,
                        stat_erases - erases_start, stat_erase_fails, stat_prog_fails));
  end
  prog_fail_permille = 0;
  meta_erases = stat_erases - erases_start;
  tb_note($sformatf("%0d metadata erases, %0d failed, %0d failed journal and %0d failed checkpoint programs",
                    meta_erases, stat_erase_fails, journal_fails, ckpt_fails));

  // Count the dies that each metadata superblock lost
  for (int sb = cfg.meta_first; sb <= cfg.meta_last; sb++) begin
    bit die_hit[int];
    foreach (retired_block[k]) if (k % 2048 == sb) die_hit[(k / 2048) / 2] = 1;
    foreach (grown_bad[k]) if (k % 2048 == sb) die_hit[(k / 2048) / 2] = 1;
    tb_note($sformatf("metadata superblock %0d lost %0d dies", sb, die_hit.size()));
    if (one_die && die_hit.size() > 1)
      tb_error($sformatf("superblock %0d lost %0d dies, the stimulus allows one", sb, die_hit.size()));
  end
  if (stat_erase_fails != 1) tb_error($sformatf("%0d erase failures, the test needs the one of superblock 61", stat_erase_fails));
  if (journal_fails == 0) tb_error("no journal program failed");
  if (ckpt_fails == 0) tb_error("no checkpoint program failed");
  if (meta_erases < 5) tb_error($sformatf("metadata range reclaimed only %0d times", meta_erases));
  hst.flush();
  for (int p = 0; p < 2; p++)
    for (int lba = 0; lba < 1024; lba += 64) hst.read(p, lba, 64, StSuccess);
  hst.drain();
  regs.rd(StatRegProgFail, value);
  stat_expect("program failures", value, mdl_stat(MdlProgFail));
  regs.rd(StatRegEraseFail, value);
  stat_expect("erase failures", value, mdl_stat(MdlEraseFail));
  check_superblocks();
  if (ckpt_map_checked == 0) tb_error("no map segment checked");
  fault_model_check();
endtask

// Request a format that the metadata range rules must refuse
task automatic fmt_refused(tb_cfg_t c, string what);
  logic [31:0] value;
  logic [1:0] resp;
  cfg = c;

  // Stop polling the completion ring, which holds no entry of this enable. Wait a
  // cycle first, because the poller sets running when it starts at time zero.
  wait_cycles(1);
  hst.running = 0;
  reset_dut();
  poll_status(StatusBbtReady, 1, 20000, "bad-block table clear");
  write_config(c);
  regs.write(RegCtrl, (1 << CtrlEnable) | (1 << CtrlFormat), resp);
  regs.rd(RegStatus, value);
  if (resp != 2'b10 || !value[StatusConfigError] || value[StatusEnabled] || value[StatusSpaceError+:2] != 2'b00)
    tb_error($sformatf("format with %s: resp %0d, STATUS=%h", what, resp, value));
  else tb_note($sformatf("format refused with %s", what));
endtask

// FORMAT refused where one failed die leaves a metadata superblock below MIN_MEMBERS and
// where the range passes 33 superblocks, and accepted one step inside each limit
task automatic test_fmt_meta_limits();
  tb_cfg_t c = small_cfg();
  c.ckpt_rate = 8;
  c.part_first = '{0, 15};
  c.part_last = '{14, 29};
  c = fit_space_bound(c);

  // Spare die
  c.min_members = 7;
  fmt_refused(c, "MIN_MEMBERS 7 of 8 members");
  c.min_members = 6;
  bring_up(c);
  tb_note("format accepted with MIN_MEMBERS 6 of 8 members");
  hst.write(0, 0, 8);
  hst.write(1, 100, 3, HintCold);
  hst.drain();
  hst.read(0, 0, 8);
  hst.read(1, 99, 5);
  hst.flush();
  hst.drain();
  check_superblocks();

  // Sealed groups
  c.min_members = 2;
  c.meta_first = 30;
  fmt_refused(c, "34 metadata superblocks");
  c.part_last[1] = 30;
  c.meta_first = 31;
  c = fit_space_bound(c);
  bring_up(c);
  tb_note("format accepted with 33 metadata superblocks");
  hst.write(0, 0, 8);
  hst.write(1, 200, 4);
  hst.drain();
  hst.read(0, 0, 8);
  hst.read(1, 200, 4);
  hst.flush();
  hst.drain();
  check_superblocks();
endtask

// Static wear leveling: cold data in one superblock while hot data cycles the rest
task automatic wear_run(string name, int passes, int threshold);
  tb_cfg_t c = gc_cfg(10, 8);
  int cold;
  int capacity;
  int unsigned cold_sbs[$];
  int spread;
  bit moved;
  c.part_op = '{50, 7};
  c.wl_threshold = threshold;
  gc_fast_flash();
  fault_bring_up(c);
  capacity = int'(hst.part_capacity[0]);
  cold = sb_capacity(0);
  fill_range(0, 0, cold);
  gc_drain();
  hst.flush();
  gc_drain();
  for (int lba = 0; lba < cold; lba++) begin
    int sb = int'(ppa_of_lba(0, lba).block);
    if (!(sb inside {cold_sbs})) cold_sbs.push_back(sb);
  end
  tb_note($sformatf("%s: %0d cold units in superblocks %p", name, cold, cold_sbs));

  // Hot data over the rest, written again in shuffled 32-unit runs
  fill_range(0, cold, capacity - cold, HintHot);
  gc_drain(3_000_000);
  for (int pass = 0; pass < passes; pass++) begin
    int runs[$];
    int lo = 0;
    int hi = 0;
    for (int lba = cold; lba < capacity; lba += 32) runs.push_back(lba);
    runs.shuffle();
    foreach (runs[i]) hst.write(0, runs[i], (capacity - runs[i]) < 32 ? (capacity - runs[i]) : 32, HintHot, StSuccess);
    gc_drain(3_000_000);
    lo = -1;
    for (int sb = cfg.part_first[0]; sb <= cfg.part_last[0]; sb++) begin
      if (mdl_sbt_state(sb) == int'(SbBad)) continue;
      if (lo < 0 || mdl_sbt_erase_count(sb) < lo) lo = mdl_sbt_erase_count(sb);
      if (mdl_sbt_erase_count(sb) > hi) hi = mdl_sbt_erase_count(sb);
    end
    spread = hi - lo;
    tb_note($sformatf("%s: pass %0d, %0d victims, erase counts %0d to %0d", name, pass, victim_log.size(), lo, hi));
  end
  wait_gc_idle();
  gc_summary(name, 1);

  // A cold superblock was chosen and its data moved
  moved = 0;
  foreach (cold_sbs[i]) if (cold_sbs[i] inside {victim_log}) moved = 1;
  if (!moved) tb_error($sformatf("no cold superblock of %p was collected", cold_sbs));
  $display("MEASURE %s: erase-count spread %0d after %0d hot passes with WL_THRESHOLD %0d", name, spread, passes,
           threshold);
  for (int lba = 0; lba < capacity; lba += 256) hst.read(0, lba, (capacity - lba) < 256 ? (capacity - lba) : 256, StSuccess);
  gc_quiet_check(0, capacity);
  fault_model_check();
endtask

task automatic test_wear_level_long();
  wear_run("wear_level_long", 30, 4);
endtask

task automatic run_fault_test(string name, output bit found);
  found = 1;
  case (name)
    "stats_counts": test_stats_counts();
    "recon_read": test_recon_read();
    "recon_double": test_recon_double();
    "recon_traffic": test_recon_traffic();
    "recon_open_row": test_recon_open_row();
    "prog_fail_stripe": test_prog_fail_stripe();
    "gc_src_rebuild": test_gc_src_rebuild();
    "gc_src_lost": test_gc_src_lost();
    "erase_fail_last_free": test_erase_fail_last_free();
    "gc_fail_last_free_stall": test_gc_fail_last_free_stall(name, 400);
    "gc_fail_traffic_long": test_gc_fail_last_free_stall(name, 3000);
    "meta_fail": test_meta_fail();
    "fmt_meta_limits": test_fmt_meta_limits();
    "wear_level_long": test_wear_level_long();
    default: found = 0;
  endcase
endtask
