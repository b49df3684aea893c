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
  c.meta_last = 4;
  c.part_first = '{5, 18};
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

// Ready and valid outputs of mw_top that are high, by name
function automatic string reset_ports_high(bit readies, bit valids);
  string high = "";
  if (readies) begin
    if (hif.axil_rsp.aw_ready) high = {high, " s_axil.aw_ready"};
    if (hif.axil_rsp.w_ready) high = {high, " s_axil.w_ready"};
    if (hif.axil_rsp.ar_ready) high = {high, " s_axil.ar_ready"};
    if (m_axi_req.b_ready) high = {high, " m_axi.b_ready"};
    if (m_axi_req.r_ready) high = {high, " m_axi.r_ready"};
    if (m_axi_par_req.b_ready) high = {high, " m_axi_par.b_ready"};
    if (m_axi_par_req.r_ready) high = {high, " m_axi_par.r_ready"};
    if (|die_rsp_ready) high = {high, $sformatf(" die_rsp_ready=%b", die_rsp_ready)};
    if (|die_runit_ready) high = {high, $sformatf(" die_runit_ready=%b", die_runit_ready)};
  end
  if (valids) begin
    if (hif.axil_rsp.b_valid) high = {high, " s_axil.b_valid"};
    if (hif.axil_rsp.r_valid) high = {high, " s_axil.r_valid"};
    if (m_axi_req.aw_valid) high = {high, " m_axi.aw_valid"};
    if (m_axi_req.w_valid) high = {high, " m_axi.w_valid"};
    if (m_axi_req.ar_valid) high = {high, " m_axi.ar_valid"};
    if (m_axi_par_req.aw_valid) high = {high, " m_axi_par.aw_valid"};
    if (m_axi_par_req.w_valid) high = {high, " m_axi_par.w_valid"};
    if (m_axi_par_req.ar_valid) high = {high, " m_axi_par.ar_valid"};
    if (|die_req_valid) high = {high, $sformatf(" die_req_valid=%b", die_req_valid)};
    if (|die_unit_valid) high = {high, $sformatf(" die_unit_valid=%b", die_unit_valid)};
    if (hif.irq) high = {high, " irq_o"};
  end
  return high;
endfunction

// Ready outputs that are still low
function automatic string reset_readies_low();
  string low = "";
  if (!hif.axil_rsp.aw_ready) low = {low, " s_axil.aw_ready"};
  if (!hif.axil_rsp.w_ready) low = {low, " s_axil.w_ready"};
  if (!hif.axil_rsp.ar_ready) low = {low, " s_axil.ar_ready"};
  if (!m_axi_req.b_ready) low = {low, " m_axi.b_ready"};
  if (!m_axi_req.r_ready) low = {low, " m_axi.r_ready"};
  if (!m_axi_par_req.b_ready) low = {low, " m_axi_par.b_ready"};
  if (!m_axi_par_req.r_ready) low = {low, " m_axi_par.r_ready"};
  if (!(&die_rsp_ready)) low = {low, $sformatf(" die_rsp_ready=%b", die_rsp_ready)};
  if (!(&die_runit_ready)) low = {low, $sformatf(" die_runit_ready=%b", die_runit_ready)};
  return low;
endfunction

int unsigned reset_idle_errors;

// Report each different set of high outputs once per phase
function automatic void reset_idle_sample(string phase, bit readies, bit valids, ref string last);
  string high = reset_ports_high(readies, valids);
  if (high == "" || high == last) return;
  last = high;
  reset_idle_errors++;
  tb_error($sformatf("%s, at %0t ps: high:%s", phase, $time, high));
endfunction

// Sample every output 16 times a clock period for span_ps while rst_ni is low
task automatic reset_idle_watch(longint unsigned span_ps, string phase);
  string last = "";
  for (longint unsigned t = 0; t < span_ps; t += 500) begin
    if (hif.rst_n) tb_error($sformatf("%s: rst_ni high during the watch", phase));
    reset_idle_sample(phase, 1, 1, last);
    #500;
  end
  reset_idle_sample(phase, 1, 1, last);
endtask

// Assert rst_ni between edges and check the outputs one picosecond later
task automatic reset_assert_async(string phase);
  string last = "";
  hst.running = 0;
  hif.rst_n = 1'b0;
  hif.axil_req = '0;
  regs.busy = 0;
  #1;
  reset_idle_sample({phase, ", 1 ps after assertion"}, 1, 1, last);
