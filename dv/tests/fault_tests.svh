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
  logic [11:0] unbuilt[] = '{StatRegRecon};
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

  foreach (unbuilt[i]) begin
    regs.rd(unbuilt[i], value);
    if (value != 0) tb_error($sformatf("statistics register %03h of a part not built reads %0d", unbuilt[i], value));
  end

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

function automatic ppa_t ppa_of_lba(int part, int lba);
  int entry = mdl_map_entry(int'(hst.part_map_base[part]) + lba);
  if (entry[31] == 1'b0) tb_error($sformatf("lba %0d of partition %0d is not mapped", lba, part));
  return ppa_t'(entry[29:0]);
endfunction

// Count the units of a range whose plane page is forced uncorrectable
function automatic int forced_units(int part, int lba, int units);
  int count = 0;
  for (int i = 0; i < units; i++) begin
    ppa_t p = ppa_of_lba(part, lba + i);
    if (forced_ecc.exists(page_key(p.ch, p.die, p.plane, p.block, p.page))) count++;
  end
  return count;
endfunction

function automatic int good_members(tb_cfg_t c);
  return c.channels * c.dies * c.planes;
endfunction

// Units that stay uncorrectable are rebuilt from their closed rows
task automatic test_recon_read();
  tb_cfg_t c = small_cfg();
  ppa_t p0;
  ppa_t p1;
  int expected;
  bring_up(c);
  hst.write(0, 0, 256);
  hst.drain();

  // Break two plane pages in different rows at every retry level
  p0 = ppa_of_lba(0, 5);
  p1 = ppa_of_lba(0, 70);
  forced_ecc[page_key(p0.ch, p0.die, p0.plane, p0.block, p0.page)] = 8;
  forced_ecc[page_key(p1.ch, p1.die, p1.plane, p1.block, p1.page)] = 8;
  expected = forced_units(0, 0, 112);
  tb_note($sformatf("reading 112 units, %0d of them on uncorrectable plane pages", expected));
  recon_rebuilt = 0;
  recon_failed = 0;
  recon_member_reads = 0;
  hst.read(0, 0, 112, StSuccess);
  hst.drain();
  tb_note($sformatf("%0d units rebuilt, %0d failed, %0d member reads", recon_rebuilt, recon_failed,
                    recon_member_reads));
  if (expected < 2) tb_error("the forced plane pages hold fewer than two host units");
  if (recon_rebuilt != expected || recon_failed != 0)
    tb_error($sformatf("%0d rebuilt and %0d failed, expected %0d rebuilt", recon_rebuilt, recon_failed,
                       expected));
  if (recon_member_reads != expected * (good_members(c) - 1))
    tb_error($sformatf("%0d member reads, expected %0d", recon_member_reads,
                       expected * (good_members(c) - 1)));
  forced_ecc.delete();

  // Read the same units again from flash
  hst.read(0, 0, 112, StSuccess);
  hst.drain();
  check_superblocks();
endtask

// Two uncorrectable members of one row end in MEDIA_ERROR, other rows rebuild
task automatic test_recon_double();
  tb_cfg_t c = small_cfg();
  ppa_t p0;
  ppa_t p1;
  bring_up(c);
  hst.write(0, 0, 256);
  hst.drain();

  p0 = ppa_of_lba(0, 5);
  p1 = ppa_of_lba(0, 200);
  forced_ecc[page_key(p0.ch, p0.die, p0.plane, p0.block, p0.page)] = 8;
  forced_ecc[page_key(p0.ch, p0.die, p0.plane ^ 1'b1, p0.block, p0.page)] = 8;
  forced_ecc[page_key(p1.ch, p1.die, p1.plane, p1.block, p1.page)] = 8;
  recon_rebuilt = 0;
  recon_failed = 0;
  tb_note("reading a unit whose row has a second uncorrectable member");
  hst.read(0, 5, 1, StMediaError);
  hst.drain();
  tb_note("reading a unit whose row has no other failure");
  hst.read(0, 200, 1, StSuccess);
  hst.drain();
  tb_note($sformatf("%0d units rebuilt, %0d failed", recon_rebuilt, recon_failed));
  if (recon_rebuilt != 1 || recon_failed != 1)
    tb_error($sformatf("%0d rebuilt and %0d failed, expected one of each", recon_rebuilt, recon_failed));
  forced_ecc.delete();
  hst.read(0, 0, 256, StSuccess);
  hst.drain();
  check_superblocks();
endtask

task automatic run_fault_test(string name, output bit found);
  found = 1;
  case (name)
    "stats_counts": test_stats_counts();
    "recon_read": test_recon_read();
    "recon_double": test_recon_double();
    default: found = 0;
  endcase
endtask
