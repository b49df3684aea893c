// Failure, reconstruction, wear and statistics tests

// Rebuild outcomes and member reads, counted at the parity unit's ports
int recon_rebuilt;
int recon_failed;
int recon_member_reads;

always @(posedge clk) begin
  if (u_dut.rebuilt_valid) begin
    if (u_dut.rebuilt.err) recon_failed++;
    else recon_rebuilt++;
  end
  if (u_dut.rebuild_rd_valid && u_dut.rebuild_rd_ready) recon_member_reads++;
end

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
    "recon_read": test_recon_read();
    "recon_double": test_recon_double();
    default: found = 0;
  endcase
endtask
