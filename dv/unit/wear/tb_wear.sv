// Bad-block table testbench

module tb_wear;
  import mw_pkg::*;

  localparam int unsigned NumBlocks = 64;
  localparam int unsigned WatchdogCycles = 50000;
  localparam int unsigned MaxWaitServes = NumMaskPorts - 1;
  localparam int unsigned HeldServes = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  cfg_t                                    cfg;
  bbt_wr_t                                 bbt_wr;
  logic                                    bbt_wr_valid;
  logic                                    ready;
  logic                                    retire_valid;
  logic [BlockWidth-1:0]                   retire_block;
  logic [MaxMembers-1:0]                   retire_members;
  logic                                    retire_ready;
  logic [NumMaskPorts-1:0]                 mask_req_valid;
  logic [NumMaskPorts-1:0][SbWidth-1:0]    mask_req_sb;
  logic [NumMaskPorts-1:0]                 mask_req_ready;
  logic [NumMaskPorts-1:0]                 mask_rsp_valid;
  logic [NumMaskPorts-1:0][MaxMembers-1:0] mask_rsp;

  mw_wear dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .bbt_wr_i         (bbt_wr),
    .bbt_wr_valid_i   (bbt_wr_valid),
    .ready_o          (ready),
    .retire_valid_i   (retire_valid),
    .retire_block_i   (retire_block),
    .retire_members_i (retire_members),
    .retire_ready_o   (retire_ready),
    .mask_req_valid_i (mask_req_valid),
    .mask_req_sb_i    (mask_req_sb),
    .mask_req_ready_o (mask_req_ready),
    .mask_rsp_valid_o (mask_rsp_valid),
    .mask_rsp_o       (mask_rsp)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  logic [MaxMembers-1:0] bad [MaxSuperblocks];
  logic [MaxMembers-1:0] retired [MaxSuperblocks];
  int unsigned           retire_writes = 0;
  int unsigned           commits = 0;
  int unsigned           layout_answers = 0;
  int unsigned           retire_pct = 0;
  logic [MaxMembers-1:0] expected [NumMaskPorts][$];
  int unsigned           answered = 0;
  int unsigned           writes = 0;
  bit                    traffic = 1'b0;
  int unsigned           write_pct = 20;
  int unsigned           block_span = NumBlocks;

  function automatic logic [MaxMembers-1:0] geometry_mask();
    logic [MaxMembers-1:0] mask;
    mask = '0;
    for (int ch = 0; ch < int'(cfg.channels); ch++) begin
      for (int die = 0; die < int'(cfg.dies_per_ch); die++) begin
        for (int plane = 0; plane < int'(cfg.planes); plane++) begin
          mask[ch * 8 + die * 2 + plane] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // Writes apply in their cycle, lookups see the table at their handshake. Only
  // the reconstruction port sees a retired member, and an allocator lookup turns
  // the retired members of its block bad.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumMaskPorts; p++) expected[p].delete();
    end else begin
      if (bbt_wr_valid && ready) begin
        bad[bbt_wr.block][bbt_wr.member] = bbt_wr.bad;
        retired[bbt_wr.block][bbt_wr.member] = 1'b0;
        writes++;
      end
      if (retire_valid && retire_ready) begin
        if (bbt_wr_valid && ready) $fatal(1, "retire write taken beside a bad-block write");
        retired[retire_block] |= retire_members;
        retire_writes++;
      end
      for (int p = 0; p < NumMaskPorts; p++) begin
        if (mask_req_valid[p] && mask_req_ready[p]) begin
          logic [SbWidth-1:0] sb;
          sb = mask_req_sb[p];
          if (!ready) $fatal(1, "lookup accepted during the sweep");
          if ((bbt_wr_valid && ready) || (retire_valid && retire_ready)) begin
            $fatal(1, "lookup accepted beside a write");
          end
          if (p == MaskPortPar) begin
            expected[p].push_back(~bad[sb] & geometry_mask());
            if ((retired[sb] & ~bad[sb] & geometry_mask()) != '0) layout_answers++;
          end else begin
            expected[p].push_back(~bad[sb] & ~retired[sb] & geometry_mask());
          end
          if (p == MaskPortAlloc && retired[sb] != '0) begin
            bad[sb] |= retired[sb];
            retired[sb] = '0;
            commits++;
          end
        end
        if (mask_rsp_valid[p]) begin
          logic [MaxMembers-1:0] want;
          if (expected[p].size() == 0) $fatal(1, "port %0d: unexpected answer", p);
          want = expected[p].pop_front();
          if (mask_rsp[p] != want) begin
            $fatal(1, "port %0d: mask %h, expected %h", p, mask_rsp[p], want);
          end
          answered++;
        end
      end
    end
  end

  // Count the serves of other ports while a request waits. The pointer moves past every
  // served port, so a held request is served after at most NumMaskPorts - 1 others.
  int unsigned waited_serves [NumMaskPorts];
  int unsigned serves [NumMaskPorts];
  int unsigned longest_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (waited_serves[p]) waited_serves[p] = 0;
    end else begin
      for (int p = 0; p < NumMaskPorts; p++) begin
        if (mask_req_ready[p]) serves[p]++;
        if (!mask_req_valid[p] || mask_req_ready[p]) begin
          waited_serves[p] = 0;
        end else if (|mask_req_ready) begin
          waited_serves[p]++;
          if (waited_serves[p] > longest_wait) longest_wait = waited_serves[p];
          if (waited_serves[p] > MaxWaitServes) begin
            $fatal(1, "port %0d: request waited %0d serves, bound %0d", p, waited_serves[p],
                   MaxWaitServes);
          end
        end
      end
    end
  end

  // Stop a stuck run after about twice the cycles of a passing one
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Writers hold their request until it is taken, like the units at the top level
  always @(posedge clk) begin
    if (!rst_n) begin
      bbt_wr_valid <= 1'b0;
    end else if (!bbt_wr_valid || ready) begin
      bbt_wr_valid <= traffic && ready && ($urandom_range(0, 99) < write_pct);
      bbt_wr.block <= BlockWidth'($urandom_range(0, block_span - 1));
      bbt_wr.member <= MemberWidth'($urandom_range(0, MaxMembers - 1));
      bbt_wr.bad <= ($urandom_range(0, 2) != 0);
    end
  end

  // Retire writes name one or two planes of one die, as a failed program does
  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
      retire_members <= '1;
    end else if (!retire_valid || retire_ready) begin
      int unsigned die_member;
      logic [1:0] planes;
      die_member = $urandom_range(0, MaxMembers / 2 - 1) * 2;
      planes = 2'($urandom_range(1, 3));
      retire_valid <= traffic && ($urandom_range(0, 99) < retire_pct);
      retire_block <= BlockWidth'($urandom_range(0, block_span - 1));
      retire_members <= MaxMembers'(planes) << die_member;
    end
  end

  logic [NumMaskPorts-1:0] held_ports;

  for (genvar p = 0; p < NumMaskPorts; p++) begin : g_port
    always @(posedge clk) begin
      if (!rst_n) begin
        mask_req_valid[p] <= 1'b0;
      end else if (!mask_req_valid[p] || mask_req_ready[p]) begin
        mask_req_valid[p] <= held_ports[p] || (traffic && ($urandom_range(0, 99) < 40));
        mask_req_sb[p] <= SbWidth'($urandom_range(0, block_span - 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic sweep_check();
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (!ready) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 2100) $fatal(1, "sweep does not finish");
    end
    if (wait_cycles < 2000) $fatal(1, "sweep ended after %0d cycles", wait_cycles);
    $display("[%0t] sweep took %0d cycles", $time, wait_cycles);
  endtask

  task automatic drain();
    traffic = 1'b0;
    repeat (20) @(posedge clk);
    for (int p = 0; p < NumMaskPorts; p++) begin
      if (expected[p].size() != 0) $fatal(1, "port %0d: answers missing", p);
    end
  endtask

  task automatic set_geometry(int unsigned channels, int unsigned dies, int unsigned planes);
    cfg.channels = 4'(channels);
    cfg.dies_per_ch = 3'(dies);
    cfg.planes = 2'(planes);
    repeat (2) @(posedge clk);
    $display("[%0t] geometry %0d channels, %0d dies, %0d planes", $time, channels, dies, planes);
  endtask

  // Check every block of the span on one port without other traffic
  task automatic read_all();
    for (int b = 0; b < int'(block_span); b++) begin
      force mask_req_valid[0] = 1'b1;
      force mask_req_sb[0] = SbWidth'(b);
      @(posedge clk);
      while (!mask_req_ready[0]) @(posedge clk);
    end
    release mask_req_valid[0];
    release mask_req_sb[0];
    repeat (4) @(posedge clk);
  endtask

  // Hold requests on the given ports until HeldServes lookups are served
  task automatic hold_ports(logic [NumMaskPorts-1:0] held);
    int unsigned served_before [NumMaskPorts];
    int unsigned total;
    int unsigned share;
    served_before = serves;
    held_ports = held;
    total = 0;
    while (total < HeldServes) begin
      @(posedge clk);
      if (|mask_req_ready) total++;
    end
    held_ports = '0;
    while (|mask_req_valid) @(posedge clk);
    repeat (4) @(posedge clk);

    // Check an even share for every held port
    share = HeldServes / $countones(held);
    for (int p = 0; p < NumMaskPorts; p++) begin
      if (held[p] && serves[p] - served_before[p] < share - 1) begin
        $fatal(1, "port %0d: %0d of %0d serves while ports %b were held", p,
               serves[p] - served_before[p], HeldServes, held);
      end
    end
    $display("[%0t] ports %b held for %0d serves, longest wait %0d serves", $time, held,
             HeldServes, longest_wait);
  endtask

  initial begin
    $display("[%0t] watchdog at %0d cycles", $time, WatchdogCycles);
    void'($urandom(32'h5eed_0003));
    cfg = '0;
    held_ports = '0;
    cfg.enable = 1'b1;
    bbt_wr = '0;
    foreach (bad[b]) bad[b] = '0;
    foreach (retired[b]) retired[b] = '0;
    set_geometry(8, 4, 2);

    // Sweep after reset
    $display("[%0t] reset and sweep", $time);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    sweep_check();
    block_span = MaxSuperblocks;
    read_all();
    block_span = NumBlocks;
    $display("[%0t] every block reads all good (%0d answers)", $time, answered);

    // Round-robin order under held requests
    hold_ports(4'b0101);
    hold_ports(4'b1010);
    hold_ports(4'b1101);
    hold_ports(4'b1111);

    // Random writes and lookups under each geometry
    for (int g = 0; g < 4; g++) begin
      int unsigned shapes [4][3] = '{'{8, 4, 2}, '{2, 2, 1}, '{1, 1, 1}, '{5, 3, 2}};
      set_geometry(shapes[g][0], shapes[g][1], shapes[g][2]);
      traffic = 1'b1;
      repeat (3000) @(posedge clk);
      drain();
      read_all();
      $display("[%0t] %0d writes, %0d answers checked", $time, writes, answered);
    end

    // Retirement of failed program blocks beside bad-block writes, on a narrow span
    // so that allocator lookups meet retired members
    $display("[%0t] retire writes", $time);
    block_span = 16;
    retire_pct = 15;
    for (int w = 0; w < 3; w++) begin
      write_pct = (w == 0) ? 0 : 10 * w;
      traffic = 1'b1;
      repeat (3000) @(posedge clk);
      drain();
      read_all();
      $display("[%0t] %0d retire writes, %0d commits, %0d answers with retired members on the reconstruction port",
               $time, retire_writes, commits, layout_answers);
    end
    if (retire_writes < 500 || commits < 100 || layout_answers < 100) begin
      $fatal(1, "too little retirement traffic");
    end
    block_span = NumBlocks;
    write_pct = 20;

    // Reset under traffic, then the table must read clear again
    $display("[%0t] reset under traffic", $time);
    traffic = 1'b1;
    repeat (500) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    foreach (bad[b]) bad[b] = '0;
    foreach (retired[b]) retired[b] = '0;
    rst_n <= 1'b1;
    @(posedge clk);
    sweep_check();
    traffic = 1'b0;
    repeat (4) @(posedge clk);
    block_span = MaxSuperblocks;
    read_all();
    block_span = NumBlocks;
    traffic = 1'b1;
    write_pct = 50;
    repeat (3000) @(posedge clk);
    drain();
    read_all();
    if (answered < 5000 || writes < 1000) $fatal(1, "too little traffic");
    $display("[%0t] %0d writes, %0d answers checked", $time, writes, answered);
    $display("[%0t] %0d cycles, longest wait %0d serves", $time, cycles, longest_wait);
    $display("TEST PASSED");
    $finish;
  end

endmodule
