// Command tag table

module mw_cmd_tags
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Decoded command
    input logic                         dec_valid_i,
    input logic    [      TagWidth-1:0] dec_tag_i,
    input status_e                      dec_status_i,
    input logic                         dec_counted_i,
    input logic                         dec_read_i,
    input logic    [UnitCountWidth-1:0] dec_count_i,

    // Unit events
    input rd_done_t                  rd_done_i,
    input logic                      rd_done_valid_i,
    input unit_done_t                alloc_done_i,
    input logic                      alloc_done_valid_i,
    input upd_done_t                 upd_done_i,
    input logic                      upd_done_valid_i,
    input logic                      zero_done_i,
    input logic       [TagWidth-1:0] zero_done_tag_i,
    input logic                      lost_i,
    input logic       [TagWidth-1:0] lost_tag_i,

    // FLUSH finished
    input logic                flush_done_i,
    input logic [TagWidth-1:0] flush_done_tag_i,

    // Context RAM read
    output logic                    ram_req_o,
    output logic     [TagWidth-1:0] ram_tag_o,
    input  logic                    ram_gnt_i,
    input  cmd_ctx_t                ram_rdata_i,

    // Completion queue
    output logic                   comp_valid_o,
    output logic    [TagWidth-1:0] comp_tag_o,
    output logic    [        15:0] comp_cid_o,
    output status_e                comp_status_o,
    input  logic                   comp_pop_i,

    // Tag returned after its completion was written
    input logic                tag_free_i,
    input logic [TagWidth-1:0] tag_free_tag_i,

    // READs with units still to read
    output logic [NumTags-1:0] rd_busy_o
);

  `include "mw_assert.svh"

  // Register the unit events
  logic ev_rd_q;
  logic [TagWidth-1:0] ev_rd_tag_q;
  logic ev_rd_err_q;
  logic ev_alloc_q;
  logic [TagWidth-1:0] ev_alloc_tag_q;
  logic ev_alloc_full_q;
  logic ev_upd_q;
  logic [TagWidth-1:0] ev_upd_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_rd_q    <= 1'b0;
      ev_alloc_q <= 1'b0;
      ev_upd_q   <= 1'b0;
    end else begin
      ev_rd_q <= rd_done_valid_i && (rd_done_i.src == RdSrcHost);
      ev_alloc_q <= alloc_done_valid_i;
      ev_upd_q   <= upd_done_valid_i &&
                    (((upd_done_i.src == UpdSrcWidth'(UpdSrcAlloc)) && (upd_done_i.op == UpdHost)) ||
                     ((upd_done_i.src == UpdSrcWidth'(UpdSrcCmd)) && (upd_done_i.op == UpdTrim)));
    end
  end

  always_ff @(posedge clk_i) begin
    ev_rd_tag_q     <= rd_done_i.tag[TagWidth-1:0];
    ev_rd_err_q     <= rd_done_i.err;
    ev_alloc_tag_q  <= alloc_done_i.tag;
    ev_alloc_full_q <= (alloc_done_i.status == StNoSpace);
    ev_upd_tag_q    <= upd_done_i.tag[TagWidth-1:0];
  end

  // Per-tag state
  logic [NumTags-1:0] busy_q;
  logic [NumTags-1:0] counted_q;
  logic [NumTags-1:0] finished_q;
  logic [NumTags-1:0] queued_q;
  logic [NumTags-1:0] read_q;
  logic [NumTags-1:0] error_q;

  // The unit counts stay in flops, because five event sources can each
  // count down a different tag in one cycle
  logic [UnitCountWidth-1:0] pending_q[NumTags];

  logic [NumTags-1:0] finish;
  logic [NumTags-1:0] event_hit;
  logic [2:0] amount[NumTags];
  logic [NumTags-1:0] pick_onehot;
  logic pick_valid;
  logic [TagWidth-1:0] pick;

  // Count units down and finish at zero
  always_comb begin
    finish    = '0;
    event_hit = '0;
    for (int t = 0; t < NumTags; t++) begin
      amount[t] = 3'(ev_rd_q && (ev_rd_tag_q == TagWidth'(t))) +
               3'(ev_alloc_q && (ev_alloc_tag_q == TagWidth'(t))) +
               3'(ev_upd_q && (ev_upd_tag_q == TagWidth'(t))) +
               3'(zero_done_i && (zero_done_tag_i == TagWidth'(t))) +
               3'(lost_i && (lost_tag_i == TagWidth'(t)));
      event_hit[t] = (amount[t] != '0);
      if (counted_q[t] && event_hit[t] && (pending_q[t] == UnitCountWidth'(amount[t]))) begin
        finish[t] = 1'b1;
      end
    end
    if (dec_valid_i && !dec_counted_i && (dec_status_i != StSuccess)) begin
      finish[dec_tag_i] = 1'b1;
    end
    if (flush_done_i) begin
      finish[flush_done_tag_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      counted_q  <= '0;
      finished_q <= '0;
      queued_q   <= '0;
      read_q     <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (finish[t]) begin
          counted_q[t]  <= 1'b0;
          finished_q[t] <= 1'b1;
        end else if (pick_valid && pick_onehot[t]) begin
          finished_q[t] <= 1'b0;
        end
      end
      if (pick_valid) begin
        queued_q[pick] <= 1'b1;
      end
      if (dec_valid_i) begin
        busy_q[dec_tag_i]    <= 1'b1;
        counted_q[dec_tag_i] <= dec_counted_i;
        read_q[dec_tag_i]    <= dec_read_i;
      end
      if (tag_free_i) begin
        busy_q[tag_free_tag_i]   <= 1'b0;
        queued_q[tag_free_tag_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTags; t++) begin
      if (event_hit[t]) begin
        pending_q[t] <= pending_q[t] - UnitCountWidth'(amount[t]);
      end
    end
    if (dec_valid_i) begin
      pending_q[dec_tag_i] <= dec_count_i;
    end
  end

  // Record unit errors. Only READs see media errors and only WRITEs run out
  // of space, so one flag per tag is enough.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      if (dec_valid_i) begin
        error_q[dec_tag_i] <= 1'b0;
      end
      if (ev_rd_q && ev_rd_err_q) begin
        error_q[ev_rd_tag_q] <= 1'b1;
      end
      if (lost_i) begin
        error_q[lost_tag_i] <= 1'b1;
      end
      if (ev_alloc_q && ev_alloc_full_q) begin
        error_q[ev_alloc_tag_q] <= 1'b1;
      end
    end
  end

  // Move finished commands into the completion queue, round robin
  logic [TagWidth-1:0] rr_q;
  logic [ NumTags-1:0] upper;
  logic [ NumTags-1:0] upper_ready;

  assign upper       = ~((NumTags'(1) << rr_q) - NumTags'(1));
  assign upper_ready = finished_q & upper;

  logic upper_valid;
  logic [TagWidth-1:0] upper_pick;
  logic [TagWidth-1:0] any_pick;

  mw_cmd_pick #(
      .Width(NumTags)
  ) u_pick_upper (
      .req_i  (upper_ready),
      .valid_o(upper_valid),
      .index_o(upper_pick)
  );

  mw_cmd_pick #(
      .Width(NumTags)
  ) u_pick_any (
      .req_i  (finished_q),
      .valid_o(pick_valid),
      .index_o(any_pick)
  );

  assign pick        = upper_valid ? upper_pick : any_pick;
  assign pick_onehot = pick_valid ? (NumTags'(1) << pick) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (pick_valid) begin
      rr_q <= pick + 1'b1;
    end
  end

  logic comp_empty;
  logic comp_full;
  logic [TagWidth:0] comp_count;
  logic comp_load;
  logic [TagWidth-1:0] comp_next;

  mw_fifo #(
      .Depth(NumTags),
      .Width(TagWidth)
  ) u_comp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pick_valid),
      .data_i (pick),
      .pop_i  (comp_load),
      .data_o (comp_next),
      .empty_o(comp_empty),
      .full_o (comp_full),
      .count_o(comp_count)
  );

  // Fetch the CID and decode status of the next completion from the context RAM
  logic ctx_wait_q;
  logic [TagWidth-1:0] ctx_tag_q;
  logic out_valid_q;
  logic [TagWidth-1:0] out_tag_q;
  logic [15:0] out_cid_q;
  status_e out_status_q;
  status_e ctx_status;

  assign ram_req_o = !comp_empty && !ctx_wait_q && !out_valid_q;
  assign ram_tag_o = comp_next;
  assign comp_load = ram_req_o && ram_gnt_i;

  always_comb begin
    ctx_status = ram_rdata_i.status;
    if (error_q[ctx_tag_q]) begin
      ctx_status = read_q[ctx_tag_q] ? StMediaError : StNoSpace;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_wait_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      ctx_wait_q <= comp_load;
      if (ctx_wait_q) begin
        out_valid_q <= 1'b1;
      end else if (comp_pop_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (comp_load) begin
      ctx_tag_q <= comp_next;
    end
    if (ctx_wait_q) begin
      out_tag_q    <= ctx_tag_q;
      out_cid_q    <= ram_rdata_i.cid;
      out_status_q <= ctx_status;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{rd_done_i, upd_done_i.ok, ram_rdata_i};

  // A counted READ finishes only after its last die read has returned
  assign rd_busy_o     = read_q & counted_q;

  assign comp_valid_o  = out_valid_q;
  assign comp_tag_o    = out_tag_q;
  assign comp_cid_o    = out_cid_q;
  assign comp_status_o = out_status_q;

  `MW_ASSERT(TagAllocatedFree, dec_valid_i |-> !busy_q[dec_tag_i])
  `MW_ASSERT(TagFreedOnce, tag_free_i |-> (busy_q[tag_free_tag_i] && queued_q[tag_free_tag_i]))
  `MW_ASSERT(TagFreedAfterCompletion, tag_free_i |-> !finished_q[tag_free_tag_i])
  `MW_ASSERT(EventsForCountedTags, (event_hit & ~counted_q) == '0)
  `MW_ASSERT(FinishOnlyBusy,
             ((finish & ~busy_q) & ~(dec_valid_i ? (NumTags'(1) << dec_tag_i) : '0)) == '0)
  `MW_ASSERT(FinishOnce, (finish & (finished_q | queued_q)) == '0)
  for (genvar t = 0; t < NumTags; t++) begin : g_tag_checks
    `MW_ASSERT(NoUnitUnderflow, event_hit[t] |-> (UnitCountWidth'(amount[t]) <= pending_q[t]))
  end
  `MW_ASSERT(FlushNotCounted, flush_done_i |-> !counted_q[flush_done_tag_i])
  `MW_ASSERT(CompletionQueueRoom, pick_valid |-> !comp_full)
  `MW_ASSERT(CompletionCount, 32'(comp_count) + 32'(ctx_wait_q) + 32'(out_valid_q) <= $countones
             (queued_q))
  `MW_ASSERT(CompletionPopValid, comp_pop_i |-> out_valid_q)
  `MW_ASSERT(ErrorOnlyAfterDecode,
             (ctx_wait_q && error_q[ctx_tag_q]) |-> (ram_rdata_i.status == StSuccess))

endmodule
