// Mealworm-FTL top testbench

`timescale 1ps / 1ps

module tb_top;
  import mw_pkg::*;
  import mw_tb_pkg::*;
  import mw_tb_host_pkg::*;

  // 64 MHz, held low while clk_stopped is set
  logic clk = 1'b0;
  bit   clk_stopped;
  always #7812 if (!clk_stopped) clk = ~clk;

  tb_host_if hif (.clk(clk));

  axi_req_t m_axi_req;
  axi_rsp_t m_axi_rsp;
  par_req_t m_axi_par_req;
  par_rsp_t m_axi_par_rsp;
  die_req_t [MaxChannels-1:0] die_req;
  logic [MaxChannels-1:0] die_req_valid;
  logic [MaxChannels-1:0] die_req_ready;
  die_unit_t [MaxChannels-1:0] die_unit;
  logic [MaxChannels-1:0] die_unit_valid;
  logic [MaxChannels-1:0] die_unit_ready;
  die_rsp_t [MaxChannels-1:0] die_rsp;
  logic [MaxChannels-1:0] die_rsp_valid;
  logic [MaxChannels-1:0] die_rsp_ready;
  die_runit_t [MaxChannels-1:0] die_runit;
  logic [MaxChannels-1:0] die_runit_valid;
  logic [MaxChannels-1:0] die_runit_ready;

  mw_top u_dut (
    .clk_i            (clk),
    .rst_ni           (hif.rst_n),
    .s_axil_req_i     (hif.axil_req),
    .s_axil_rsp_o     (hif.axil_rsp),
    .m_axi_req_o      (m_axi_req),
    .m_axi_rsp_i      (m_axi_rsp),
    .m_axi_par_req_o  (m_axi_par_req),
    .m_axi_par_rsp_i  (m_axi_par_rsp),
    .die_req_o        (die_req),
    .die_req_valid_o  (die_req_valid),
    .die_req_ready_i  (die_req_ready),
    .die_unit_o       (die_unit),
    .die_unit_valid_o (die_unit_valid),
    .die_unit_ready_i (die_unit_ready),
    .die_rsp_i        (die_rsp),
    .die_rsp_valid_i  (die_rsp_valid),
    .die_rsp_ready_o  (die_rsp_ready),
    .die_runit_i      (die_runit),
    .die_runit_valid_i(die_runit_valid),
    .die_runit_ready_o(die_runit_ready),
    .pwr_fail_i       (hif.pwr_fail),
    .irq_o            (hif.irq)
  );

  // Durable journal pointer for the checkpoint check. A netlist has no such net, so
  // the pointer stays at 0 there.
`ifndef MW_NETLIST
  always @(posedge clk) tb_jrnl_durable = u_dut.jrnl_durable;
