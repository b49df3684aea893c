// WRITE and TRIM dispatch

module mw_cmd_write
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic pwr_fail_i,

    // Decoded WRITE or TRIM
    input logic                      dec_write_i,
    input logic                      dec_trim_i,
    input logic [      TagWidth-1:0] dec_tag_i,
    input logic                      dec_part_i,
    input logic [      LbaWidth-1:0] dec_lba_i,
    input logic [UnitCountWidth-1:0] dec_units_i,

    // Tag returned after its completion was written
    input logic                tag_free_i,
    input logic [TagWidth-1:0] tag_free_tag_i,

    // Context RAM read
    output logic                    ram_req_o,
    output logic     [TagWidth-1:0] ram_tag_o,
    input  logic                    ram_gnt_i,
    input  cmd_ctx_t                ram_rdata_i,

    // Write units
    output wr_unit_t wr_unit_o,
    output logic     wr_unit_valid_o,
    input  logic     wr_unit_ready_i,

    // Trim requests
    output upd_req_t trim_req_o,
    output logic     trim_req_valid_o,
    input  logic     trim_req_ready_i
);

  `include "mw_assert.svh"

  localparam int unsigned QueueWidth = TagWidth + 1;
  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned Steps = NumTags / Lanes;
  localparam int unsigned StepWidth = $clog2(Steps);
  localparam int unsigned SpanWidth = 16;

  typedef enum logic [1:0] {
    ScanIdle,
    ScanRun,
    ScanWait,
    ScanClear
  } scan_state_e;

  // Ranges of decoded WRITE and TRIM commands, valid from dispatch until the
  // completion entry is written. These stay in flops beside the context RAM
  // because the overlap scan reads eight entries of the table in one cycle.
  // A range is kept as its first LBA and its span (units - 1), which fits 16
  // bits because decode accepts at most 65,536 units.
  logic [  NumTags-1:0] range_part_q;
  logic [ LbaWidth-1:0] range_first_q[NumTags];
  logic [SpanWidth-1:0] range_span_q [NumTags];
  logic [  NumTags-1:0] active_q;

  always_ff @(posedge clk_i) begin
    if (dec_write_i || dec_trim_i) begin
      range_part_q[dec_tag_i]  <= dec_part_i;
      range_first_q[dec_tag_i] <= dec_lba_i;
      range_span_q[dec_tag_i]  <= SpanWidth'(dec_units_i - 1'b1);
    end
  end

  // Waiting commands in decode order
  logic wq_pop;
  logic wq_empty;
  logic wq_full;
  logic [QueueWidth-1:0] wq_head;
  logic [TagWidth:0] wq_count;
  logic [TagWidth-1:0] head_tag;
  logic head_trim;

  mw_fifo #(
      .Depth(NumTags),
      .Width(QueueWidth)
  ) u_write_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dec_write_i || dec_trim_i),
      .data_i ({dec_tag_i, dec_trim_i}),
      .pop_i  (wq_pop),
      .data_o (wq_head),
      .empty_o(wq_empty),
      .full_o (wq_full),
      .count_o(wq_count)
  );

  assign head_tag  = wq_head[QueueWidth-1:1];
  assign head_trim = wq_head[0];

  // Overlap scan. Lane j holds the tags whose low bits are j, and in step s it
  // reads group s + j, so every step covers eight entries and eight steps
  // cover the table. Each lane has its own group register, and the registers
  // differ from lane to lane, so no select net reaches all eight lanes.
  //
  // Only the head can dispatch, so the dispatched set only shrinks while the
  // head waits. A step found clear stays clear, steps without a dispatched
  // entry are skipped, and after a blocking command completes the scan goes
  // on at the step after it.
  scan_state_e state_q;
  logic [StepWidth:0] cursor_q;
  logic [Steps-1:0] step_busy;
  logic [Steps-1:0] ahead;
  logic next_valid;
  logic [StepWidth-1:0] next_step;
  logic [StepWidth-1:0] head_step;
  logic [StepWidth-1:0] issue_step;
  logic head_issue;
  logic issue;
  logic dispatch;

  // Find the steps with a dispatched entry
  always_comb begin
    step_busy = '0;
    for (int s = 0; s < Steps; s++) begin
      for (int j = 0; j < Lanes; j++) begin
        step_busy[s] = step_busy[s] || active_q[((s+j)%Steps)*Lanes+j];
      end
    end
  end

  assign ahead = cursor_q[StepWidth] ? '0 :
                 (step_busy & ~((Steps'(1) << cursor_q[StepWidth-1:0]) - Steps'(1)));

  mw_cmd_pick #(
      .Width(Steps)
  ) u_step_pick (
      .req_i  (ahead),
      .valid_o(next_valid),
      .index_o(next_step)
  );

  // Read the head's own range through its lane first
  logic [LaneWidth-1:0] head_lane;
  logic [StepWidth-1:0] head_group;

  assign head_lane  = head_tag[LaneWidth-1:0];
  assign head_group = head_tag[TagWidth-1:LaneWidth];
  assign head_step  = head_group - StepWidth'(head_lane);
  assign issue_step = head_issue ? head_step : next_step;

  // Issue one step into the lane groups
  logic [Lanes-1:0][StepWidth-1:0] lane_group_q;
  logic s0_valid_q;
  logic s0_head_q;
  logic [StepWidth-1:0] s0_step_q;

  always_ff @(posedge clk_i) begin
    if (head_issue || issue) begin
      for (int j = 0; j < Lanes; j++) begin
        lane_group_q[j] <= issue_step + StepWidth'(j);
      end
      s0_head_q <= head_issue;
      s0_step_q <= issue_step;
    end
  end

  // Read each lane's entry
  logic [Lanes-1:0] lane_active;
  logic [Lanes-1:0] lane_part;
  logic [LbaWidth-1:0] lane_first[Lanes];
  logic [SpanWidth-1:0] lane_span[Lanes];

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      lane_active[j] = active_q[{lane_group_q[j], LaneWidth'(j)}];
      lane_part[j]   = range_part_q[{lane_group_q[j], LaneWidth'(j)}];
      lane_first[j]  = range_first_q[{lane_group_q[j], LaneWidth'(j)}];
      lane_span[j]   = range_span_q[{lane_group_q[j], LaneWidth'(j)}];
    end
  end

  // Compare the lanes with the head. The head starts inside a lane's range
  // when it lies at most the lane's span above the lane's first LBA.
  logic head_part_q;
  logic [LbaWidth-1:0] head_first_q;
  logic [LbaWidth-1:0] head_last_q;
  logic [Lanes-1:0] lane_hit;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      logic [LbaWidth:0] above;
      logic head_inside;
      above = {1'b0, head_first_q} - {1'b0, lane_first[j]};
      head_inside = above[LbaWidth] ||
                    ((above[LbaWidth-1:SpanWidth] == '0) && (above[SpanWidth-1:0] <= lane_span[j]));
      lane_hit[j] = lane_active[j] && (lane_part[j] == head_part_q) &&
                    (lane_first[j] <= head_last_q) && head_inside;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q && s0_head_q) begin
      head_part_q  <= lane_part[head_lane];
      head_first_q <= lane_first[head_lane];
      head_last_q  <= lane_first[head_lane] + LbaWidth'(lane_span[head_lane]);
    end
  end

  logic s1_valid_q;
  logic [StepWidth-1:0] s1_step_q;
  logic [Lanes-1:0] hit_q;
  logic hit;

  always_ff @(posedge clk_i) begin
    s1_step_q <= s0_step_q;
    hit_q     <= lane_hit;
  end

  assign hit = s1_valid_q && (hit_q != '0);

  // Hold the blocking lanes of a hit
  logic [Lanes-1:0] block_lanes_q;
  logic [StepWidth-1:0] block_step_q;
  logic blocked;

  always_ff @(posedge clk_i) begin
    if (hit) begin
      block_lanes_q <= hit_q;
      block_step_q  <= s1_step_q;
    end
  end

  always_comb begin
    blocked = 1'b0;
    for (int j = 0; j < Lanes; j++) begin
      blocked = blocked ||
                (block_lanes_q[j] && active_q[{StepWidth'(block_step_q + StepWidth'(j)), LaneWidth'(j)}]);
    end
  end

  // Scan sequence
  logic scan_done;

  assign head_issue = (state_q == ScanIdle) && !wq_empty;
  assign issue = (state_q == ScanRun) && next_valid && !hit;
  assign scan_done = !next_valid && !s0_valid_q && !hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ScanIdle;
      cursor_q   <= '0;
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= head_issue || issue;
      s1_valid_q <= s0_valid_q && !s0_head_q && !hit;
      unique case (state_q)
        ScanIdle: begin
          if (head_issue) begin
            state_q  <= ScanRun;
            cursor_q <= '0;
          end
        end
        ScanRun: begin
          if (hit) begin
            state_q  <= ScanWait;
            cursor_q <= (StepWidth + 1)'(s1_step_q) + 1'b1;
          end else if (issue) begin
            cursor_q <= (StepWidth + 1)'(next_step) + 1'b1;
          end else if (scan_done) begin
            state_q <= ScanClear;
          end
        end
        ScanWait: begin
          if (!blocked) begin
            state_q <= ScanRun;
          end
        end
        ScanClear: begin
          if (dispatch) begin
            state_q <= ScanIdle;
          end
        end
        default: state_q <= ScanIdle;
      endcase
    end
  end

  // Dispatch once a full pass found no overlap
  logic load_q;
  logic load_trim_q;
  logic [TagWidth-1:0] load_tag_q;
  logic wr_busy_q;
  logic wr_valid_q;
  wr_unit_t wr_q;
  logic [UnitCountWidth-1:0] wr_left_q;
  logic trim_valid_q;
  upd_req_t trim_q;

  logic engine_free;
  logic dispatch_req;

  assign engine_free = head_trim ? !trim_valid_q : !wr_busy_q;
  assign dispatch_req = (state_q == ScanClear) && !wq_empty && engine_free && !load_q && !pwr_fail_i;
  assign ram_req_o = dispatch_req;
  assign ram_tag_o = head_tag;
  assign dispatch = dispatch_req && ram_gnt_i;
  assign wq_pop = dispatch;

  // Keep a command blocking until its completion entry is written. Clearing
  // it at its last unit would let an overlapping later command complete first.
  logic [NumTags-1:0] retire;

  assign retire = tag_free_i ? (NumTags'(1) << tag_free_tag_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      load_q   <= 1'b0;
    end else begin
      active_q <= (active_q & ~retire) | (dispatch ? (NumTags'(1) << head_tag) : '0);
      load_q   <= dispatch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      load_trim_q <= head_trim;
      load_tag_q  <= head_tag;
    end
  end

  // Unit splitting
  part_cfg_t load_part;
  logic wr_fire;
  logic wr_load;
  logic trim_load;

  assign load_part = cfg_i.part[ram_rdata_i.part];
  assign wr_fire   = wr_valid_q && wr_unit_ready_i;
  assign wr_load   = load_q && !load_trim_q;
  assign trim_load = load_q && load_trim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q  <= 1'b0;
      wr_valid_q <= 1'b0;
    end else begin
      if (wr_load) begin
        wr_busy_q  <= 1'b1;
        wr_valid_q <= !pwr_fail_i;
      end else if (wr_fire) begin
        wr_busy_q  <= (wr_left_q != '0);
        wr_valid_q <= (wr_left_q != '0) && !pwr_fail_i;
      end else if (wr_busy_q && !wr_valid_q && !pwr_fail_i) begin
        wr_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_load) begin
      wr_q.tag <= load_tag_q;
      wr_q.part <= ram_rdata_i.part;
      wr_q.temp    <= ((load_part.mode == ModeSeqAppend) || (ram_rdata_i.hint == HintCold)) ?
                      TempCold : TempHot;
      wr_q.map_idx <= load_part.map_base + MapIdxWidth'(ram_rdata_i.lba);
      wr_q.addr <= {ram_rdata_i.buf_unit, 12'h000};
      wr_left_q <= ram_rdata_i.units - 1'b1;
    end else if (wr_fire) begin
      wr_q.map_idx <= wr_q.map_idx + 1'b1;
      wr_q.addr    <= wr_q.addr + AddrWidth'(UnitBytes);
      wr_left_q    <= wr_left_q - 1'b1;
    end
  end

  assign wr_unit_o       = wr_q;
  assign wr_unit_valid_o = wr_valid_q;

  // One range request per TRIM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_valid_q <= 1'b0;
    end else if (trim_load) begin
      trim_valid_q <= 1'b1;
    end else if (trim_req_ready_i) begin
      trim_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trim_load) begin
      trim_q         <= '0;
      trim_q.op      <= UpdTrim;
      trim_q.tag     <= OpTagWidth'(load_tag_q);
      trim_q.map_idx <= load_part.map_base + MapIdxWidth'(ram_rdata_i.lba);
      trim_q.count   <= ram_rdata_i.units;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, ram_rdata_i, load_part, wq_count};

`ifndef SYNTHESIS
  function automatic logic [LbaWidth-1:0] range_last(input logic [TagWidth-1:0] tag);
    return range_first_q[tag] + LbaWidth'(range_span_q[tag]);
  endfunction
