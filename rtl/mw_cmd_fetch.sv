// Submission ring fetch

module mw_cmd_fetch
  import mw_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  cfg_t                                        cfg_i,
    input  logic                                        state_ready_i,
    input  logic                                        pwr_fail_i,
    input  doorbell_t                                   doorbell_i,
    input  logic      [             1:0][AddrWidth-1:0] lookup_base_i,
    output logic      [RingIdxWidth-1:0]                sq_head_o,

    // Descriptor reads
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    input  axi_r_t  r_i,
    input  logic    r_valid_i,

    // Tags back from the completion ring
    input logic                tag_free_i,
    input logic [TagWidth-1:0] tag_free_tag_i,

    // Context RAM write
    output logic                ram_we_o,
    output logic [TagWidth-1:0] ram_waddr_o,

    // Decode stage
    output logic                         head_valid_o,
    output logic      [AxiDataWidth-1:0] head_o,
    output logic                         ds_valid_o,
    output logic      [    TagWidth-1:0] ds_tag_o,
    output sq_entry_t                    ds_desc_o,
    output logic      [   AddrWidth-1:0] ds_lookup_addr_o
);

  `include "mw_assert.svh"

  localparam int unsigned BurstWidth = RingIdxWidth + 2;
  localparam int unsigned TagCountWidth = TagWidth + 1;
  localparam logic [2:0] AxiSizeFull = 3'd4;
  localparam int unsigned MaxReads = 16;
  localparam int unsigned ReadCountWidth = $clog2(MaxReads + 1);

  logic [RingIdxWidth-1:0] sq_tail_q;
  logic [RingIdxWidth-1:0] sq_head_q;
  logic [RingIdxWidth-1:0] sq_arrived_q;
  logic [TagCountWidth-1:0] inflight_q;
  logic [ReadCountWidth-1:0] reads_q;
  logic [ReadCountWidth-1:0] stale_q;
  logic ar_valid_q;
  axi_ax_t ar_q;
  logic beat_q;
  logic [AxiDataWidth-1:0] beat0_q;

  logic [AddrWidth-1:0] lookup_addr_q;

  logic tag_pop;
  logic [TagWidth-1:0] tag_head;
  logic tag_empty;
  logic tag_full;
  logic [TagCountWidth-1:0] tag_count;

  // Free tags as a bitmap, taken round robin from the tag after the last
  // one taken, so that the tags rotate as they did through a FIFO. The next
  // tag waits in a register, which keeps the pick off the decode paths. It is
  // refilled in the cycle after a take, and takes are at least two cycles
  // apart because each descriptor has two beats.
  logic [NumTags-1:0] tag_free_q;
  logic tag_next_valid_q;
  logic [TagWidth-1:0] tag_next_q;
  logic [TagCountWidth-1:0] tag_count_q;
  logic free_any;
  logic [TagWidth-1:0] free_pick;
  logic [TagWidth-1:0] rr_q;
  logic upper_any;
  logic [TagWidth-1:0] upper_pick;
  logic [TagWidth-1:0] lowest_pick;
  logic refill;

  mw_cmd_pick #(
      .Width(NumTags)
  ) u_upper_pick (
      .req_i  (tag_free_q & ~((NumTags'(1) << rr_q) - NumTags'(1))),
      .valid_o(upper_any),
      .index_o(upper_pick)
  );

  mw_cmd_pick #(
      .Width(NumTags)
  ) u_lowest_pick (
      .req_i  (tag_free_q),
      .valid_o(free_any),
      .index_o(lowest_pick)
  );

  assign free_pick = upper_any ? upper_pick : lowest_pick;
  assign refill    = !tag_next_valid_q && free_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_free_q       <= '1;
      tag_next_valid_q <= 1'b0;
      tag_next_q       <= '0;
      tag_count_q      <= TagCountWidth'(NumTags);
      rr_q             <= '0;
    end else begin
      tag_free_q <= (tag_free_q & ~(refill ? (NumTags'(1) << free_pick) : '0)) |
                    (tag_free_i ? (NumTags'(1) << tag_free_tag_i) : '0);
      if (tag_pop) begin
        tag_next_valid_q <= 1'b0;
      end else if (refill) begin
        tag_next_valid_q <= 1'b1;
        tag_next_q       <= free_pick;
        rr_q             <= free_pick + 1'b1;
      end
      tag_count_q <= tag_count_q + TagCountWidth'(tag_free_i) - TagCountWidth'(tag_pop);
    end
  end

  assign tag_head  = tag_next_q;
  assign tag_empty = !tag_next_valid_q;
  assign tag_full  = (tag_count_q == TagCountWidth'(NumTags));
  assign tag_count = tag_count_q;

  // Burst size: ring entries, ring end, 4 KiB page and tags not yet promised
  logic [RingIdxWidth-1:0] ring_pending;
  logic [BurstWidth-1:0] to_end;
  logic [11:0] ring_low;
  logic [BurstWidth-1:0] to_page;
  logic [BurstWidth-1:0] tags_avail;
  logic [BurstWidth-1:0] burst;
  logic fetch_go;

  assign ring_pending = sq_tail_q - sq_head_q;
  assign to_end       = BurstWidth'(RingEntries) - BurstWidth'(sq_head_q);
  assign ring_low     = cfg_i.sq_base[11:0] + {1'b0, sq_head_q, 5'b0};
  assign to_page      = BurstWidth'(UnitBytes / SqEntryBytes) - BurstWidth'(ring_low[11:5]);
  assign tags_avail   = BurstWidth'(tag_count) - BurstWidth'(inflight_q);

  always_comb begin
    burst = BurstWidth'(ring_pending);
    if (to_end < burst) begin
      burst = to_end;
    end
    if (to_page < burst) begin
      burst = to_page;
    end
    if (tags_avail < burst) begin
      burst = tags_avail;
    end
  end

  assign fetch_go = cfg_i.enable && state_ready_i && !pwr_fail_i && !ar_valid_q && (burst != '0) &&
                    (reads_q != ReadCountWidth'(MaxReads));

  // Count bursts from issue to their last R beat
  logic read_last;

  assign read_last = r_valid_i && r_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + ReadCountWidth'(fetch_go) - ReadCountWidth'(read_last);
    end
  end

  // Ring pointers and read address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_tail_q  <= '0;
      sq_head_q  <= '0;
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else begin
      if (!cfg_i.enable) begin
        sq_tail_q <= '0;
        sq_head_q <= '0;
      end else begin
        if (doorbell_i.sq_tail_set) begin
          sq_tail_q <= doorbell_i.sq_tail;
        end
        if (fetch_go) begin
          sq_head_q <= sq_head_q + RingIdxWidth'(burst);
        end
      end
      if (fetch_go) begin
        ar_valid_q <= 1'b1;
        ar_q.id    <= AxiIdWidth'(0);
        ar_q.addr  <= cfg_i.sq_base + AddrWidth'({sq_head_q, 5'b0});
        ar_q.len   <= 8'({burst, 1'b0} - 1'b1);
        ar_q.size  <= AxiSizeFull;
        ar_q.burst <= AxiBurstIncr;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  // Drop the beats of every burst issued before the block was disabled. Descriptor
  // reads return in order, so those bursts are the first ones to end after it.
  logic discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (!cfg_i.enable) begin
      stale_q <= reads_q - ReadCountWidth'(read_last);
    end else if (read_last && (stale_q != '0)) begin
      stale_q <= stale_q - 1'b1;
    end
  end

  assign discard = !cfg_i.enable || (stale_q != '0);

  // Beat pairing and tag count promised to open bursts
  logic beat1;

  assign beat1   = r_valid_i && beat_q && !discard;
  assign tag_pop = beat1;

  // Report the head only past descriptors that have arrived, so firmware can reuse their slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_arrived_q <= '0;
    end else if (!cfg_i.enable) begin
      sq_arrived_q <= '0;
    end else if (beat1) begin
      sq_arrived_q <= sq_arrived_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q     <= 1'b0;
      inflight_q <= '0;
    end else begin
      if (r_valid_i) begin
        beat_q <= !beat_q;
      end
      if (!cfg_i.enable) begin
        inflight_q <= '0;
      end else begin
        inflight_q <= inflight_q + (fetch_go ? TagCountWidth'(burst) : '0) - TagCountWidth'(beat1);
      end
    end
  end

  // First lookup address, from the first beat
  sq_entry_t head_image;

  assign head_image = sq_entry_t'({{AxiDataWidth{1'b0}}, r_i.data});

  always_ff @(posedge clk_i) begin
    if (r_valid_i && !beat_q) begin
      beat0_q <= r_i.data;
      lookup_addr_q <= lookup_base_i[head_image.part] + AddrWidth'({head_image.lba[LbaWidth-1:0], 2'b0});
    end
  end

  logic unused_inputs;
  assign unused_inputs    = ^{cfg_i, doorbell_i, r_i.resp, head_image};

  assign ram_we_o         = beat1;
  assign ram_waddr_o      = tag_head;

  assign sq_head_o        = sq_arrived_q;
  assign ar_o             = ar_q;
  assign ar_valid_o       = ar_valid_q;
  assign head_valid_o     = r_valid_i && !beat_q;
  assign head_o           = r_i.data;
  assign ds_valid_o       = beat1;
  assign ds_tag_o         = tag_head;
  assign ds_desc_o        = sq_entry_t'({r_i.data, beat0_q});
  assign ds_lookup_addr_o = lookup_addr_q;

  `MW_ASSERT_HANDSHAKE(ArHandshake, ar_valid_o, ar_ready_i, ar_o)
  `MW_ASSERT(TagForEveryDescriptor, beat1 |-> !tag_empty)
  `MW_ASSERT(NoTagOverReturn, tag_free_i |-> !tag_full)
  `MW_ASSERT(
      ReturnedTagNotFree,
      tag_free_i |-> !tag_free_q[tag_free_tag_i] && !(tag_next_valid_q && (tag_next_q == tag_free_tag_i)))
  `MW_ASSERT(FreeTagsCounted, 32'(tag_count_q) == $countones(tag_free_q) + 32'(tag_next_valid_q))
  `MW_ASSERT(PromisedTagsExist, inflight_q <= tag_count)
  `MW_ASSERT(DescriptorReadId, r_valid_i |-> (r_i.id[AxiClientIdWidth-1:0] == '0))
  `MW_ASSERT(DescriptorLastBeat, r_valid_i |-> (!r_i.last || beat_q))
  `MW_ASSERT(BurstInPage, fetch_go |-> ({1'b0, ring_low} + {burst, 5'b0} <= 13'h1000))
  `MW_ASSERT_KNOWN(ArValidKnown, ar_valid_o)
  `MW_ASSERT(ReadsBounded, reads_q <= ReadCountWidth'(MaxReads))
  `MW_ASSERT(LastBeatOfOpenRead, read_last |-> (reads_q != '0))
  `MW_ASSERT(StaleBurstsOpen, stale_q <= reads_q)
  `MW_ASSERT(NoDescriptorWhileDisabled, ram_we_o |-> cfg_i.enable)
  `MW_ASSERT(ArrivedBehindFetch, (sq_head_q - sq_arrived_q) <= RingIdxWidth'(inflight_q))

endmodule
