// GC pacing of host units

module mw_gc_pace
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only GC_RESERVE and PACE_LIMIT are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [1:0][SbWidth:0] free_count_i,
    input logic [1:0]            running_i,
    // Only the assertion on the hold reads collecting_i
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1:0]            collecting_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // A victim of the partition is or may be in collection next cycle
    input logic [1:0]            collect_soon_i,
    // A wear nomination of the partition has units to come
    input logic [1:0]            wear_i,

    // Victim counts latched at selection
    input logic                       latch_valid_i,
    input logic                       latch_part_i,
    input logic [ValidCountWidth-1:0] latch_valid_count_i,
    input logic [ValidCountWidth-1:0] latch_invalid_count_i,
    input logic [ValidCountWidth-1:0] latch_capacity_i,

    // host_waiting is for the statistics and the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input  pace_evt_t       pace_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [1:0] pace_hold_o
);

  `include "mw_assert.svh"

  localparam int unsigned DebtWidth = 40;
  localparam int unsigned PaceLimitWidth = 16;
  localparam int unsigned LimitShift = 10;
  localparam int unsigned ScaledWidth = PaceLimitWidth + ValidCountWidth - LimitShift;
  localparam int unsigned LimitWidth = ScaledWidth + SbWidth + 1;
  localparam int unsigned BalanceWidth = 8;
  localparam int unsigned WearSlack = 64;

  logic [ 1:0][ValidCountWidth-1:0] valid_q;
  logic [ 1:0][ValidCountWidth-1:0] invalid_q;
  logic [ 1:0][ValidCountWidth-1:0] capacity_q;
  logic [ 1:0][    ScaledWidth-1:0] scaled_q;
  logic [ 1:0][   BalanceWidth-1:0] balance_q;
  logic [ 1:0]                      wear_q;
  logic [ 1:0][      DebtWidth-1:0] debt_q;
  logic [ 1:0][     LimitWidth-1:0] limit_q;
  logic [ 1:0]                      running_q;
  logic [ 1:0][          SbWidth:0] spare_q;
  logic [ 1:0]                      hold_q;
  logic [15:0]                      pace_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pace_limit_q <= '0;
    end else begin
      pace_limit_q <= cfg_i.pace_limit;
    end
  end

  // Hold rule: a wear nomination by its balance, otherwise a collection by its debt
  function automatic logic hold_rule(
      input logic running, input logic wear, input logic [BalanceWidth-1:0] balance,
      input logic collecting, input logic [DebtWidth-1:0] debt, input logic [LimitWidth-1:0] limit);
    return running && (wear ? (balance > BalanceWidth'(WearSlack)) :
                              (collecting && (debt > DebtWidth'(limit))));
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_part
    logic [DebtWidth:0] raised;
    logic [DebtWidth:0] lowered;
    logic [DebtWidth-1:0] debt_next;
    logic [LimitWidth-1:0] limit_next;
    logic [BalanceWidth-1:0] balance_next;

    // Add V for a host unit and take I for a GC copy, clamped at zero. A wear
    // nomination in its pass leaves the debt alone.
    always_comb begin
      raised = {1'b0, debt_q[p]};
      if (pace_evt_i.host_placed[p] && !wear_i[p]) begin
        raised = raised + (DebtWidth + 1)'(valid_q[p]);
      end
      lowered = raised;
      if (pace_evt_i.gc_placed[p] && !wear_i[p]) begin
        lowered = (raised > (DebtWidth + 1)'(invalid_q[p])) ?
                  raised - (DebtWidth + 1)'(invalid_q[p]) : '0;
      end
    end

    // Start every GC run of the partition from zero debt
    assign debt_next = (running_i[p] && !running_q[p]) ? '0 :
                       lowered[DebtWidth] ? '1 : lowered[DebtWidth-1:0];
    assign limit_next = LimitWidth'(scaled_q[p]) * LimitWidth'(spare_q[p]);

    // Register the factors, so that the multiply starts from flops
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        spare_q[p] <= '0;
      end else begin
        spare_q[p] <= (free_count_i[p] > {1'b0, cfg_i.gc_reserve}) ?
                      free_count_i[p] - {1'b0, cfg_i.gc_reserve} : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[p]    <= '0;
        invalid_q[p]  <= '0;
        capacity_q[p] <= '0;
        scaled_q[p]   <= '0;
        debt_q[p]     <= '0;
        limit_q[p]    <= '0;
        running_q[p]  <= 1'b0;
      end else begin
        running_q[p] <= running_i[p];

        // Scale the limit by the victim's capacity in 1/1024, then by the free superblocks
        scaled_q[p] <= ScaledWidth'(((PaceLimitWidth + ValidCountWidth)'(pace_limit_q) *
                                     (PaceLimitWidth + ValidCountWidth)'(capacity_q[p])) >> LimitShift);
        limit_q[p] <= limit_next;

        debt_q[p] <= debt_next;
        if (running_i[p] && !running_q[p]) begin
          valid_q[p]   <= '0;
          invalid_q[p] <= '0;
        end else begin
          if (latch_valid_i && (latch_part_i == 1'(p))) begin
            valid_q[p]    <= latch_valid_count_i;
            invalid_q[p]  <= latch_invalid_count_i;
            capacity_q[p] <= latch_capacity_i;
          end
        end
      end
    end

    // Share program bandwidth with a wear nomination one unit for one unit
    always_comb begin
      balance_next = balance_q[p];
      if (wear_i[p] && !wear_q[p]) begin
        balance_next = '0;
      end else if (pace_evt_i.host_placed[p] && !pace_evt_i.gc_placed[p]) begin
        if (balance_q[p] != '1) begin
          balance_next = balance_q[p] + 1'b1;
        end
      end else if (pace_evt_i.gc_placed[p] && !pace_evt_i.host_placed[p]) begin
        if (balance_q[p] != '0) begin
          balance_next = balance_q[p] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wear_q[p]    <= 1'b0;
        balance_q[p] <= '0;
      end else begin
        wear_q[p]    <= wear_i[p];
        balance_q[p] <= balance_next;
      end
    end

    // Hold host units only while a victim is being collected, so that a
    // partition without a victim reaches NO_SPACE instead of waiting for ever.
    // The hold is registered to cut the path into the allocator, so it is
    // computed from the debt, balance and limit of the next cycle. Victims about
    // to enter collection count as collecting, so the hold can outlast a
    // collection by one cycle but never starts late.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[p] <= 1'b0;
      end else begin
        hold_q[p] <= hold_rule(running_i[p], wear_i[p], balance_next, collect_soon_i[p], debt_next,
                               limit_next);
      end
    end

    // Never hold later than the rule on the registered debt
    `MW_ASSERT(a_hold_in_time,
               hold_rule(
                   running_q[p], wear_q[p], balance_q[p], collecting_i[p], debt_q[p], limit_q[p]
               ) |-> hold_q[p])
  end

  assign pace_hold_o = hold_q;

  `MW_ASSERT_KNOWN(a_hold_known, pace_hold_o)
  `MW_COVER(c_hold, |pace_hold_o)
  `MW_COVER(c_wear_hold, wear_q[0] && pace_hold_o[0])
  `MW_COVER(c_debt_clamped, pace_evt_i.gc_placed[0] && (debt_q[0] < DebtWidth'(invalid_q[0])))

endmodule