endtask

// Release at a falling edge and check that the readies rise at the next rising edge, not before
task automatic reset_release_clocked(string phase);
  string last = "";
  string low;
  @(negedge clk);
  hif.rst_n = 1'b1;
  for (int t = 0; t < 15; t++) begin
    #500;
    reset_idle_sample({phase, ", after release before the first edge"}, 1, 1, last);
  end
  @(posedge clk);
  #1;
  low = reset_readies_low();
  if (low != "") tb_error($sformatf("%s: low one edge after release:%s", phase, low));
  reset_idle_sample({phase, ", first cycle after release"}, 0, 1, last);
  repeat (4) begin
    @(negedge clk);
    low = reset_readies_low();
    if (low != "") tb_error($sformatf("%s: low in a quiet cycle after release:%s", phase, low));
    reset_idle_sample({phase, ", quiet cycles after release"}, 0, 1, last);
  end
  tb_note($sformatf("%s: released, readies %s after the first edge", phase, low == "" ? "high" : "not all high"));
endtask

// Stop the clock low after a falling edge
task automatic clock_stop();
  @(negedge clk);
  clk_stopped = 1'b1;
endtask

// Restart it; the next toggle is a rising edge
task automatic clock_start();
  clk_stopped = 1'b0;
endtask

task automatic reset_traffic_burst(int min_cycles);
  fork
    begin
      fork
        random_traffic(400, 1024, 8, 50, 40, 10);
      join_none
      wait_cycles(min_cycles + int'($urandom % min_cycles));
      disable fork;
    end
  join
  tb_note($sformatf("reset with %0d commands in flight", hst.in_flight));
endtask

// Ready and valid outputs while rst_ni is low: from power-up, asserted between
// edges in traffic with the clock running and with the clock stopped, and the
// readies rising exactly one edge after release
task automatic test_reset_port_idle();
  tb_cfg_t c = small_cfg();
  logic [31:0] value;
  reset_idle_errors = 0;

  // Power-up with reset low before the first edge
  tb_note("power-up: rst_ni low from time 0");
  hif.rst_n = 1'b1;
  #1;
  hif.rst_n = 1'b0;
  #1;
  reset_idle_watch(64'd15624 * (20 + $urandom % 20), "power-up");
  reset_release_clocked("power-up");

  // Reset between edges in traffic, clock running
  bring_up(c);
  reset_traffic_burst(10_000);
  @(posedge clk);
  #(1 + $urandom % 15_000);
  reset_assert_async("traffic, clock running");
  reset_idle_watch(64'd15624 * (10 + $urandom % 30), "traffic, clock running");
  reset_release_clocked("traffic, clock running");

  // Clock stopped, reset asserted, clock restarted with reset held
  bring_up(c);
  reset_traffic_burst(10_000);
  clock_stop();
  #(1 + $urandom % 20_000);
  reset_assert_async("traffic, clock stopped");
  reset_idle_watch(64'd15624 * 40, "traffic, clock stopped");
  clock_start();
  reset_idle_watch(64'd15624 * (5 + $urandom % 10), "clock restarted in reset");
  reset_release_clocked("clock restarted in reset");

  // Clock stopped through assertion and release, readies wait for the first edge
  bring_up(c);
  reset_traffic_burst(10_000);
  clock_stop();
  #(1 + $urandom % 20_000);
  reset_assert_async("traffic, clock stopped to release");
  reset_idle_watch(64'd15624 * 20, "traffic, clock stopped to release");
  hif.rst_n = 1'b1;
  begin
    string last = "";
    for (int t = 0; t < 20 * 32; t++) begin
      #500;
      reset_idle_sample("released with the clock stopped", 1, 1, last);
    end
  end
  clock_start();
  @(posedge clk);
  #1;
  begin
    string low = reset_readies_low();
    if (low != "") tb_error($sformatf("clock restarted after release: low one edge later:%s", low));
  end

  // The block still formats and serves commands
  bring_up(c);
  hst.write(0, 0, 16);
  hst.drain();
  hst.read(0, 0, 16, StSuccess);
  hst.drain();
  regs.rd(RegStatus, value);
  tb_note($sformatf("STATUS=%h after the last bring-up, %0d reset samples with outputs high", value, reset_idle_errors));
endtask
