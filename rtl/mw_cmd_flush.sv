// FLUSH barrier

module mw_cmd_flush
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Decoded commands
    input logic                dec_wt_i,
    input logic                dec_flush_i,
    input logic [TagWidth-1:0] dec_tag_i,

    // Tag returned after its completion was written
    input logic                tag_free_i,
    input logic [TagWidth-1:0] tag_free_tag_i,

    // Journal
    output logic                    flush_req_o,
    input  logic [JrnlSeqWidth-1:0] jrnl_head_i,
    input  logic [JrnlSeqWidth-1:0] jrnl_durable_i,

    // FLUSH finished
    output logic                done_o,
    output logic [TagWidth-1:0] done_tag_o
);

  `include "mw_assert.svh"

  // Every FLUSH closes an epoch. WRITE and TRIM carry the epoch they were
  // decoded in, so a FLUSH waits only on its own epoch because earlier
  // epochs drained before the previous FLUSH passed.
  localparam int unsigned EpochWidth = TagWidth + 1;
  localparam int unsigned DurableDepth = 8;
  localparam int unsigned DurableWidth = TagWidth + JrnlSeqWidth;

  logic [EpochWidth-1:0] epoch_q;
  logic [NumTags-1:0] open_q;

  // Tag epochs stay in flops, because the barrier compares all of them with
  // the head's epoch in one cycle
  logic [EpochWidth-1:0] tag_epoch_q[NumTags];

  // A WRITE or TRIM stays open until its completion entry is written, so
  // the FLUSH entry never lands ahead of an earlier command's entry.
  logic [NumTags-1:0] retire;

  assign retire = tag_free_i ? (NumTags'(1) << tag_free_tag_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      open_q  <= '0;
    end else begin
      if (dec_flush_i) begin
        epoch_q <= epoch_q + 1'b1;
      end
      open_q <= (open_q & ~retire) | (dec_wt_i ? (NumTags'(1) << dec_tag_i) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_wt_i) begin
      tag_epoch_q[dec_tag_i] <= epoch_q;
    end
  end

  // Waiting FLUSH commands. Their epochs follow each other, so the head's
  // epoch is counted rather than stored.
  logic fq_pop;
  logic fq_empty;
  logic fq_full;
  logic [TagWidth-1:0] fq_head;
  logic [TagWidth:0] fq_count;
  logic [EpochWidth-1:0] head_epoch_q;

  mw_fifo #(
      .Depth(NumTags),
      .Width(TagWidth)
  ) u_flush_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dec_flush_i),
      .data_i (dec_tag_i),
      .pop_i  (fq_pop),
      .data_o (fq_head),
      .empty_o(fq_empty),
      .full_o (fq_full),
      .count_o(fq_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_epoch_q <= '0;
    end else if (fq_pop) begin
      head_epoch_q <= head_epoch_q + 1'b1;
    end
  end

  // Barrier check for the head, registered
  logic [NumTags-1:0] epoch_match;
  logic clear_q;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      epoch_match[t] = open_q[t] && (tag_epoch_q[t] == head_epoch_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= !fq_empty && !fq_pop && (epoch_match == '0);
    end
  end

  // Ask for a journal flush and take the head sequence of that cycle
  logic dq_push;
  logic dq_pop;
  logic dq_empty;
  logic dq_full;
  logic [DurableWidth-1:0] dq_head;
  logic [$clog2(DurableDepth + 1)-1:0] dq_count;
  logic flush_q;
  logic [TagWidth-1:0] flush_tag_q;

  assign fq_pop  = clear_q && !fq_empty && !dq_full && !flush_q;
  assign dq_push = flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= fq_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fq_pop) begin
      flush_tag_q <= fq_head;
    end
  end

  mw_fifo #(
      .Depth(DurableDepth),
      .Width(DurableWidth)
  ) u_durable_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dq_push),
      .data_i ({flush_tag_q, jrnl_head_i}),
      .pop_i  (dq_pop),
      .data_o (dq_head),
      .empty_o(dq_empty),
      .full_o (dq_full),
      .count_o(dq_count)
  );

  // Finish once the durable pointer has reached the sequence
  logic done_q;
  logic [TagWidth-1:0] done_tag_q;

  assign dq_pop = !dq_empty && seq_reached(jrnl_durable_i, dq_head[JrnlSeqWidth-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= dq_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    done_tag_q <= dq_head[DurableWidth-1-:TagWidth];
  end

  logic unused_counts;
  assign unused_counts = ^{fq_count, dq_count};

  assign flush_req_o   = flush_q;
  assign done_o        = done_q;
  assign done_tag_o    = done_tag_q;

  `MW_ASSERT(FlushQueueRoom, dec_flush_i |-> !fq_full)
  `MW_ASSERT(DurableQueueRoom, dq_push |-> !dq_full)
  `MW_ASSERT_PAST(FlushPulse, $past(flush_req_o) |-> !flush_req_o)
  `MW_ASSERT(BarrierHolds, fq_pop |-> (epoch_match == '0))
  `MW_ASSERT(OneDecodeKind, !(dec_wt_i && dec_flush_i))
  `MW_ASSERT(HeadEpochBehind, (epoch_q - head_epoch_q) == EpochWidth'(fq_count))

endmodule
