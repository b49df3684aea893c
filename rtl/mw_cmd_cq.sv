// Completion ring and zero fill writes

module mw_cmd_cq
  import mw_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cfg_t                         cfg_i,
    input  doorbell_t                    doorbell_i,
    input  logic      [RingIdxWidth-1:0] sq_head_i,
    output logic      [RingIdxWidth-1:0] cq_tail_o,
    output logic                         cq_event_o,

    // Finished commands
    input  logic                   comp_valid_i,
    input  logic    [TagWidth-1:0] comp_tag_i,
    input  logic    [        15:0] comp_cid_i,
    input  status_e                comp_status_i,
    output logic                   comp_pop_o,

    // Zero fill units
    input  logic                  zero_valid_i,
    input  logic [  TagWidth-1:0] zero_tag_i,
    input  logic [AddrWidth-13:0] zero_unit_i,
    output logic                  zero_pop_o,

    // AXI write channels
    output axi_ax_t aw_o,
    output logic    aw_valid_o,
    input  logic    aw_ready_i,
    output axi_w_t  w_o,
    output logic    w_valid_o,
    input  logic    w_ready_i,
    input  axi_b_t  b_i,
    input  logic    b_valid_i,

    // Write responses
    output logic                tag_free_o,
    output logic [TagWidth-1:0] tag_free_tag_o,
    output logic                zero_done_o,
    output logic [TagWidth-1:0] zero_done_tag_o
);

  `include "mw_assert.svh"

  localparam logic [AxiClientIdWidth-1:0] IdCompletion = 2'd1;
  localparam logic [AxiClientIdWidth-1:0] IdZeroFill = 2'd2;
  localparam int unsigned MaxWrites = 16;
  localparam int unsigned RespDepth = MaxWrites / 2;
  localparam int unsigned RespCountWidth = $clog2(RespDepth + 1);
  localparam logic [7:0] ZeroFillLen = 8'(UnitBytes / AxiStrbWidth - 1);
  localparam logic [2:0] AxiSizeFull = 3'd4;

  typedef enum logic [1:0] {
    WrIdle,
    WrAddr,
    WrData
  } wr_state_e;

  // Ring pointers
  logic [RingIdxWidth-1:0] issue_q;
  logic [RingIdxWidth-1:0] written_q;
  logic [RingIdxWidth-1:0] cq_head_q;
  logic phase_q;

  // Outstanding write responses, one queue per ID. A write enters its queue
  // before the AW handshake, so the two queues cap the client at 16 writes.
  logic cb_push;
  logic cb_pop;
  logic cb_empty;
  logic cb_full;
  logic [TagWidth-1:0] cb_head;
  logic [RespCountWidth-1:0] cb_count;
  logic zb_push;
  logic zb_pop;
  logic zb_empty;
  logic zb_full;
  logic [TagWidth-1:0] zb_head;
  logic [RespCountWidth-1:0] zb_count;

  mw_fifo #(
      .Depth(RespDepth),
      .Width(TagWidth)
  ) u_completion_resp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cb_push),
      .data_i (comp_tag_i),
      .pop_i  (cb_pop),
      .data_o (cb_head),
      .empty_o(cb_empty),
      .full_o (cb_full),
      .count_o(cb_count)
  );

  mw_fifo #(
      .Depth(RespDepth),
      .Width(TagWidth)
  ) u_zero_resp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (zb_push),
      .data_i (zero_tag_i),
      .pop_i  (zb_pop),
      .data_o (zb_head),
      .empty_o(zb_empty),
      .full_o (zb_full),
      .count_o(zb_count)
  );

  // Pick the next write, completions first
  wr_state_e state_q;
  axi_ax_t aw_q;
  logic [AxiDataWidth-1:0] data_q;
  logic [7:0] beats_q;
  logic cq_room;
  logic take_cq;
  logic take_zero;
  cq_entry_t entry;

  assign cq_room   = ((issue_q + 1'b1) != cq_head_q);
  assign take_cq   = (state_q == WrIdle) && cfg_i.enable && comp_valid_i && cq_room && !cb_full;
  assign take_zero = (state_q == WrIdle) && !take_cq && zero_valid_i && !zb_full;

  assign comp_pop_o = take_cq;
  assign zero_pop_o = take_zero;
  assign cb_push    = take_cq;
  assign zb_push    = take_zero;

  always_comb begin
    entry         = '0;
    entry.cid     = comp_cid_i;
    entry.status  = comp_status_i;
    entry.sq_head = sq_head_i;
    entry.phase   = phase_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WrIdle;
    end else begin
      unique case (state_q)
        WrIdle: begin
          if (take_cq || take_zero) begin
            state_q <= WrAddr;
          end
        end
        WrAddr: begin
          if (aw_ready_i) begin
            state_q <= WrData;
          end
        end
        WrData: begin
          if (w_ready_i && (beats_q == '0)) begin
            state_q <= WrIdle;
          end
        end
        default: state_q <= WrIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_cq) begin
      aw_q.id    <= AxiIdWidth'(IdCompletion);
      aw_q.addr  <= cfg_i.cq_base + AddrWidth'({issue_q, 4'h0});
      aw_q.len   <= 8'd0;
      aw_q.size  <= AxiSizeFull;
      aw_q.burst <= AxiBurstIncr;
      data_q     <= entry;
      beats_q    <= 8'd0;
    end else if (take_zero) begin
      aw_q.id    <= AxiIdWidth'(IdZeroFill);
      aw_q.addr  <= {zero_unit_i, 12'h000};
      aw_q.len   <= ZeroFillLen;
      aw_q.size  <= AxiSizeFull;
      aw_q.burst <= AxiBurstIncr;
      data_q     <= '0;
      beats_q    <= ZeroFillLen;
    end else if ((state_q == WrData) && w_ready_i) begin
      beats_q <= beats_q - 1'b1;
    end
  end

  assign aw_o       = aw_q;
  assign aw_valid_o = (state_q == WrAddr);
  assign w_valid_o  = (state_q == WrData);
  assign w_o.data   = data_q;
  assign w_o.strb   = '1;
  assign w_o.last   = (beats_q == '0);

  // Ring state restarts with every enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q   <= '0;
      written_q <= '0;
      cq_head_q <= '0;
      phase_q   <= 1'b1;
    end else if (!cfg_i.enable) begin
      issue_q   <= '0;
      written_q <= '0;
      cq_head_q <= '0;
      phase_q   <= 1'b1;
    end else begin
      if (doorbell_i.cq_head_set) begin
        cq_head_q <= doorbell_i.cq_head;
      end
      if (take_cq) begin
        issue_q <= issue_q + 1'b1;
        if (issue_q == RingIdxWidth'(RingEntries - 1)) begin
          phase_q <= !phase_q;
        end
      end
      if (cb_pop) begin
        written_q <= written_q + 1'b1;
      end
    end
  end

  // Write responses free the tag or count the zero unit
  logic [AxiClientIdWidth-1:0] b_id;
  logic tag_free_q;
  logic [TagWidth-1:0] tag_free_tag_q;
  logic zero_done_q;
  logic [TagWidth-1:0] zero_done_tag_q;

  assign b_id   = b_i.id[AxiClientIdWidth-1:0];
  assign cb_pop = b_valid_i && (b_id == IdCompletion);
  assign zb_pop = b_valid_i && (b_id == IdZeroFill);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_free_q  <= 1'b0;
      zero_done_q <= 1'b0;
    end else begin
      tag_free_q  <= cb_pop;
      zero_done_q <= zb_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_free_tag_q  <= cb_head;
    zero_done_tag_q <= zb_head;
  end

  logic unused_inputs;
  assign unused_inputs   = ^{cfg_i, doorbell_i, b_i.resp, cb_count, zb_count};

  assign tag_free_o      = tag_free_q;
  assign tag_free_tag_o  = tag_free_tag_q;
  assign zero_done_o     = zero_done_q;
  assign zero_done_tag_o = zero_done_tag_q;
  assign cq_event_o      = tag_free_q;
  assign cq_tail_o       = written_q;

  `MW_ASSERT_HANDSHAKE(AwHandshake, aw_valid_o, aw_ready_i, aw_o)
  `MW_ASSERT_HANDSHAKE(WHandshake, w_valid_o, w_ready_i, w_o)
  `MW_ASSERT(CompletionResponseExpected, cb_pop |-> !cb_empty)
  `MW_ASSERT(ZeroResponseExpected, zb_pop |-> !zb_empty)
  `MW_ASSERT(KnownResponseId, b_valid_i |-> ((b_id == IdCompletion) || (b_id == IdZeroFill)))
  `MW_ASSERT(WritesBounded, (32'(cb_count) + 32'(zb_count)) <= MaxWrites)
  `MW_ASSERT(RingNeverOverrun, take_cq |-> cq_room)
  `MW_ASSERT_KNOWN(AwValidKnown, aw_valid_o)
  `MW_ASSERT_KNOWN(WValidKnown, w_valid_o)

endmodule