`endif

  // DRAM
  tb_axi_mem #(
    .DataWidth(AxiDataWidth),
    .IdWidth  (AxiIdWidth),
    .Name     ("m_axi")
  ) u_dram (
    .clk_i     (clk),
    .rst_ni    (hif.rst_n),
    .aw_id_i   (m_axi_req.aw.id),
    .aw_addr_i (m_axi_req.aw.addr),
    .aw_len_i  (m_axi_req.aw.len),
    .aw_size_i (m_axi_req.aw.size),
    .aw_burst_i(m_axi_req.aw.burst),
    .aw_valid_i(m_axi_req.aw_valid),
    .aw_ready_o(m_axi_rsp.aw_ready),
    .w_data_i  (m_axi_req.w.data),
    .w_strb_i  (m_axi_req.w.strb),
    .w_last_i  (m_axi_req.w.last),
    .w_valid_i (m_axi_req.w_valid),
    .w_ready_o (m_axi_rsp.w_ready),
    .b_id_o    (m_axi_rsp.b.id),
    .b_resp_o  (m_axi_rsp.b.resp),
    .b_valid_o (m_axi_rsp.b_valid),
    .b_ready_i (m_axi_req.b_ready),
    .ar_id_i   (m_axi_req.ar.id),
    .ar_addr_i (m_axi_req.ar.addr),
    .ar_len_i  (m_axi_req.ar.len),
    .ar_size_i (m_axi_req.ar.size),
    .ar_burst_i(m_axi_req.ar.burst),
    .ar_valid_i(m_axi_req.ar_valid),
    .ar_ready_o(m_axi_rsp.ar_ready),
    .r_id_o    (m_axi_rsp.r.id),
    .r_data_o  (m_axi_rsp.r.data),
    .r_resp_o  (m_axi_rsp.r.resp),
    .r_last_o  (m_axi_rsp.r.last),
    .r_valid_o (m_axi_rsp.r_valid),
    .r_ready_i (m_axi_req.r_ready)
  );

  tb_axi_mem #(
    .DataWidth   (ParDataWidth),
    .IdWidth     (ParIdWidth),
    .Name        ("m_axi_par"),
    .CheckClients(1'b0)
  ) u_dram_par (
    .clk_i     (clk),
    .rst_ni    (hif.rst_n),
    .aw_id_i   (m_axi_par_req.aw.id),
    .aw_addr_i (m_axi_par_req.aw.addr),
    .aw_len_i  (m_axi_par_req.aw.len),
    .aw_size_i (m_axi_par_req.aw.size),
    .aw_burst_i(m_axi_par_req.aw.burst),
    .aw_valid_i(m_axi_par_req.aw_valid),
    .aw_ready_o(m_axi_par_rsp.aw_ready),
    .w_data_i  (m_axi_par_req.w.data),
    .w_strb_i  (m_axi_par_req.w.strb),
    .w_last_i  (m_axi_par_req.w.last),
    .w_valid_i (m_axi_par_req.w_valid),
    .w_ready_o (m_axi_par_rsp.w_ready),
    .b_id_o    (m_axi_par_rsp.b.id),
    .b_resp_o  (m_axi_par_rsp.b.resp),
    .b_valid_o (m_axi_par_rsp.b_valid),
    .b_ready_i (m_axi_par_req.b_ready),
    .ar_id_i   (m_axi_par_req.ar.id),
    .ar_addr_i (m_axi_par_req.ar.addr),
    .ar_len_i  (m_axi_par_req.ar.len),
    .ar_size_i (m_axi_par_req.ar.size),
    .ar_burst_i(m_axi_par_req.ar.burst),
    .ar_valid_i(m_axi_par_req.ar_valid),
    .ar_ready_o(m_axi_par_rsp.ar_ready),
    .r_id_o    (m_axi_par_rsp.r.id),
    .r_data_o  (m_axi_par_rsp.r.data),
    .r_resp_o  (m_axi_par_rsp.r.resp),
    .r_last_o  (m_axi_par_rsp.r.last),
    .r_valid_o (m_axi_par_rsp.r_valid),
    .r_ready_i (m_axi_par_req.r_ready)
  );

  // High from reset until the first edge after release. Verilator tests disable iff only at
  // clock edges, so a handshake that waited when the clock stopped for a reset would otherwise
  // be checked against reset values at that edge.
  bit first_edge;
  always @(posedge clk or negedge hif.rst_n) first_edge <= !hif.rst_n;

  // Channel controllers and flash
  for (genvar c = 0; c < MaxChannels; c++) begin : g_channel
    tb_channel #(
      .Ch(c)
    ) u_channel (
      .clk_i        (clk),
      .rst_ni       (hif.rst_n),
      .req_i        (die_req[c]),
      .req_valid_i  (die_req_valid[c]),
      .req_ready_o  (die_req_ready[c]),
      .unit_i       (die_unit[c]),
      .unit_valid_i (die_unit_valid[c]),
      .unit_ready_o (die_unit_ready[c]),
      .rsp_o        (die_rsp[c]),
      .rsp_valid_o  (die_rsp_valid[c]),
      .rsp_ready_i  (die_rsp_ready[c]),
      .runit_o      (die_runit[c]),
      .runit_valid_o(die_runit_valid[c]),
      .runit_ready_i(die_runit_ready[c])
    );

    // Port rules on the block's outputs
    a_req_stable :
    assert property (@(posedge clk) disable iff (!hif.rst_n)
      die_req_valid[c] && !die_req_ready[c] |=> first_edge || (die_req_valid[c] && $stable(die_req[c])))
    else tb_error($sformatf("ch%0d: die request changed before its handshake", c));

    a_unit_stable :
    assert property (@(posedge clk) disable iff (!hif.rst_n)
      die_unit_valid[c] && !die_unit_ready[c] |=> first_edge || (die_unit_valid[c] && $stable(die_unit[c])))
    else tb_error($sformatf("ch%0d: die unit changed before its handshake", c));

    a_valid_known :
    assert property (@(posedge clk) disable iff (!hif.rst_n)
      !$isunknown({die_req_valid[c], die_unit_valid[c], die_rsp_ready[c], die_runit_ready[c]}))
    else tb_error($sformatf("ch%0d: unknown handshake signal", c));
  end

  a_axil_b_stable :
  assert property (@(posedge clk) disable iff (!hif.rst_n)
    hif.axil_rsp.b_valid && !hif.axil_req.b_ready |=>
      first_edge || (hif.axil_rsp.b_valid && $stable(hif.axil_rsp.b_resp)))
  else tb_error("AXI-Lite B changed before its handshake");

  a_axil_r_stable :
  assert property (@(posedge clk) disable iff (!hif.rst_n)
    hif.axil_rsp.r_valid && !hif.axil_req.r_ready |=>
      first_edge || (hif.axil_rsp.r_valid && $stable(hif.axil_rsp.r_data)))
  else tb_error("AXI-Lite R changed before its handshake");

  // Count cycles at the falling edge so that every rising-edge process sees one value
  always @(negedge clk) cycle++;

  // Nothing is accepted or offered while the block is in reset
  bit reset_seen;
  always @(negedge clk) begin
    if (hif.rst_n) reset_seen = 1'b0;
    else if (!reset_seen) reset_seen = 1'b1;
    else begin
      if (|{die_req_valid, die_unit_valid, die_rsp_ready, die_runit_ready})
        tb_rule("reset_outputs", $sformatf("die port handshake output high during reset: req_valid %b unit_valid %b rsp_ready %b runit_ready %b",
                           die_req_valid, die_unit_valid, die_rsp_ready, die_runit_ready));
      if (m_axi_req.aw_valid || m_axi_req.w_valid || m_axi_req.ar_valid || m_axi_req.b_ready || m_axi_req.r_ready)
        tb_rule("reset_outputs", $sformatf("m_axi handshake output high during reset: aw %b w %b ar %b b_ready %b r_ready %b",
                           m_axi_req.aw_valid, m_axi_req.w_valid, m_axi_req.ar_valid, m_axi_req.b_ready,
                           m_axi_req.r_ready));
      if (m_axi_par_req.aw_valid || m_axi_par_req.w_valid || m_axi_par_req.ar_valid)
        tb_rule("reset_outputs", "m_axi_par handshake output high during reset");
      if (hif.axil_rsp.aw_ready || hif.axil_rsp.w_ready || hif.axil_rsp.ar_ready || hif.axil_rsp.b_valid ||
          hif.axil_rsp.r_valid)
        tb_rule("reset_outputs", "register port handshake output high during reset");
    end
    if (hif.pwr_fail) pwr_fail_seen = 1;
  end

  // First cycle of each READ header, for the latency measurement
  logic [MaxChannels-1:0] req_waiting_q;
  always @(posedge clk) begin
    for (int c = 0; c < MaxChannels; c++)
      if (hif.rst_n && die_req_valid[c] && !req_waiting_q[c] && die_req[c].op == DieRead && die_req[c].retry == 0) begin
        read_hdr_cycle.push_back(cycle);
        read_hdr_ppa.push_back(make_ppa(int'(die_req[c].block), int'(die_req[c].page), c, int'(die_req[c].die),
                                        int'(die_req[c].first.plane), int'(die_req[c].first.unit)));
      end
    req_waiting_q <= hif.rst_n ? (die_req_valid & ~die_req_ready) : '0;
  end

  // The superblock window answers within 16 cycles of its write while
  // check_superblocks runs, which is never during a format
  bit              window_check;
  bit              window_open;
  longint unsigned window_start;
  longint unsigned window_worst;

  always @(posedge clk) begin
    if (!hif.rst_n) begin
      window_open = 1'b0;
    end else begin
      if (hif.axil_req.aw_valid && hif.axil_rsp.aw_ready && hif.axil_req.aw_addr == RegSbInfoSel) begin
        window_open = 1'b1;
        window_start = cycle;
      end
      if (window_open && hif.axil_rsp.b_valid) begin
        window_open = 1'b0;
        if (window_check && cycle - window_start > window_worst) window_worst = cycle - window_start;
        if (window_check && cycle - window_start > 16)
          tb_error($sformatf("SB_INFO_SEL answered %0d cycles after its write", cycle - window_start));
      end
    end
  end

  // Test library and tests
  axil_master regs;
  host        hst;
  int unsigned seed;
  string       test_name;
  longint unsigned timeout_cycles;

  `include "top_monitors.svh"
  `include "ckpt_table_check.svh"

  // Keep the library and the tests in a class. Verilator inlines every call of a
  // module task, which turned the tests into one coroutine too large to compile,
  // while class methods stay separate functions and still see the module's
  // signals. Blocks and DPI imports that a class cannot hold go in top_monitors.svh.
  class top_tests;
    `include "top_lib.svh"
    `include "gc_tests.svh"
    `include "recovery_tests.svh"
    `include "fault_tests.svh"
    `include "cut_tests.svh"
    `include "recovery2_tests.svh"
    `include "mount_full_tests.svh"
    `include "edge_tests.svh"
    `include "space_tests.svh"
    `include "space2_tests.svh"
    `include "metalog_tests.svh"
    `include "metalog2_tests.svh"
    `include "gc_pf_tests.svh"
    `include "pf_rules_tests.svh"
    `include "ckpt_table_tests.svh"
    `include "metalog3_tests.svh"
    `include "reserve_tests.svh"
    `include "holdrun_tests.svh"
    `include "logroom_tests.svh"
    `include "holdcut_tests.svh"
    `include "lostdie_log_tests.svh"
    `include "jcost_tests.svh"
    `include "holdrun2_tests.svh"
    `include "top_tests.svh"
  endclass

  top_tests tests;

  // Finish a register access whose thread was killed
  always @(negedge clk) begin
    if (regs != null && regs.falling_edge()) begin
      #1;
      regs.recover();
    end
  end

  // End a hung run early rather than at its time-out. The default limit is a
  // thousand times the longest wait for free space that a host write may see,
  // and +STALL=<cycles> sets a test's own limit from its measured longest wait.
  localparam longint unsigned StallCycles = 2_000_000;
  longint unsigned stall_limit;
  longint unsigned stall_start;
  longint unsigned stall_worst;
  int unsigned     stall_completions;

  always @(negedge clk) begin
    bit waiting = 1'b0;
    if (hst != null) waiting = hif.rst_n && hst.running && hst.consume && hst.in_flight != 0 &&
                               hst.completions == stall_completions;
    if (!waiting) begin
      stall_start = cycle;
      if (hst != null) stall_completions = hst.completions;
    end else begin
      if (cycle - stall_start > stall_worst) stall_worst = cycle - stall_start;
      if (cycle - stall_start > stall_limit) begin
        tb_error($sformatf("no completion for %0d cycles with %0d commands in flight", stall_limit, hst.in_flight));
        tests.finish_test();
      end
    end
  end

  // Hang watchdog. A register access must answer within 200 cycles, the
  // longest bound of the register port, except BBT_ENTRY and a lookup that
  // waits for the bad-block table or a format. Those, a format, a mount and
  // commands in flight must show a transfer at least every QuietCycles plus
  // the die times and PAD_TIMEOUT of the test. QuietCycles is four times the
  // 4,096-cycle GC pass retry, the longest timer of the block. Commands are
  // left out while the block is disabled, the host holds back completions or
  // a die model holds programs, and after pwr_fail_i, because the block then
  // waits by design.
  localparam longint unsigned RegAnswerCycles = 200;
  localparam longint unsigned QuietCycles = 16_384;

  logic [11:0]     hang_wr_addr;
  logic [31:0]     hang_wr_data;
  logic [11:0]     hang_rd_addr;
  bit              hang_aw_held;
  bit              hang_w_held;
  bit              hang_ar_held;
  bit              hang_wr_waiting;
  bit              hang_wr_timed;
  longint unsigned hang_wr_start;
  longint unsigned hang_rd_start;
  bit              hang_bbt_ready;
  bit              hang_formatting;
  bit              hang_mounting;
  bit              hang_enabled;
  longint unsigned hang_pad_timeout;
  longint unsigned hang_last_transfer;
  bit              hang_owed_q;
  longint unsigned quiet_worst;

  function automatic bit any_transfer();
    if ((m_axi_req.aw_valid && m_axi_rsp.aw_ready) || (m_axi_req.w_valid && m_axi_rsp.w_ready) ||
        (m_axi_rsp.b_valid && m_axi_req.b_ready) || (m_axi_req.ar_valid && m_axi_rsp.ar_ready) ||
        (m_axi_rsp.r_valid && m_axi_req.r_ready))
      return 1;
    if ((m_axi_par_req.aw_valid && m_axi_par_rsp.aw_ready) || (m_axi_par_req.w_valid && m_axi_par_rsp.w_ready) ||
        (m_axi_par_rsp.b_valid && m_axi_par_req.b_ready) || (m_axi_par_req.ar_valid && m_axi_par_rsp.ar_ready) ||
        (m_axi_par_rsp.r_valid && m_axi_par_req.r_ready))
      return 1;
    return |{die_req_valid & die_req_ready, die_unit_valid & die_unit_ready, die_rsp_valid & die_rsp_ready,
             die_runit_valid & die_runit_ready};
  endfunction

  // Follow the register port and the block's own busy bits as the test reads them
  always @(posedge clk) begin
    if (!hif.rst_n) begin
      hang_aw_held = 0;
      hang_w_held = 0;
      hang_ar_held = 0;
      hang_wr_waiting = 0;
      hang_bbt_ready = 0;
      hang_formatting = 0;
      hang_mounting = 0;
      hang_enabled = 0;
      hang_pad_timeout = 0;
      hang_last_transfer = cycle;
    end else begin
      if (any_transfer()) hang_last_transfer = cycle;

      // Write: the bound starts once the block holds both halves
      if (hif.axil_req.aw_valid && hif.axil_rsp.aw_ready) begin
        hang_wr_addr = hif.axil_req.aw_addr;
        hang_aw_held = 1;
      end
      if (hif.axil_req.w_valid && hif.axil_rsp.w_ready) begin
        hang_wr_data = hif.axil_req.w_data;
        hang_w_held = 1;
      end
      if (hang_aw_held && hang_w_held && !hang_wr_waiting) begin
        hang_wr_waiting = 1;
        hang_wr_start = cycle;
        hang_wr_timed = hang_wr_addr != RegBbtEntry && !(hang_wr_addr == RegSbInfoSel &&
                                                          (!hang_bbt_ready || hang_formatting));
      end
      if (hif.axil_rsp.b_valid && hif.axil_req.b_ready) begin
        if (hang_wr_addr == RegCtrl && hif.axil_rsp.b_resp == 2'b00) begin
          hang_enabled = hang_wr_data[CtrlEnable];
          if (hang_wr_data[CtrlFormat]) hang_formatting = 1;
          if (hang_wr_data[CtrlMount]) hang_mounting = 1;
          if (!hang_wr_data[CtrlEnable]) {hang_formatting, hang_mounting} = '0;
        end
        if (hang_wr_addr == RegPadTimeout && hif.axil_rsp.b_resp == 2'b00) hang_pad_timeout = hang_wr_data;
        hang_aw_held = 0;
        hang_w_held = 0;
        hang_wr_waiting = 0;
      end

      // Read: STATUS tells when a format or mount has ended
      if (hif.axil_req.ar_valid && hif.axil_rsp.ar_ready) begin
        hang_rd_addr = hif.axil_req.ar_addr;
        hang_rd_start = cycle;
        hang_ar_held = 1;
      end
      if (hif.axil_rsp.r_valid && hif.axil_req.r_ready) begin
        if (hang_rd_addr == RegStatus) begin
          hang_bbt_ready = hif.axil_rsp.r_data[StatusBbtReady];
          if (!hif.axil_rsp.r_data[StatusFormatBusy]) hang_formatting = 0;
          if (!hif.axil_rsp.r_data[StatusMountBusy]) hang_mounting = 0;
        end
        hang_ar_held = 0;
      end
    end
  end

  always @(negedge clk) begin
    longint unsigned quiet_limit;
    bit owed;
    bit commands;
    if (hif.rst_n && tests != null) begin
      if (hang_wr_waiting && hang_wr_timed && cycle - hang_wr_start > RegAnswerCycles) begin
        tb_error($sformatf("register write of %h to %h unanswered for %0d cycles", hang_wr_data, hang_wr_addr,
                           RegAnswerCycles));
        tests.finish_test();
      end
      if (hang_ar_held && cycle - hang_rd_start > RegAnswerCycles) begin
        tb_error($sformatf("register read of %h unanswered for %0d cycles", hang_rd_addr, RegAnswerCycles));
        tests.finish_test();
      end

      commands = hang_enabled && hst.running && hst.consume && hst.in_flight != 0 && !hif.pwr_fail &&
                 !pwr_fail_seen && !hold_gc_programs && hold_kind == 0;
      owed = hang_formatting || hang_mounting || (hang_wr_waiting && !hang_wr_timed) || commands;

      // Count the quiet time from the start of the work, not from an idle spell before it
      if (owed && !hang_owed_q) hang_last_transfer = cycle;
      hang_owed_q = owed;
      quiet_limit = QuietCycles + hang_pad_timeout + longint'(t_read) + longint'(t_prog) +
                    longint'(t_erase) + longint'(delay_rsp_cycles);
      if (owed && cycle - hang_last_transfer > quiet_worst) quiet_worst = cycle - hang_last_transfer;
      if (owed && cycle - hang_last_transfer > quiet_limit) begin
        tb_error($sformatf("no transfer on m_axi, m_axi_par or a die port for %0d cycles while %s", quiet_limit,
                           hang_formatting ? "a format runs" : hang_mounting ? "a mount runs" :
                           commands ? $sformatf("%0d commands are in flight", hst.in_flight) :
                           $sformatf("the register write to %h waits", hang_wr_addr)));
        tests.finish_test();
      end
    end
  end

  // Report the watchdog margins, from which each test's limits are set
  final
    $display("[%0d] watchdog: longest wait for a completion %0d cycles (limit %0d), longest quiet spell %0d cycles, time-out %0d",
             cycle, stall_worst, stall_limit, quiet_worst, timeout_cycles);

  initial begin
    hif.rst_n = 1'b0;
    hif.pwr_fail = 1'b0;
    hif.axil_req = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TIMEOUT=%d", timeout_cycles)) timeout_cycles = 1_500_000;
    if (!$value$plusargs("STALL=%d", stall_limit)) stall_limit = StallCycles;
    stall_worst = 0;
    quiet_worst = 0;
    dram_trace = $test$plusargs("DRAM_TRACE");
    host_trace = $test$plusargs("HOST_TRACE");
    die_trace = $test$plusargs("DIE_TRACE");
    void'($urandom(seed));
    regs = new(hif);
    hst = new(regs, hif);
    tests = new();
    $display("[0] test %s seed %0d", test_name, seed);
    fork
      tests.watchdog();
      tests.progress();
      hst.run_completions();
    join_none
    tests.run_test(test_name);
    tests.finish_test();
  end

endmodule
