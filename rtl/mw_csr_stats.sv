// Statistics counters

module mw_csr_stats
  import mw_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input stat_evt_t evt_i,

    input  logic [AxilAddrWidth-1:0] wr_addr_i,
    input  logic [AxilDataWidth-1:0] wr_data_i,
    input  logic                     wr_apply_i,
    output logic                     wr_known_o,
    output logic                     wr_refused_o,

    input  logic                     rd_fire_i,
    input  logic [AxilAddrWidth-1:0] rd_addr_i,
    output logic                     rd_known_o,
    output logic [AxilDataWidth-1:0] rd_data_o,

    output logic limit_o
);

  `include "mw_assert.svh"

  // Clear-on-read counters, 0x200 + 4 * index
  localparam int unsigned CntHostRead = 0;
  localparam int unsigned CntHostWrite = 1;
  localparam int unsigned CntHostTrim = 2;
  localparam int unsigned CntMapcHit = 3;
  localparam int unsigned CntMapcMiss = 4;
  localparam int unsigned CntJrnlProg = 5;
  localparam int unsigned CntCkptProg = 6;
  localparam int unsigned CntGcVictim = 7;
  localparam int unsigned CntGcReloc = 8;
  localparam int unsigned CntGcCasFail = 9;
  localparam int unsigned CntErase = 10;
  localparam int unsigned CntGcSetAside = 11;
  localparam int unsigned NumCounts = 12;

  // Saturating totals with an interrupt limit each
  localparam int unsigned TotProgFail = 0;
  localparam int unsigned TotEraseFail = 1;
  localparam int unsigned TotLost = 2;
  localparam int unsigned TotRecon = 3;
  localparam int unsigned NumTotals = 4;
  localparam int unsigned NumLimits = 3;

  localparam int unsigned LevelCountWidth = $clog2(MaxChannels + 1);
  localparam int unsigned IndexWidth = 4;

  // Register blocks
  localparam logic [AxilAddrWidth-1:0] RegCountBase = 12'h200;
  localparam logic [AxilAddrWidth-1:0] RegRetryBase = 12'h240;
  localparam logic [AxilAddrWidth-1:0] RegWaitBase = 12'h260;
  localparam logic [AxilAddrWidth-1:0] RegTotalBase = 12'h280;
  localparam logic [AxilAddrWidth-1:0] RegLimitBase = 12'h2A0;

  localparam logic [StatWideWidth-1:0] WideMax = '1;
  localparam logic [StatNarrowWidth-1:0] NarrowMax = '1;
  localparam logic [StatWaitWidth-1:0] WaitMax = '1;

  function automatic logic [StatWideWidth-1:0] add_wide(input logic [StatWideWidth-1:0] count,
                                                        input logic [UnitCountWidth-1:0] amount);
    logic [StatWideWidth:0] sum;
    sum = {1'b0, count} + (StatWideWidth + 1)'(amount);
    return sum[StatWideWidth] ? WideMax : sum[StatWideWidth-1:0];
  endfunction

  function automatic logic [MaxChannels-1:0] retry_level_set(
      input logic [MaxChannels-1:0][RetryWidth-1:0] level);
    logic [MaxChannels-1:0] set;
    for (int c = 0; c < MaxChannels; c++) begin
      set[c] = (level[c] != '0);
    end
    return set;
  endfunction

  // ---------------------------------------------------------------------------
  // Event stage
  // ---------------------------------------------------------------------------

  // Register the events once, because they come from every corner of the block
  stat_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_i;
    end
  end

  logic [NumCounts-1:0][UnitCountWidth-1:0] count_add;
  logic [RetryLevels-1:0][LevelCountWidth-1:0] retry_add;
  logic [NumTotals-1:0] total_add;

  always_comb begin
    count_add                = '0;
    count_add[CntHostRead]   = UnitCountWidth'(evt_q.host_read);
    count_add[CntHostWrite]  = UnitCountWidth'(evt_q.host_write);
    count_add[CntHostTrim]   = evt_q.host_trim;
    count_add[CntMapcHit]    = UnitCountWidth'(evt_q.mapc.hit);
    count_add[CntMapcMiss]   = UnitCountWidth'(evt_q.mapc.miss);
    count_add[CntJrnlProg]   = UnitCountWidth'(evt_q.jrnl_prog);
    count_add[CntCkptProg]   = UnitCountWidth'(evt_q.ckpt_prog);
    count_add[CntGcVictim]   = UnitCountWidth'(evt_q.gc_victim);
    count_add[CntGcReloc]    = UnitCountWidth'(evt_q.gc_relocated);
    count_add[CntGcCasFail]  = UnitCountWidth'(evt_q.gc_cas_failed);
    count_add[CntErase]      = UnitCountWidth'(evt_q.erase);
    count_add[CntGcSetAside] = UnitCountWidth'(evt_q.gc_set_aside);

    // Count the channels that issued a retry read at each level
    for (int level = 1; level <= RetryLevels; level++) begin
      retry_add[level-1] = '0;
      for (int c = 0; c < MaxChannels; c++) begin
        if (evt_q.retry[c] && (evt_q.retry_level[c] == RetryWidth'(level))) begin
          retry_add[level-1] = retry_add[level-1] + 1'b1;
        end
      end
    end

    total_add               = '0;
    total_add[TotProgFail]  = evt_q.prog_failed;
    total_add[TotEraseFail] = evt_q.erase_failed;
    total_add[TotLost]      = evt_q.lost;
    total_add[TotRecon]     = evt_q.recon;
  end

  // ---------------------------------------------------------------------------
  // Register decode
  // ---------------------------------------------------------------------------

  logic                  rd_count;
  logic                  rd_retry;
  logic                  rd_wait;
  logic                  rd_total;
  logic                  rd_limit;
  logic [IndexWidth-1:0] rd_index;
  logic                  wr_count;
  logic                  wr_limit;
  logic [IndexWidth-1:0] wr_index;

  assign rd_index = rd_addr_i[2+:IndexWidth];
  assign rd_count = (rd_addr_i[AxilAddrWidth-1:6] == RegCountBase[AxilAddrWidth-1:6])
                    && (32'(rd_index) < NumCounts);
  assign rd_retry = (rd_addr_i[AxilAddrWidth-1:5] == RegRetryBase[AxilAddrWidth-1:5])
                    && (32'(rd_index[2:0]) < RetryLevels);
  assign rd_wait = (rd_addr_i[AxilAddrWidth-1:3] == RegWaitBase[AxilAddrWidth-1:3]);
  assign rd_total = (rd_addr_i[AxilAddrWidth-1:4] == RegTotalBase[AxilAddrWidth-1:4]);
  assign rd_limit = (rd_addr_i[AxilAddrWidth-1:4] == RegLimitBase[AxilAddrWidth-1:4])
                    && (32'(rd_index[1:0]) < NumLimits);

  assign wr_index = wr_addr_i[2+:IndexWidth];
  assign wr_limit = (wr_addr_i[AxilAddrWidth-1:4] == RegLimitBase[AxilAddrWidth-1:4])
                    && (32'(wr_index[1:0]) < NumLimits);
  assign wr_count = ((wr_addr_i[AxilAddrWidth-1:6] == RegCountBase[AxilAddrWidth-1:6])
                     && (32'(wr_index) < NumCounts))
                    || ((wr_addr_i[AxilAddrWidth-1:5] == RegRetryBase[AxilAddrWidth-1:5])
                        && (32'(wr_index[2:0]) < RetryLevels))
                    || (wr_addr_i[AxilAddrWidth-1:3] == RegWaitBase[AxilAddrWidth-1:3])
                    || (wr_addr_i[AxilAddrWidth-1:4] == RegTotalBase[AxilAddrWidth-1:4]);

  assign wr_known_o = wr_count || wr_limit;
  assign wr_refused_o = wr_count;

  // ---------------------------------------------------------------------------
  // Clear-on-read counters
  // ---------------------------------------------------------------------------

  logic [NumCounts-1:0][StatWideWidth-1:0] count_q;
  logic [RetryLevels-1:0][StatWideWidth-1:0] retry_q;
  logic [NumCounts-1:0] count_clear;
  logic [RetryLevels-1:0] retry_clear;

  // A read clears its counter in the cycle of the AR handshake, and the
  // events of that cycle start the next count.
  always_comb begin
    count_clear = '0;
    retry_clear = '0;
    if (rd_fire_i && rd_count) begin
      count_clear[rd_index] = 1'b1;
    end
    if (rd_fire_i && rd_retry) begin
      retry_clear[rd_index[2:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      retry_q <= '0;
    end else begin
      for (int i = 0; i < NumCounts; i++) begin
        count_q[i] <= add_wide(count_clear[i] ? '0 : count_q[i], count_add[i]);
      end
      for (int i = 0; i < RetryLevels; i++) begin
        retry_q[i] <= add_wide(retry_clear[i] ? '0 : retry_q[i], UnitCountWidth'(retry_add[i]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Longest free-space wait
  // ---------------------------------------------------------------------------

  logic [1:0][StatWaitWidth-1:0] run_q;
  logic [1:0][StatWaitWidth-1:0] run_d;
  logic [1:0][StatWaitWidth-1:0] wait_q;
  logic [1:0][StatWaitWidth-1:0] wait_base;
  logic [1:0] wait_clear;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      wait_clear[p] = rd_fire_i && rd_wait && (rd_index[0] == p[0]);
      wait_base[p]  = wait_clear[p] ? '0 : wait_q[p];
      if (!evt_q.host_waiting[p]) begin
        run_d[p] = '0;
      end else if (run_q[p] == WaitMax) begin
        run_d[p] = WaitMax;
      end else begin
        run_d[p] = run_q[p] + 1'b1;
      end
    end
  end

  // A wait still running at a read is reported again, whole, by a later read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= '0;
      wait_q <= '0;
    end else begin
      run_q <= run_d;
      for (int p = 0; p < 2; p++) begin
        wait_q[p] <= (run_d[p] > wait_base[p]) ? run_d[p] : wait_base[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Saturating totals and their limits
  // ---------------------------------------------------------------------------

  logic [NumTotals-1:0][StatNarrowWidth-1:0] total_q;
  logic [NumTotals-1:0][StatNarrowWidth-1:0] total_d;
  logic [NumLimits-1:0][StatNarrowWidth-1:0] limit_q;
  logic [NumLimits-1:0] limit_reached;
  logic limit_pulse_q;

  always_comb begin
    for (int i = 0; i < NumTotals; i++) begin
      total_d[i] = (total_add[i] && (total_q[i] != NarrowMax)) ? total_q[i] + 1'b1 : total_q[i];
    end
    for (int i = 0; i < NumLimits; i++) begin
      limit_reached[i] = total_add[i] && (limit_q[i] != '0) && (total_d[i] == limit_q[i])
                         && (total_q[i] != total_d[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q       <= '0;
      limit_q       <= '0;
      limit_pulse_q <= 1'b0;
    end else begin
      total_q       <= total_d;
      limit_pulse_q <= (limit_reached != '0);
      if (wr_apply_i && wr_limit) begin
        limit_q[wr_index[1:0]] <= wr_data_i[StatNarrowWidth-1:0];
      end
    end
  end

  assign limit_o = limit_pulse_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  always_comb begin
    rd_data_o  = '0;
    rd_known_o = 1'b1;
    if (rd_count) begin
      rd_data_o = count_q[rd_index];
    end else if (rd_retry) begin
      rd_data_o = retry_q[rd_index[2:0]];
    end else if (rd_wait) begin
      rd_data_o[StatWaitWidth-1:0] = wait_q[rd_index[0]];
    end else if (rd_total) begin
      rd_data_o[StatNarrowWidth-1:0] = total_q[rd_index[1:0]];
    end else if (rd_limit) begin
      rd_data_o[StatNarrowWidth-1:0] = limit_q[rd_index[1:0]];
    end else begin
      rd_known_o = 1'b0;
    end
  end

  // Upper data bits of a limit write and the byte lanes are ignored
  logic unused_inputs;
  assign unused_inputs = ^{wr_data_i[AxilDataWidth-1:StatNarrowWidth], wr_addr_i[1:0],
                           rd_addr_i[1:0]};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_retry_has_level, (evt_q.retry & ~retry_level_set(evt_q.retry_level)) == '0)
  `MW_ASSERT(a_one_clear, $onehot0({count_clear, retry_clear, wait_clear}))
  `MW_ASSERT(a_total_monotonic, total_q[TotLost] <= total_d[TotLost])
  `MW_ASSERT_KNOWN(a_known_limit, limit_o)

  `MW_COVER(c_clear_with_event, (count_clear[CntHostWrite] && evt_q.host_write))
  `MW_COVER(c_limit, limit_o)

endmodule
