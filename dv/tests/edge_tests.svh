// Edge-case tests: pads in rebuilds, reset ports, early cuts, power-fail glitch

// Wait until no die port has offered a header for quiet cycles in a row
task automatic wait_die_quiet(int quiet, int limit, string what);
  int still = 0;
  int waited = 0;
  while (still < quiet && waited < limit) begin
    @(negedge clk);
    waited++;
    if (|die_req_valid || |die_unit_valid || |die_rsp_valid || |die_runit_valid) still = 0;
    else still++;
  end
  if (still < quiet) tb_error($sformatf("%s: die ports still busy after %0d cycles", what, limit));
  else tb_note($sformatf("%s: die ports quiet for %0d cycles, %0d cycles after the wait began", what, quiet, waited));
endtask

// Kinds of the four units of each member page in the row of a PPA
function automatic string row_kinds(ppa_t p);
  string text = "";
  logic [63:0] mask = expected_mask(int'(p.block));
  for (int m = 0; m < 64; m++) begin
    if (!mask[m]) continue;
    text = {text, $sformatf(" m%0d:", m)};
    for (int u = 0; u < 4; u++) text = {text, $sformatf("%0d", mdl_fault_page_kind(int'(p.block), int'(p.page), m, u))};
  end
  return text;
endfunction

// Pad units in the row of a PPA
function automatic int row_pads(ppa_t p);
  int pads = 0;
  logic [63:0] mask = expected_mask(int'(p.block));
  for (int m = 0; m < 64; m++)
    for (int u = 0; u < 4; u++)
      if (mask[m] && mdl_fault_page_kind(int'(p.block), int'(p.page), m, u) == int'(OobPad))
        pads++;
  return pads;
endfunction

// Break the page of one LBA, read it and check the rebuilt data
task automatic pad_rebuild_read(int lba, int units, bit open_row, string what);
  ppa_t p = ppa_of_lba(0, lba);
  int rebuilt;
  int reads;
  bit media_error;
  tb_note($sformatf("%s: lba %0d at blk %0d pg %0d ch%0d die%0d plane %0d unit %0d, row kinds%s", what, lba, p.block,
                    p.page, p.ch, p.die, p.plane, p.unit, row_kinds(p)));
  if (row_pads(p) == 0) tb_error($sformatf("%s: the row of lba %0d holds no pad unit", what, lba));
  force_page(p);
  predict_read(0, lba, units, open_row, rebuilt, reads, media_error);
  tb_note($sformatf("%s: the model expects %0d units rebuilt from %0d member reads", what, rebuilt, reads));
  if (media_error || rebuilt == 0) tb_error($sformatf("%s: the model cannot rebuild lba %0d", what, lba));
  recon_writes = 0;
  recon_member_reads = 0;
  hst.read(0, lba, units, StSuccess);
  hst.drain();
  tb_note($sformatf("%s: %0d rebuilt units written from %0d member reads", what, recon_writes, recon_member_reads));
  if (recon_writes != rebuilt) tb_error($sformatf("%s: %0d rebuilt units written, model %0d", what, recon_writes, rebuilt));
  clear_forced();
endtask

function automatic tb_cfg_t pad_rebuild_cfg();
  tb_cfg_t c = small_cfg();
  c.blocks = 32;
  c.pages = 8;
  c.meta_first = 0;
  c.meta_last = 3;
  c.part_first = '{4, 18};
  c.part_last = '{17, 31};
  c.part_op = '{0, 0};
  c.pad_timeout = 256;
  c.retry_max = 1;
  return c;
endfunction

// Rebuild of a unit whose row holds the pad units of a lone write, from the
// closed row and from the accumulator of an open row
task automatic test_pad_rebuild();
  int units = 1 + int'($urandom % 3);
  int open_units = 1 + int'($urandom % 3);
  fault_bring_up(pad_rebuild_cfg());

  // Pad a lone write, then close its row
  tb_note($sformatf("writing %0d units at lba 100 alone", units));
  hst.write(0, 100, units);
  hst.drain();
  wait_die_quiet(2 * cfg.pad_timeout + t_prog, 200_000, "after the lone write");
  tb_note("writing 28 units at lba 300 to close the row");
  hst.write(0, 300, 28);
  hst.drain();

  // Fill five more rows, so that no accumulator keeps the padded row and its rebuild reads flash
  tb_note("writing 140 units at lba 400 to move the accumulators on");
  for (int lba = 400; lba < 540; lba += 28) hst.write(0, lba, 28);
  hst.drain();
  wait_die_quiet(2 * cfg.pad_timeout + t_prog, 200_000, "after the row close");
  begin
    ppa_t p = ppa_of_lba(0, 100);
    int parity = mdl_fault_parity_member(int'(p.block));
    if (mdl_fault_page_kind(int'(p.block), int'(p.page), parity, 0) != int'(OobParity))
      tb_error("the row of lba 100 has no parity page on flash");
  end
  pad_rebuild_read(100, 1, 0, "closed row");

  // A second lone write opens a row that the accumulator keeps
  tb_note($sformatf("writing %0d units at lba 200 alone", open_units));
  hst.write(0, 200, open_units);
  hst.drain();
  wait_die_quiet(2 * cfg.pad_timeout + t_prog, 200_000, "after the second lone write");
  begin
    ppa_t p = ppa_of_lba(0, 200);
    int parity = mdl_fault_parity_member(int'(p.block));
    if (mdl_fault_page_kind(int'(p.block), int'(p.page), parity, 0) != int'(OobBlank))
      tb_error("the row of lba 200 is already closed");
  end
  pad_rebuild_read(200, 1, 1, "open row");

  // Read everything back from flash
  hst.read(0, 100, units, StSuccess);
  hst.read(0, 200, open_units, StSuccess);
  hst.read(0, 300, 28, StSuccess);
  hst.read(0, 400, 140, StSuccess);
  hst.drain();
  check_superblocks();
  fault_model_check();
endtask
