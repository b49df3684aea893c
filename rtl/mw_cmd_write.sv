// WRITE and TRIM dispatch

module mw_cmd_write
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic pwr_fail_i,

    // Decoded WRITE or TRIM
    input logic                dec_write_i,
    input logic                dec_trim_i,
    input logic [TagWidth-1:0] dec_tag_i,
    input logic                dec_part_i,
    input logic [  LbaWidth:0] dec_start_i,
    input logic [  LbaWidth:0] dec_end_i,

    // Tag returned after its completion was written
    input logic                tag_free_i,
    input logic [TagWidth-1:0] tag_free_tag_i,

    // Descriptor RAM read
    output logic                     ram_req_o,
    output logic      [TagWidth-1:0] ram_tag_o,
    input  logic                     ram_gnt_i,
    input  sq_entry_t                ram_rdata_i,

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

  localparam int unsigned Groups = 8;
  localparam int unsigned GroupSize = NumTags / Groups;
  localparam int unsigned GroupWidth = $clog2(Groups);
  localparam int unsigned QueueWidth = TagWidth + 1;

  typedef enum logic [2:0] {
    ScanIdle,
    ScanHead,
    ScanLoad,
    ScanRun,
    ScanClear
  } scan_state_e;

  // Ranges of decoded WRITE and TRIM commands. These stay in flops because
  // the overlap scan reads eight entries a cycle.
  logic [NumTags-1:0] part_q;
  logic [LbaWidth:0] start_q[NumTags];
  logic [LbaWidth:0] end_q[NumTags];
  logic [NumTags-1:0] active_q;

  always_ff @(posedge clk_i) begin
    if (dec_write_i || dec_trim_i) begin
      part_q[dec_tag_i]  <= dec_part_i;
      start_q[dec_tag_i] <= dec_start_i;
      end_q[dec_tag_i]   <= dec_end_i;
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

  // Overlap scan, one group of eight entries a cycle. Each lane has its own group
  // counter, started at its lane number, so every lane visits every group in one
  // pass and no select net has to reach all eight lanes.
  scan_state_e state_q;
  logic [GroupWidth-1:0] step_q;
  logic [GroupSize-1:0][GroupWidth-1:0] lane_group_q;
  logic issue_q;
  logic issue_last_q;
  logic hit_q;
  logic head_valid_q;
  logic head_part_q;
  logic [LbaWidth:0] head_start_q;
  logic [LbaWidth:0] head_end_q;
  logic [GroupSize-1:0] grp_active_q;
  logic [GroupSize-1:0] grp_part_q;
  logic [LbaWidth:0] grp_start_q[GroupSize];
  logic [LbaWidth:0] grp_end_q[GroupSize];

  logic grp_hit;

  always_comb begin
    grp_hit = 1'b0;
    for (int j = 0; j < GroupSize; j++) begin
      if (grp_active_q[j] && (grp_part_q[j] == head_part_q) &&
          (grp_start_q[j] < head_end_q) && (head_start_q < grp_end_q[j])) begin
        grp_hit = 1'b1;
      end
    end
  end

  logic dispatch;
  logic engine_free;
  logic head_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ScanIdle;
      step_q       <= '0;
      lane_group_q <= '0;
      issue_q      <= 1'b0;
      issue_last_q <= 1'b0;
      hit_q        <= 1'b0;
    end else begin
      issue_q      <= 1'b0;
      issue_last_q <= 1'b0;
      unique case (state_q)
        ScanIdle: begin
          if (!wq_empty && !head_valid_q) begin
            state_q <= ScanHead;
          end else if (!wq_empty) begin
            state_q <= ScanRun;
            step_q  <= '0;
            hit_q   <= 1'b0;
            for (int j = 0; j < GroupSize; j++) begin
              lane_group_q[j] <= GroupWidth'(j % Groups);
            end
          end
        end
        ScanHead: begin
          if (head_read) begin
            state_q <= ScanLoad;
          end
        end
        ScanLoad: begin
          state_q <= ScanIdle;
        end
        ScanRun: begin
          if (!issue_last_q) begin
            issue_q      <= 1'b1;
            issue_last_q <= (step_q == GroupWidth'(Groups - 1));
            step_q       <= step_q + 1'b1;
            for (int j = 0; j < GroupSize; j++) begin
              lane_group_q[j] <= lane_group_q[j] + 1'b1;
            end
          end
          if (issue_q) begin
            hit_q <= hit_q || grp_hit;
          end
          if (issue_last_q) begin
            state_q <= (hit_q || grp_hit) ? ScanIdle : ScanClear;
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

  // Entry read by each lane in this step
  logic [TagWidth-1:0] lane_entry[GroupSize];

  always_comb begin
    for (int j = 0; j < GroupSize; j++) begin
      lane_entry[j] = TagWidth'(lane_group_q[j] * GroupSize + j);
    end
  end

  // Take the head's range from the descriptor RAM rather than through a
  // 64-entry read of the range flops
  logic [LbaWidth:0] head_end;

  assign head_end = ram_rdata_i.lba[LbaWidth:0] + ram_rdata_i.units[LbaWidth:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (dispatch) begin
      head_valid_q <= 1'b0;
    end else if (state_q == ScanLoad) begin
      head_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ScanLoad) begin
      head_part_q  <= ram_rdata_i.part;
      head_start_q <= ram_rdata_i.lba[LbaWidth:0];
      head_end_q   <= head_end;
    end
  end

  // Issue a group only while the run is open
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < GroupSize; j++) begin
      grp_active_q[j] <= active_q[lane_entry[j]] && (state_q == ScanRun) && !issue_last_q;
      grp_part_q[j]   <= part_q[lane_entry[j]];
      grp_start_q[j]  <= start_q[lane_entry[j]];
      grp_end_q[j]    <= end_q[lane_entry[j]];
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

  logic dispatch_req;
  logic head_req;

  assign engine_free = head_trim ? !trim_valid_q : !wr_busy_q;
  assign dispatch_req = (state_q == ScanClear) && !wq_empty && engine_free && !load_q && !pwr_fail_i;
  assign head_req = (state_q == ScanHead);
  assign ram_req_o = dispatch_req || head_req;
  assign ram_tag_o = head_tag;
  assign dispatch = dispatch_req && ram_gnt_i;
  assign head_read = head_req && ram_gnt_i;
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
      wr_q.map_idx <= load_part.map_base + ram_rdata_i.lba[MapIdxWidth-1:0];
      wr_q.addr <= ram_rdata_i.buf_addr[AddrWidth-1:0];
      wr_left_q <= ram_rdata_i.units[UnitCountWidth-1:0] - 1'b1;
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
      trim_q.map_idx <= load_part.map_base + ram_rdata_i.lba[MapIdxWidth-1:0];
      trim_q.count   <= ram_rdata_i.units[UnitCountWidth-1:0];
    end
  end

  logic unused_inputs;
  assign unused_inputs    = ^{cfg_i, ram_rdata_i, load_part, wq_count};

  assign trim_req_o       = trim_q;
  assign trim_req_valid_o = trim_valid_q;

  `MW_ASSERT_HANDSHAKE(WriteUnitHandshake, wr_unit_valid_o, wr_unit_ready_i, wr_unit_o)
  `MW_ASSERT_HANDSHAKE(TrimHandshake, trim_req_valid_o, trim_req_ready_i, trim_req_o)
  `MW_ASSERT(WriteQueueRoom, (dec_write_i || dec_trim_i) |-> !wq_full)
  `MW_ASSERT(DispatchInactive, dispatch |-> !active_q[head_tag])
  `MW_ASSERT(HeadLoadedBeforeRun, (state_q == ScanRun) |-> head_valid_q)
  `MW_ASSERT(
      HeadMatchesRange,
      (state_q == ScanRun) |-> ((head_part_q == part_q[head_tag]) && (head_start_q == start_q[head_tag]) && (head_end_q == end_q[head_tag])))
  for (genvar j = 1; j < GroupSize; j++) begin : g_lane_check
    `MW_ASSERT(LanesStaggered,
               (state_q == ScanRun) |-> (lane_group_q[j] == lane_group_q[0] + GroupWidth'(j)))
  end
  `MW_ASSERT(NoRetireOnDispatch, (dispatch && tag_free_i) |-> (tag_free_tag_i != head_tag))
  `MW_ASSERT(WriteLoadIdle, wr_load |-> !wr_busy_q)
  `MW_ASSERT(NoNewUnitsOnPowerFail, (wr_unit_valid_o && !$past(wr_unit_valid_o)) |-> !$past
                                    (pwr_fail_i))
  `MW_ASSERT(TrimLoadIdle, trim_load |-> !trim_valid_q)
  `MW_ASSERT_KNOWN(WriteValidKnown, wr_unit_valid_o)
  `MW_ASSERT_KNOWN(TrimValidKnown, trim_req_valid_o)

endmodule
