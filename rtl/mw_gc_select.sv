// GC victim selection

module mw_gc_select
  import mw_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    // Only the partition ranges, policies, table size and wear threshold are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  WriteSeqWidth-1:0] write_seq_i,
    input logic [ValidCountWidth-1:0] min_gain_i,

    // Selection request from the context table
    input  logic               req_valid_i,
    input  logic               req_part_i,
    // The partition's previous victim was a wear nomination
    input  logic               req_alternate_i,
    output logic               req_ready_o,
    output logic               done_valid_o,
    output logic               done_found_o,
    output logic               done_policy_o,
    output logic               done_wear_o,
    output logic [SbWidth-1:0] done_sb_o,

    // Greedy bucket head
    output logic               victim_req_valid_o,
    output logic               victim_req_part_o,
    input  logic               victim_req_ready_i,
    input  logic               victim_rsp_valid_i,
    input  logic [SbWidth-1:0] victim_rsp_sb_i,
    input  logic               victim_rsp_empty_i,

    // Table scan
    output logic                   scan_req_valid_o,
    output logic     [SbWidth-1:0] scan_req_start_o,
    input  logic                   scan_req_ready_i,
    // Owners of the scanned entries are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_scan_t               scan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   scan_valid_i
);

  `include "mw_assert.svh"

  localparam int unsigned Lanes = ScanWidth;
  localparam int unsigned AgeWidth = 24;
  localparam int unsigned UtilWidth = 8;
  localparam int unsigned TableWidth = 16;
  localparam int unsigned ScoreWidth = AgeWidth + TableWidth;
  localparam int unsigned RemainderWidth = ValidCountWidth + 1;
  localparam int unsigned BitsPerStage = 2;
  localparam int unsigned DivStages = UtilWidth / BitsPerStage - 1;
  localparam int unsigned PositionWidth = $clog2(UtilWidth);

  // Benefit table T, (1 - u) / 2u scaled by 256, evaluated at elaboration
  typedef logic [(1<<UtilWidth)-1:0][TableWidth-1:0] cb_table_t;

  function automatic cb_table_t cb_table();
    cb_table_t table_value;
    table_value[0] = '1;
    for (int u = 1; u < (1 << UtilWidth); u++) begin
      table_value[u] = TableWidth'((128 * (256 - u)) / u);
    end
    return table_value;
  endfunction

  localparam cb_table_t CbTable = cb_table();

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SelIdle,
    SelStart,
    SelScan,
    SelDrain
  } sel_state_e;

  sel_state_e                       state_q;
  logic                             part_q;
  gc_policy_e                       policy_q;
  logic                             victim_sent_q;
  logic                             victim_back_q;
  logic                             victim_empty_q;
  logic       [        SbWidth-1:0] victim_sb_q;
  logic       [  WriteSeqWidth-1:0] pass_seq_q;
  logic                             alternate_q;
  logic       [ValidCountWidth-1:0] min_gain_q;
  // The partition range is latched with the request, which keeps the
  // configuration inputs off the scan paths
  logic       [        SbWidth-1:0] first_sb_q;
  logic       [        SbWidth-1:0] last_sb_q;
  logic       [          SbWidth:0] scan_end;
  logic                             last_beat;
  logic                             pipe_busy;

  assign scan_end = (cfg_i.blocks == '0) ? (SbWidth + 1)'(MaxSuperblocks) : cfg_i.blocks;
  assign last_beat = scan_valid_i && ({1'b0, scan_i.base} + (SbWidth + 1)'(Lanes) >= scan_end);

  assign req_ready_o = (state_q == SelIdle);
  // Greedy starts the scan only once the bucket head is known, so the scan can check its gain
  assign scan_req_valid_o = (state_q == SelStart) && victim_back_q;
  assign scan_req_start_o = first_sb_q;
  assign victim_req_valid_o = (state_q != SelIdle) && (policy_q == GcGreedy) && !victim_sent_q;
  assign victim_req_part_o = part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SelIdle;
      part_q         <= 1'b0;
      first_sb_q     <= '0;
      last_sb_q      <= '0;
      policy_q       <= GcGreedy;
      victim_sent_q  <= 1'b0;
      victim_back_q  <= 1'b0;
      victim_empty_q <= 1'b1;
      victim_sb_q    <= '0;
      pass_seq_q     <= '0;
      alternate_q    <= 1'b0;
      min_gain_q     <= '0;
    end else begin
      unique case (state_q)
        SelIdle: begin
          if (req_valid_i) begin
            state_q        <= SelStart;
            part_q         <= req_part_i;
            first_sb_q     <= cfg_i.part[req_part_i].sb_first;
            last_sb_q      <= cfg_i.part[req_part_i].sb_last;
            policy_q       <= cfg_i.part[req_part_i].policy;
            victim_sent_q  <= 1'b0;
            victim_back_q  <= (cfg_i.part[req_part_i].policy != GcGreedy);
            victim_empty_q <= 1'b1;
            alternate_q    <= req_alternate_i;
            min_gain_q     <= min_gain_i;
          end
        end
        SelStart: begin
          if (scan_req_valid_o && scan_req_ready_i) begin
            state_q    <= SelScan;
            pass_seq_q <= write_seq_i;
          end
        end
        SelScan: begin
          if (last_beat) begin
            state_q <= SelDrain;
          end
        end
        default: begin
          if (!pipe_busy && victim_back_q) begin
            state_q <= SelIdle;
          end
        end
      endcase

      if (victim_req_valid_o && victim_req_ready_i) begin
        victim_sent_q <= 1'b1;
      end
      if (victim_rsp_valid_i && (state_q != SelIdle)) begin
        victim_back_q  <= 1'b1;
        victim_empty_q <= victim_rsp_empty_i;
        victim_sb_q    <= victim_rsp_sb_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoring pipeline, four entries a cycle
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                       live;
    logic [UtilWidth-1:0]       util;
    logic [RemainderWidth-1:0]  remainder;
    logic [ValidCountWidth-1:0] capacity;
    logic [AgeWidth-1:0]        age;
  } lane_t;

  // Take two bits of u8 = floor(256 c / C) by long division, from bit top down. The
  // remainder stays below C for every candidate, because its count is below its capacity.
  function automatic lane_t divide_step(input lane_t lane, input int unsigned top);
    lane_t next;
    next = lane;
    for (int b = 0; b < BitsPerStage; b++) begin
      logic [RemainderWidth-1:0] doubled;
      logic [  RemainderWidth:0] trial;
      doubled = {next.remainder[RemainderWidth-2:0], 1'b0};
      trial = {1'b0, doubled} - {2'b0, next.capacity};
      next.util[PositionWidth'(top-b)] = !trial[RemainderWidth];
      next.remainder = trial[RemainderWidth] ? doubled : trial[RemainderWidth-1:0];
    end
    return next;
  endfunction

  // Input register, which keeps the table read path off the scoring logic.
  // The data registers of the scoring stages load every cycle and only their
  // valid bits qualify them, because a load enable costs a mux on each of
  // about 2,000 bits.
  logic     scan_valid_q;
  sb_scan_t scan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q <= 1'b0;
      scan_q       <= '0;
    end else begin
      scan_valid_q <= scan_valid_i && (state_q == SelScan);
      scan_q       <= scan_i;
    end
  end

  // Qualify the lanes of a beat
  logic [Lanes-1:0] lane_member;
  logic [Lanes-1:0] lane_closed;

  for (genvar j = 0; j < Lanes; j++) begin : g_lane
    logic [SbWidth:0] index;

    assign index = {1'b0, scan_q.base} + (SbWidth + 1)'(j);
    assign lane_member[j] = (index >= {1'b0, first_sb_q}) && (index <= {1'b0, last_sb_q}) &&
                            (scan_q.entry[j].part == part_q);
    assign lane_closed[j] = lane_member[j] && (scan_q.entry[j].state == SbClosed);
  end

  // Wear spread and coldest CLOSED superblock of a beat, as a two-level tree. The spread runs
  // down to the coldest CLOSED count only, because a nomination can raise no other count.
  if (Lanes != 4) begin : g_four_lanes
    $error("mw_gc_select: the wear tree is written for four lanes");
  end

  typedef struct packed {
    logic                       any;
    logic [EraseCountWidth-1:0] high;
    logic                       cold;
    logic [EraseCountWidth-1:0] cold_count;
    logic [SbWidth-1:0]         cold_sb;
  } wear_t;

  // Merge two wear summaries, the left one holding the lower indices
  function automatic wear_t wear_merge(input wear_t left, input wear_t right);
    wear_t merged;
    merged.any  = left.any || right.any;
    merged.high = (!left.any || (right.any && (right.high > left.high))) ? right.high : left.high;
    merged.cold = left.cold || right.cold;
    if (!left.cold || (right.cold && (right.cold_count < left.cold_count))) begin
      merged.cold_count = right.cold_count;
      merged.cold_sb    = right.cold_sb;
    end else begin
      merged.cold_count = left.cold_count;
      merged.cold_sb    = left.cold_sb;
    end
    return merged;
  endfunction

  wear_t [Lanes-1:0] lane_wear;
  wear_t             beat_wear;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      lane_wear[j].any        = lane_member[j] && (scan_q.entry[j].state != SbBad);
      lane_wear[j].high       = scan_q.entry[j].erase_count;
      lane_wear[j].cold       = lane_closed[j];
      lane_wear[j].cold_count = scan_q.entry[j].erase_count;
      lane_wear[j].cold_sb    = scan_q.base + SbWidth'(j);
    end
    beat_wear =
        wear_merge(wear_merge(lane_wear[0], lane_wear[1]), wear_merge(lane_wear[2], lane_wear[3]));
  end

  logic  wear_beat_valid_q;
  wear_t wear_beat_q;
  wear_t wear_q;
  logic  wear_nominate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wear_beat_valid_q <= 1'b0;
      wear_beat_q       <= '0;
    end else begin
      wear_beat_valid_q <= scan_valid_q;
      wear_beat_q       <= beat_wear;
    end
  end

  // Fold each beat into the pass, earlier beats holding the lower indices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wear_q <= '0;
    end else if (state_q == SelStart) begin
      wear_q.any  <= 1'b0;
      wear_q.cold <= 1'b0;
    end else if (wear_beat_valid_q) begin
      wear_q <= wear_merge(wear_q, wear_beat_q);
    end
  end

  assign wear_nominate = wear_q.cold && (wear_q.high - wear_q.cold_count > cfg_i.wl_threshold);

  // Policy candidates: CLOSED with a gain of at least the minimum
  logic [Lanes-1:0] lane_gain;
  logic [Lanes-1:0] lane_aside;

  for (genvar j = 0; j < Lanes; j++) begin : g_gain
    logic [ValidCountWidth:0] gain;

    assign gain = {1'b0, scan_q.entry[j].capacity} - {1'b0, scan_q.entry[j].count};
    assign lane_gain[j] = lane_closed[j] && !gain[ValidCountWidth] &&
                          (gain[ValidCountWidth-1:0] >= min_gain_q);
    assign lane_aside[j] = lane_member[j] && (scan_q.entry[j].state == SbSetAside) &&
                           (scan_q.entry[j].count == '0);
  end

  // Stage 0: eligibility, age and the first quotient bits
  typedef struct packed {
    logic                       found;
    logic [ValidCountWidth-1:0] count;
    logic [SbWidth-1:0]         sb;
  } low_t;

  lane_t [Lanes-1:0] first_step;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      first_step[j]           = '0;
      first_step[j].remainder = {1'b0, scan_q.entry[j].count};
      first_step[j].capacity  = scan_q.entry[j].capacity;
      first_step[j]           = divide_step(first_step[j], UtilWidth - 1);
    end
  end

  logic                s0_valid_q;
  logic  [SbWidth-1:0] s0_base_q;
  lane_t [  Lanes-1:0] s0_lane_q;
  low_t  [  Lanes-1:0] s0_low_q;
  logic                retire_found_q;
  logic  [SbWidth-1:0] retire_sb_q;
  logic                aside_found_q;
  logic  [SbWidth-1:0] aside_sb_q;
  logic                head_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q     <= 1'b0;
      s0_base_q      <= '0;
      s0_lane_q      <= '0;
      s0_low_q       <= '0;
      retire_found_q <= 1'b0;
      retire_sb_q    <= '0;
      aside_found_q  <= 1'b0;
      aside_sb_q     <= '0;
      head_ok_q      <= 1'b0;
    end else begin
      s0_valid_q <= scan_valid_q;
      if (state_q == SelStart) begin
        retire_found_q <= 1'b0;
        aside_found_q  <= 1'b0;
        head_ok_q      <= 1'b0;
      end
      s0_base_q <= scan_q.base;
      for (int j = Lanes - 1; j >= 0; j--) begin
        // A borrow means close_seq lies past W
        logic [WriteSeqWidth:0] age_full;
        age_full = {1'b0, pass_seq_q} - {1'b0, scan_q.entry[j].close_seq};

        s0_low_q[j].found <= lane_gain[j];
        s0_low_q[j].count <= scan_q.entry[j].count;
        s0_low_q[j].sb    <= scan_q.base + SbWidth'(j);

        s0_lane_q[j].live <= lane_gain[j];
        s0_lane_q[j].util <= first_step[j].util;
        s0_lane_q[j].remainder <= first_step[j].remainder;
        s0_lane_q[j].capacity <= scan_q.entry[j].capacity;
        if (age_full[WriteSeqWidth]) begin
          s0_lane_q[j].age <= '0;
        end else if (|age_full[WriteSeqWidth-1:AgeWidth]) begin
          s0_lane_q[j].age <= '1;
        end else begin
          s0_lane_q[j].age <= age_full[AgeWidth-1:0];
        end
      end
      if (scan_valid_q) begin
        for (int j = Lanes - 1; j >= 0; j--) begin
          // Keep the lowest RETIRING index of the pass
          if (lane_member[j] && (scan_q.entry[j].state == SbRetiring) && !retire_found_q) begin
            retire_found_q <= 1'b1;
            retire_sb_q    <= scan_q.base + SbWidth'(j);
          end

          // Keep the lowest SET_ASIDE index whose count has reached zero
          if (lane_aside[j] && !aside_found_q) begin
            aside_found_q <= 1'b1;
            aside_sb_q    <= scan_q.base + SbWidth'(j);
          end

          // Check the gain of the greedy bucket head
          if (lane_gain[j] && !victim_empty_q && (scan_q.base + SbWidth'(j) == victim_sb_q)) begin
            head_ok_q <= 1'b1;
          end
        end
      end
    end
  end

  // Stages 1 to 3: the other quotient bits
  logic  [DivStages:0]              div_valid_q;
  logic  [DivStages:0][SbWidth-1:0] div_base_q;
  lane_t [DivStages:0][  Lanes-1:0] div_lane_q;

  always_comb begin
    div_valid_q[0] = s0_valid_q;
    div_base_q[0]  = s0_base_q;
    div_lane_q[0]  = s0_lane_q;
  end

  for (genvar st = 0; st < DivStages; st++) begin : g_div
    lane_t [Lanes-1:0] next_lane;

    always_comb begin
      for (int j = 0; j < Lanes; j++) begin
        next_lane[j] = divide_step(div_lane_q[st][j], UtilWidth - 1 - (st + 1) * BitsPerStage);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        div_valid_q[st+1] <= 1'b0;
        div_base_q[st+1]  <= '0;
        div_lane_q[st+1]  <= '0;
      end else begin
        div_valid_q[st+1] <= div_valid_q[st];
        div_base_q[st+1]  <= div_base_q[st];
        div_lane_q[st+1]  <= next_lane;
      end
    end
  end

  // Stage 4: table lookup
  logic                               t_valid_q;
  logic [SbWidth-1:0]                 t_base_q;
  logic [  Lanes-1:0]                 t_live_q;
  logic [  Lanes-1:0][  AgeWidth-1:0] t_age_q;
  logic [  Lanes-1:0][TableWidth-1:0] t_benefit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q   <= 1'b0;
      t_base_q    <= '0;
      t_live_q    <= '0;
      t_age_q     <= '0;
      t_benefit_q <= '0;
    end else begin
      t_valid_q <= div_valid_q[DivStages];
      t_base_q  <= div_base_q[DivStages];
      for (int j = 0; j < Lanes; j++) begin
        t_live_q[j]    <= div_lane_q[DivStages][j].live;
        t_age_q[j]     <= div_lane_q[DivStages][j].age;
        t_benefit_q[j] <= CbTable[div_lane_q[DivStages][j].util];
      end
    end
  end

  // Stage 5: score = age * T[u8]
  logic                               m_valid_q;
  logic [SbWidth-1:0]                 m_base_q;
  logic [  Lanes-1:0]                 m_live_q;
  logic [  Lanes-1:0][ScoreWidth-1:0] m_score_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      m_base_q  <= '0;
      m_live_q  <= '0;
      m_score_q <= '0;
    end else begin
      m_valid_q <= t_valid_q;
      m_base_q  <= t_base_q;
      m_live_q  <= t_live_q;
      for (int j = 0; j < Lanes; j++) begin
        m_score_q[j] <= ScoreWidth'(t_age_q[j]) * ScoreWidth'(t_benefit_q[j]);
      end
    end
  end

  // Stage 6: best score of the beat as a two-level tree, ties to the lower index
  typedef struct packed {
    logic                  found;
    logic [ScoreWidth-1:0] score;
    logic [SbWidth-1:0]    sb;
  } best_t;

  // Merge two candidates, the left one holding the lower indices
  function automatic best_t best_merge(input best_t left, input best_t right);
    return (!left.found || (right.found && (right.score > left.score))) ? right : left;
  endfunction

  best_t [Lanes-1:0] lane_best;
  best_t             beat_best;
  logic              b_valid_q;
  best_t             b_best_q;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      lane_best[j].found = m_live_q[j];
      lane_best[j].score = m_score_q[j];
      lane_best[j].sb    = m_base_q + SbWidth'(j);
    end
    beat_best =
        best_merge(best_merge(lane_best[0], lane_best[1]), best_merge(lane_best[2], lane_best[3]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_best_q  <= '0;
    end else begin
      b_valid_q <= m_valid_q;
      b_best_q  <= beat_best;
    end
  end

  // Stage 7: fold the beat into the pass
  best_t best_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q <= '0;
    end else if (state_q == SelStart) begin
      best_q.found <= 1'b0;
      best_q.score <= '0;
    end else if (b_valid_q) begin
      best_q <= best_merge(best_q, b_best_q);
    end
  end

  // Greedy fallback: lowest count with enough gain, ties to the lower index
  function automatic low_t low_merge(input low_t left, input low_t right);
    return (!left.found || (right.found && (right.count < left.count))) ? right : left;
  endfunction

  low_t low_beat;
  logic low_valid_q;
  low_t low_beat_q;
  low_t low_q;

  assign low_beat = low_merge(
      low_merge(s0_low_q[0], s0_low_q[1]), low_merge(s0_low_q[2], s0_low_q[3])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
      low_beat_q  <= '0;
      low_q       <= '0;
    end else begin
      low_valid_q <= s0_valid_q;
      low_beat_q  <= low_beat;
      if (state_q == SelStart) begin
        low_q.found <= 1'b0;
      end else if (low_valid_q) begin
        low_q <= low_merge(low_q, low_beat_q);
      end
    end
  end

  assign pipe_busy = scan_valid_q || wear_beat_valid_q || s0_valid_q || low_valid_q ||
                     (|div_valid_q) || t_valid_q || m_valid_q || b_valid_q;

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  logic               finish;
  logic               policy_found;
  logic [SbWidth-1:0] policy_sb;
  logic               wear_take;

  assign finish = (state_q == SelDrain) && !pipe_busy && victim_back_q;

  // Pick the policy's victim, then alternate it with wear nominations
  always_comb begin
    if (policy_q == GcGreedy) begin
      policy_found = head_ok_q || low_q.found;
      policy_sb    = head_ok_q ? victim_sb_q : low_q.sb;
    end else begin
      policy_found = best_q.found;
      policy_sb    = best_q.sb;
    end
    wear_take = wear_nominate && (!alternate_q || !policy_found);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o  <= 1'b0;
      done_found_o  <= 1'b0;
      done_policy_o <= 1'b0;
      done_wear_o   <= 1'b0;
      done_sb_o     <= '0;
    end else begin
      done_valid_o <= finish;
      if (finish) begin
        done_policy_o <= 1'b0;
        done_wear_o   <= 1'b0;
        done_found_o  <= 1'b1;
        if (retire_found_q) begin
          done_sb_o <= retire_sb_q;
        end else if (aside_found_q) begin
          done_sb_o <= aside_sb_q;
        end else if (wear_take) begin
          done_wear_o <= 1'b1;
          done_sb_o   <= wear_q.cold_sb;
        end else begin
          done_policy_o <= 1'b1;
          done_found_o  <= policy_found;
          done_sb_o     <= policy_sb;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_req_when_idle, req_valid_i |-> req_ready_o)
  `MW_ASSERT(a_scan_in_pass, scan_valid_i |-> (state_q == SelScan))
  `MW_ASSERT(a_victim_rsp_expected,
             victim_rsp_valid_i |-> (state_q != SelIdle) && (policy_q == GcGreedy))
  `MW_ASSERT_HANDSHAKE(a_victim_req_hs, victim_req_valid_o, victim_req_ready_i, victim_req_part_o)
  `MW_ASSERT_HANDSHAKE(a_scan_req_hs, scan_req_valid_o, scan_req_ready_i, scan_req_start_o)
  `MW_ASSERT_KNOWN(a_done_known, done_valid_o)
  `MW_COVER(c_retiring_first, finish && retire_found_q)
  `MW_COVER(c_wear_nominated, finish && !retire_found_q && wear_nominate)
  `MW_ASSERT(a_done_one_kind, done_valid_o |-> !(done_policy_o && done_wear_o))
  `MW_COVER(c_cost_benefit_pick, finish && (policy_q == GcCostBenefit) && best_q.found)
  `MW_COVER(c_greedy_head_short,
            finish && (policy_q == GcGreedy) && !victim_empty_q && !head_ok_q && low_q.found)
  `MW_COVER(c_set_aside_pick, finish && !retire_found_q && aside_found_q)
  `MW_COVER(c_wear_alternated, finish && wear_nominate && alternate_q && policy_found)

endmodule