`endif

  assign trim_req_o       = trim_q;
  assign trim_req_valid_o = trim_valid_q;

  `MW_ASSERT_HANDSHAKE(WriteUnitHandshake, wr_unit_valid_o, wr_unit_ready_i, wr_unit_o)
  `MW_ASSERT_HANDSHAKE(TrimHandshake, trim_req_valid_o, trim_req_ready_i, trim_req_o)
  `MW_ASSERT(WriteQueueRoom, (dec_write_i || dec_trim_i) |-> !wq_full)
  `MW_ASSERT(DispatchInactive, dispatch |-> !active_q[head_tag])
  `MW_ASSERT(HeadNotActive, (state_q inside {ScanRun, ScanWait, ScanClear}) |-> !active_q[head_tag])
  `MW_ASSERT(
      PipelineEmptyOutsideRun,
      (state_q inside {ScanIdle, ScanWait, ScanClear}) |-> !(s1_valid_q || (s0_valid_q && !s0_head_q)))
  `MW_ASSERT(
      HeadRangeLoaded,
      (state_q == ScanClear) |-> ((head_part_q == range_part_q[head_tag]) && (head_first_q == range_first_q[head_tag]) && (head_last_q == range_last(
      head_tag))))
  `MW_ASSERT(
      RangeInsideMap,
      (dec_write_i || dec_trim_i) |-> ((33'(dec_lba_i) + 33'(dec_units_i)) <= (33'(1) << LbaWidth)))
  for (genvar j = 1; j < Lanes; j++) begin : g_lane_checks
    `MW_ASSERT(LanesStaggered, s0_valid_q |-> (lane_group_q[j] == lane_group_q[0] + StepWidth'(j)))
  end
  `MW_ASSERT(
      UnitsFitSpan,
      (dec_write_i || dec_trim_i) |-> ((dec_units_i != '0) && (dec_units_i <= UnitCountWidth'(1 << SpanWidth))))
  for (genvar t = 0; t < NumTags; t++) begin : g_tag_checks
    `MW_ASSERT(NoOverlapAtDispatch,
               (dispatch && active_q[t] && (range_part_q[t] == range_part_q[head_tag])) |->
               ((range_last(
                   TagWidth'(t)
               ) < range_first_q[head_tag]) || (range_last(
                   head_tag
               ) < range_first_q[t])))
  end
  `MW_ASSERT(NoRetireOnDispatch, (dispatch && tag_free_i) |-> (tag_free_tag_i != head_tag))
  `MW_ASSERT(WriteLoadIdle, wr_load |-> !wr_busy_q)
  `MW_ASSERT_PAST(NoNewUnitsOnPowerFail, (wr_unit_valid_o && !$past(wr_unit_valid_o)) |-> !$past
                                         (pwr_fail_i))
  `MW_ASSERT(TrimLoadIdle, trim_load |-> !trim_valid_q)
  `MW_ASSERT_KNOWN(WriteValidKnown, wr_unit_valid_o)
  `MW_ASSERT_KNOWN(TrimValidKnown, trim_req_valid_o)

endmodule
