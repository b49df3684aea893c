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

  typedef enum logic [2:0] {
    ScanIdle,
    ScanHead,
    ScanLoad,
    ScanRun,
    ScanWait,
    ScanClear
  } scan_state_e;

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

  // Overlap scan. The head's range is compared with the range of every
  // dispatched command, one context RAM read a cycle, in tag order. Only the
  // head can dispatch, so the set of dispatched commands only shrinks while
  // the head waits, and the scan resumes at the command that blocked it.
  localparam int unsigned CursorWidth = TagWidth + 1;

  logic [NumTags-1:0] active_q;
  scan_state_e state_q;
  logic [CursorWidth-1:0] cursor_q;
  logic [NumTags-1:0] ahead;
  logic next_valid;
  logic [TagWidth-1:0] next_tag;
  logic scan_req;
  logic scan_read;
  logic check_q;
  logic [TagWidth-1:0] check_tag_q;
  logic head_part_q;
  logic [LbaWidth:0] head_start_q;
  logic [LbaWidth:0] head_end_q;
  logic dispatch;
  logic engine_free;
  logic head_read;

  assign ahead = cursor_q[TagWidth] ? '0 :
                 (active_q & ~((NumTags'(1) << cursor_q[TagWidth-1:0]) - NumTags'(1)));

  mw_cmd_pick #(
      .Width(NumTags)
  ) u_next_pick (
      .req_i  (ahead),
      .valid_o(next_valid),
      .index_o(next_tag)
  );

  // Compare the entry read in the previous cycle
  logic [LbaWidth:0] entry_start;
  logic [LbaWidth:0] entry_end;
  logic overlap;

  assign entry_start = (LbaWidth + 1)'(ram_rdata_i.lba);
  assign entry_end = entry_start + (LbaWidth + 1)'(ram_rdata_i.units);
  assign overlap     = check_q && (ram_rdata_i.part == head_part_q) &&
                       (entry_start < head_end_q) && (head_start_q < entry_end);

  assign scan_req = (state_q == ScanRun) && next_valid && !overlap;
  assign scan_read = scan_req && ram_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ScanIdle;
      cursor_q <= '0;
      check_q  <= 1'b0;
    end else begin
      check_q <= scan_read;
      unique case (state_q)
        ScanIdle: begin
          if (!wq_empty) begin
            state_q <= ScanHead;
          end
        end
        ScanHead: begin
          if (head_read) begin
            state_q <= ScanLoad;
          end
        end
        ScanLoad: begin
          state_q  <= ScanRun;
          cursor_q <= '0;
        end
        ScanRun: begin
          if (overlap) begin
            state_q  <= ScanWait;
            cursor_q <= CursorWidth'(check_tag_q);
          end else if (scan_read) begin
            cursor_q <= CursorWidth'(next_tag) + 1'b1;
          end else if (!next_valid) begin
            state_q <= ScanClear;
          end
        end
        ScanWait: begin
          if (!active_q[cursor_q[TagWidth-1:0]]) begin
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

  always_ff @(posedge clk_i) begin
    if (scan_read) begin
      check_tag_q <= next_tag;
    end
  end

  // Load the head's range
  always_ff @(posedge clk_i) begin
    if (state_q == ScanLoad) begin
      head_part_q  <= ram_rdata_i.part;
      head_start_q <= (LbaWidth + 1)'(ram_rdata_i.lba);
      head_end_q   <= (LbaWidth + 1)'(ram_rdata_i.lba) + (LbaWidth + 1)'(ram_rdata_i.units);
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
  assign ram_req_o = dispatch_req || head_req || scan_req;
  assign ram_tag_o = scan_req ? next_tag : head_tag;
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
  assign unused_inputs    = ^{cfg_i, ram_rdata_i, load_part, wq_count};

  assign trim_req_o       = trim_q;
  assign trim_req_valid_o = trim_valid_q;

  `MW_ASSERT_HANDSHAKE(WriteUnitHandshake, wr_unit_valid_o, wr_unit_ready_i, wr_unit_o)
  `MW_ASSERT_HANDSHAKE(TrimHandshake, trim_req_valid_o, trim_req_ready_i, trim_req_o)
  `MW_ASSERT(WriteQueueRoom, (dec_write_i || dec_trim_i) |-> !wq_full)
  `MW_ASSERT(DispatchInactive, dispatch |-> !active_q[head_tag])
  `MW_ASSERT(ScanOnlyActive, scan_read |-> active_q[next_tag])
  `MW_ASSERT(ScanAhead, scan_read |-> (CursorWidth'(next_tag) >= cursor_q))
  `MW_ASSERT(NoCheckAfterPass, (state_q inside {ScanWait, ScanClear}) |-> !check_q)
  `MW_ASSERT(HeadNotActive, (state_q inside {ScanRun, ScanWait, ScanClear}) |-> !active_q[head_tag])
  `MW_ASSERT(NoRetireOnDispatch, (dispatch && tag_free_i) |-> (tag_free_tag_i != head_tag))
  `MW_ASSERT(WriteLoadIdle, wr_load |-> !wr_busy_q)
  `MW_ASSERT(NoNewUnitsOnPowerFail, (wr_unit_valid_o && !$past(wr_unit_valid_o)) |-> !$past
                                    (pwr_fail_i))
  `MW_ASSERT(TrimLoadIdle, trim_load |-> !trim_valid_q)
  `MW_ASSERT_KNOWN(WriteValidKnown, wr_unit_valid_o)
  `MW_ASSERT_KNOWN(TrimValidKnown, trim_req_valid_o)

endmodule
