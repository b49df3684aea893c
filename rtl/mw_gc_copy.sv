// GC copy pipeline

module mw_gc_copy
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the geometry, bases and partition map ranges are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Bitmap pass over one victim
    input  logic [GcVictimWidth-1:0] pass_ctx_i,
    input  logic [      SbWidth-1:0] pass_sb_i,
    input  logic                     pass_valid_i,
    output logic                     pass_ready_o,
    output logic                     pass_done_o,
    output logic [GcVictimWidth-1:0] pass_done_ctx_o,
    input  logic [ NumGcVictims-1:0] ctx_part_i,

    // Units of each victim still in the pipeline, and those not yet handed to the allocator
    output logic [NumGcVictims-1:0][GcBufCountWidth-1:0] outstanding_o,
    output logic [NumGcVictims-1:0][GcBufCountWidth-1:0] upstream_o,
    // Units of each victim that ended, split by whether the OOB could not be rebuilt
    output logic [NumGcVictims-1:0]                      unit_handed_o,
    output logic [NumGcVictims-1:0]                      unit_moved_o,
    output logic [NumGcVictims-1:0]                      unit_stuck_o,

    // Map cache client
    output mapc_req_t mapc_req_o,
    output logic      mapc_valid_o,
    input  logic      mapc_ready_i,
    // The CAS outcome bit means nothing for the reads that GC issues
    /* verilator lint_off UNUSEDSIGNAL */
    input  mapc_rsp_t mapc_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      mapc_rsp_valid_i,

    // Source reads
    output rd_req_t  rd_req_o,
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    // The completion's DMA address is for the rebuild path; the buffer comes from the tag
    input  rd_done_t rd_done_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     rd_done_valid_i,

    // Uncorrectable source units, held until the LOST commit ends
    output gc_lost_t                  lost_o,
    output logic                      lost_valid_o,
    input  logic                      lost_ready_i,
    input  logic                      lost_done_valid_i,
    input  logic     [GcBufWidth-1:0] lost_done_buf_i,
    input  logic                      lost_done_stuck_i,
    output logic                      rebuild_valid_o,
    output logic                      rebuild_err_o,
    output oob_t                      rebuild_oob_o,

    // Relocations to the allocator
    output gc_unit_t      gc_unit_o,
    output logic          gc_unit_valid_o,
    input  logic          gc_unit_ready_i,
    input  gc_unit_done_t gc_done_i,
    input  logic          gc_done_valid_i,

    output logic relocated_o,
    output logic cas_failed_o
);

  `include "mw_assert.svh"

  localparam int unsigned WordSlots = 16;
  localparam int unsigned WordSlotWidth = 4;
  localparam int unsigned CheckSlots = 16;
  localparam int unsigned CheckSlotWidth = 4;
  localparam int unsigned MaxOpenReads = 32;
  localparam int unsigned OpenReadWidth = 6;
  localparam int unsigned QueuePtrWidth = 5;
  localparam int unsigned SlotCountWidth = 5;
  localparam int unsigned BitIdxWidth = 5;

  typedef struct packed {
    logic [PageWidth-1:0] page;
    logic [ChWidth-1:0]   ch;
    logic [31:0]          word;
  } word_t;

  typedef struct packed {
    logic [GcBufWidth-1:0]    buf_id;
    logic [GcVictimWidth-1:0] ctx;
    logic                     part;
    ppa_t                     ppa;
    logic [MapIdxWidth-1:0]   map_idx;
  } check_t;

  // Entry of the check and lost queues
  typedef struct packed {
    logic [GcBufWidth-1:0]    buf_id;
    logic [GcVictimWidth-1:0] ctx;
    logic                     part;
    ppa_t                     ppa;
    logic [MapIdxWidth-1:0]   map_idx;
  } queued_t;

  function automatic logic [AddrWidth-1:0] buf_addr(input logic [AddrWidth-1:0] scratch_base,
                                                    input logic [GcBufWidth-1:0] buf_id);
    return scratch_base + ScratchGcOffset + AddrWidth'({buf_id, 12'h000});
  endfunction

  // Register the DRAM bases, which keeps the configuration off the request paths
  logic [AddrWidth-1:0] map_base_q;
  logic [AddrWidth-1:0] bitmap_base_q;
  logic [AddrWidth-1:0] scratch_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_base_q     <= '0;
      bitmap_base_q  <= '0;
      scratch_base_q <= '0;
    end else begin
      map_base_q     <= cfg_i.map_base;
      bitmap_base_q  <= cfg_i.bitmap_base;
      scratch_base_q <= cfg_i.scratch_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffers and per-victim counts
  // ---------------------------------------------------------------------------

  logic [NumGcBuffers-1:0] buf_free_q;
  logic                    buf_any;
  logic [  GcBufWidth-1:0] buf_pick;
  logic                    buf_take;

  logic                    drop_check;
  logic [  GcBufWidth-1:0] drop_check_buf;
  logic                    done_take;

  // Pick the lowest free buffer
  always_comb begin
    buf_any  = 1'b0;
    buf_pick = '0;
    for (int b = NumGcBuffers - 1; b >= 0; b--) begin
      if (buf_free_q[b]) begin
        buf_any  = 1'b1;
        buf_pick = GcBufWidth'(b);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap pass
  // ---------------------------------------------------------------------------

  logic                                     pass_active_q;
  logic [ GcVictimWidth-1:0]                pass_ctx_q;
  logic [       SbWidth-1:0]                pass_sb_q;
  logic [     PageWidth-1:0]                page_q;
  logic [       ChWidth-1:0]                ch_q;
  logic                                     issue_done_q;
  logic [     WordSlots-1:0]                word_busy_q;
  logic [     WordSlots-1:0][PageWidth-1:0] word_page_q;
  logic [     WordSlots-1:0][  ChWidth-1:0] word_ch_q;
  logic [ WordSlotWidth-1:0]                word_pick;
  logic                                     word_slot_any;
  logic [SlotCountWidth-1:0]                words_open;

  always_comb begin
    word_slot_any = 1'b0;
    word_pick     = '0;
    for (int s = WordSlots - 1; s >= 0; s--) begin
      if (!word_busy_q[s]) begin
        word_slot_any = 1'b1;
        word_pick     = WordSlotWidth'(s);
      end
    end
  end

  // Word FIFO, with room kept for every word read in flight
  logic                       unused_word_full;
  word_t                      wfifo_in;
  logic                       wfifo_push;
  logic                       wfifo_pop;
  word_t                      wfifo_head;
  logic                       wfifo_empty;
  logic  [SlotCountWidth-1:0] wfifo_count;

  mw_fifo #(
      .T    (word_t),
      .Depth(WordSlots)
  ) u_word_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wfifo_push),
      .data_i (wfifo_in),
      .pop_i  (wfifo_pop),
      .data_o (wfifo_head),
      .empty_o(wfifo_empty),
      .full_o (unused_word_full),
      .count_o(wfifo_count)
  );

  always_comb begin
    words_open = '0;
    for (int s = 0; s < WordSlots; s++) begin
      words_open = words_open + SlotCountWidth'(word_busy_q[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Map cache request register: map checks go ahead of bitmap reads
  // ---------------------------------------------------------------------------

  logic                         check_arrive_q;
  queued_t                      queue_rdata;
  logic                         chead_valid_q;
  check_t                       chead_q;
  logic    [    CheckSlots-1:0] check_busy_q;
  // Flops, because a slot is read at the map response and at the hand-off in one cycle
  check_t  [    CheckSlots-1:0] check_q;
  logic    [CheckSlotWidth-1:0] check_pick;
  logic                         check_slot_any;
  logic                         mapc_load;
  logic                         load_check;
  logic                         load_word;

  always_comb begin
    check_slot_any = 1'b0;
    check_pick     = '0;
    for (int s = CheckSlots - 1; s >= 0; s--) begin
      if (!check_busy_q[s]) begin
        check_slot_any = 1'b1;
        check_pick     = CheckSlotWidth'(s);
      end
    end
  end

  // A slot stays busy from the map read until its unit goes to the allocator
  assign mapc_load = !mapc_valid_o || mapc_ready_i;
  assign load_check = mapc_load && chead_valid_q && check_slot_any;
  assign load_word = mapc_load && !load_check && pass_active_q && !issue_done_q &&
                     word_slot_any &&
                     ({1'b0, words_open} + {1'b0, wfifo_count} <
                      (SlotCountWidth + 1)'(WordSlots));
  // Load the head of the check queue from the queue RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chead_valid_q <= 1'b0;
      chead_q       <= '0;
    end else if (check_arrive_q) begin
      chead_valid_q   <= 1'b1;
      chead_q.buf_id  <= queue_rdata.buf_id;
      chead_q.ctx     <= queue_rdata.ctx;
      chead_q.part    <= queue_rdata.part;
      chead_q.ppa     <= queue_rdata.ppa;
      chead_q.map_idx <= queue_rdata.map_idx;
    end else if (load_check) begin
      chead_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mapc_valid_o <= 1'b0;
      mapc_req_o   <= '0;
    end else if (mapc_load) begin
      mapc_valid_o <= load_check || load_word;
      if (load_check) begin
        mapc_req_o.op       <= MapcRead;
        mapc_req_o.id       <= {1'b1, (MapcIdWidth - 1 - CheckSlotWidth)'(0), check_pick};
        mapc_req_o.addr     <= map_base_q + AddrWidth'({chead_q.map_idx, 2'b00});
        mapc_req_o.wdata    <= '0;
        mapc_req_o.expected <= '0;
      end else if (load_word) begin
        mapc_req_o.op       <= MapcRead;
        mapc_req_o.id       <= {1'b0, (MapcIdWidth - 1 - WordSlotWidth)'(0), word_pick};
        mapc_req_o.addr     <= bitmap_base_q + AddrWidth'({pass_sb_q, page_q, ch_q, 2'b00});
        mapc_req_o.wdata    <= '0;
        mapc_req_o.expected <= '0;
      end
    end
  end

  // Walk the rows and the channels of the row
  logic last_word;

  assign last_word = (ch_q == ChWidth'(cfg_i.channels - 1'b1)) &&
                     (page_q == PageWidth'(cfg_i.pages - 1'b1));
  assign pass_ready_o = !pass_active_q;

  // ---------------------------------------------------------------------------
  // Bitmap responses
  // ---------------------------------------------------------------------------

  logic                      rsp_word;
  logic                      rsp_check;
  logic [ WordSlotWidth-1:0] rsp_word_slot;
  logic [CheckSlotWidth-1:0] rsp_check_slot;
  logic [              31:0] exist_mask;

  assign rsp_word = mapc_rsp_valid_i && !mapc_rsp_i.id[MapcIdWidth-1];
  assign rsp_check = mapc_rsp_valid_i && mapc_rsp_i.id[MapcIdWidth-1];
  assign rsp_word_slot = mapc_rsp_i.id[WordSlotWidth-1:0];
  assign rsp_check_slot = mapc_rsp_i.id[CheckSlotWidth-1:0];

  // Keep bits of members that exist: bit {die, plane, unit}
  for (genvar b = 0; b < 32; b++) begin : g_exist
    localparam logic [BitIdxWidth-1:0] Bit = BitIdxWidth'(b);
    assign exist_mask[b] = ({1'b0, Bit[4:3]} < cfg_i.dies_per_ch) && ({1'b0, Bit[2]} < cfg_i.planes);
  end

  assign wfifo_in.page = word_page_q[rsp_word_slot];
  assign wfifo_in.ch = word_ch_q[rsp_word_slot];
  assign wfifo_in.word = mapc_rsp_i.rdata & exist_mask;
  assign wfifo_push = rsp_word && (wfifo_in.word != '0);

  // ---------------------------------------------------------------------------
  // Bit extraction and source reads
  // ---------------------------------------------------------------------------

  logic                      cur_valid_q;
  word_t                     cur_q;
  logic  [  BitIdxWidth-1:0] cur_bit;
  logic  [OpenReadWidth-1:0] reads_open_q;
  logic                      emit;
  logic                      read_leave;
  ppa_t                      emit_ppa;

  always_comb begin
    cur_bit = '0;
    for (int b = 31; b >= 0; b--) begin
      if (cur_q.word[b]) begin
        cur_bit = BitIdxWidth'(b);
      end
    end
  end

  assign wfifo_pop = !cur_valid_q && !wfifo_empty;
  assign emit = cur_valid_q && buf_any && (reads_open_q < OpenReadWidth'(MaxOpenReads)) &&
                (!rd_req_valid_o || rd_req_ready_i);
  assign buf_take = emit;

  assign emit_ppa.block = pass_sb_q;
  assign emit_ppa.page = cur_q.page;
  assign emit_ppa.ch = cur_q.ch;
  assign emit_ppa.die = cur_bit[4:3];
  assign emit_ppa.plane = cur_bit[2];
  assign emit_ppa.unit = cur_bit[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q    <= 1'b0;
      cur_q          <= '0;
      rd_req_valid_o <= 1'b0;
      rd_req_o       <= '0;
    end else begin
      if (wfifo_pop) begin
        cur_valid_q <= 1'b1;
        cur_q       <= wfifo_head;
      end else if (emit) begin
        cur_q.word[cur_bit] <= 1'b0;
        if ((cur_q.word & ~(32'd1 << cur_bit)) == '0) begin
          cur_valid_q <= 1'b0;
        end
      end

      if (emit) begin
        rd_req_valid_o    <= 1'b1;
        rd_req_o.src      <= RdSrcGc;
        rd_req_o.tag      <= buf_pick;
        rd_req_o.ppa      <= emit_ppa;
        rd_req_o.addr     <= buf_addr(scratch_base_q, buf_pick);
        rd_req_o.oob_only <= 1'b0;
      end else if (rd_req_ready_i) begin
        rd_req_valid_o <= 1'b0;
      end
    end
  end

  // Pass sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q   <= 1'b0;
      pass_ctx_q      <= '0;
      pass_sb_q       <= '0;
      page_q          <= '0;
      ch_q            <= '0;
      issue_done_q    <= 1'b0;
      pass_done_o     <= 1'b0;
      pass_done_ctx_o <= '0;
      word_busy_q     <= '0;
      word_page_q     <= '0;
      word_ch_q       <= '0;
    end else begin
      pass_done_o <= 1'b0;
      if (pass_valid_i && pass_ready_o) begin
        pass_active_q <= 1'b1;
        pass_ctx_q    <= pass_ctx_i;
        pass_sb_q     <= pass_sb_i;
        page_q        <= '0;
        ch_q          <= '0;
        issue_done_q  <= 1'b0;
      end else if (pass_active_q && issue_done_q && (word_busy_q == '0) && wfifo_empty &&
                   !cur_valid_q) begin
        pass_active_q   <= 1'b0;
        pass_done_o     <= 1'b1;
        pass_done_ctx_o <= pass_ctx_q;
      end

      if (load_word) begin
        word_page_q[word_pick] <= page_q;
        word_ch_q[word_pick]   <= ch_q;
        if (last_word) begin
          issue_done_q <= 1'b1;
        end else if (ch_q == ChWidth'(cfg_i.channels - 1'b1)) begin
          ch_q   <= '0;
          page_q <= page_q + 1'b1;
        end else begin
          ch_q <= ch_q + 1'b1;
        end
      end

      for (int s = 0; s < WordSlots; s++) begin
        if (load_word && (word_pick == WordSlotWidth'(s))) begin
          word_busy_q[s] <= 1'b1;
        end else if (rsp_word && (rsp_word_slot == WordSlotWidth'(s))) begin
          word_busy_q[s] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read completions
  // ---------------------------------------------------------------------------

  // Source of each buffer, 32 bits to fit one macro slice
  typedef struct packed {
    logic [GcVictimWidth-1:0] ctx;
    ppa_t                     ppa;
  } source_t;

  logic                                      gc_read;
  logic                                      r0_valid_q;
  logic    [GcBufWidth-1:0]                  r0_buf_q;
  logic                                      r0_err_q;
  oob_t                                      r0_oob_q;
  ppa_t                                      r0_read_ppa_q;
  source_t                                   emit_source;
  source_t                                   r1_source_entry;
  logic                                      r1_valid_q;
  logic    [GcBufWidth-1:0]                  r1_buf_q;
  logic                                      r1_err_q;
  oob_t                                      r1_oob_q;
  ppa_t                                      r1_read_ppa_q;
  logic                                      r1_in_range;
  logic                                      r1_part;
  logic                                      r2_valid_q;
  logic                                      r2_source_q;
  logic                                      r2_in_range_q;
  logic    [GcBufWidth-1:0]                  r2_buf_q;
  logic                                      r2_err_q;
  oob_t                                      r2_oob_q;
  source_t                                   r2_entry_q;
  logic                                      r2_part_q;
  logic                                      r2_data_kind;
  logic                                      r2_check;
  logic                                      r2_lost;

  // Partition map ranges, registered to keep the configuration off the check path
  logic    [           1:0][MapIdxWidth-1:0] range_base_q;
  logic    [           1:0][  MapIdxWidth:0] range_end_q;
  logic    [           1:0][  MapIdxWidth:0] range_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_base_q  <= '0;
      range_end_q   <= '0;
      range_count_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        range_base_q[p]  <= cfg_i.part[p].map_base;
        range_count_q[p] <= (MapIdxWidth + 1)'(cfg_i.part[p].capacity);
        // The end settles two cycles after an enable, long before GC can run
        range_end_q[p]   <= {1'b0, range_base_q[p]} + range_count_q[p];
      end
    end
  end

  // Register the completion ahead of the source RAM
  assign gc_read = rd_done_valid_i && (rd_done_i.src == RdSrcGc);

  // The completion stages load their data every cycle, qualified by the valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q    <= 1'b0;
      r0_buf_q      <= '0;
      r0_err_q      <= 1'b0;
      r0_oob_q      <= '0;
      r0_read_ppa_q <= '0;
    end else begin
      r0_valid_q    <= gc_read;
      r0_buf_q      <= rd_done_i.tag[GcBufWidth-1:0];
      r0_err_q      <= rd_done_i.err;
      r0_oob_q      <= rd_done_i.oob;
      r0_read_ppa_q <= rd_done_i.ppa;
    end
  end

  // Keep the source PPA, victim and partition of every buffer
  assign emit_source.ctx = pass_ctx_q;
  assign emit_source.ppa = emit_ppa;

  mw_ram_1r1w #(
      .Depth(NumGcBuffers),
      .Width($bits(source_t))
  ) u_source (
      .clk_i  (clk_i),
      .we_i   (emit),
      .waddr_i(buf_pick),
      .wdata_i(emit_source),
      .re_i   (r0_valid_q),
      .raddr_i(r0_buf_q),
      .rdata_o(r1_source_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q    <= 1'b0;
      r1_buf_q      <= '0;
      r1_err_q      <= 1'b0;
      r1_oob_q      <= '0;
      r1_read_ppa_q <= '0;
    end else begin
      r1_valid_q    <= r0_valid_q;
      r1_buf_q      <= r0_buf_q;
      r1_err_q      <= r0_err_q;
      r1_oob_q      <= r0_oob_q;
      r1_read_ppa_q <= r0_read_ppa_q;
    end
  end

  // Trust the OOB only for a data unit whose map index lies in the partition. Both
  // partitions are compared and the source RAM's context picks the result, which keeps
  // the RAM read out of the comparators.
  logic [1:0] r1_in_part;

  for (genvar p = 0; p < 2; p++) begin : g_in_part
    assign r1_in_part[p] = ({1'b0, r1_oob_q.word[MapIdxWidth-1:0]} >= {1'b0, range_base_q[p]}) &&
                           ({1'b0, r1_oob_q.word[MapIdxWidth-1:0]} < range_end_q[p]);
  end

  assign r1_part = ctx_part_i[r1_source_entry.ctx];
  assign r1_in_range = r1_in_part[r1_part] && (r1_oob_q.word[31:MapIdxWidth] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q    <= 1'b0;
      r2_source_q   <= 1'b0;
      r2_in_range_q <= 1'b0;
      r2_buf_q      <= '0;
      r2_err_q      <= 1'b0;
      r2_oob_q      <= '0;
      r2_entry_q    <= '0;
      r2_part_q     <= 1'b0;
    end else begin
      r2_valid_q    <= r1_valid_q;
      r2_source_q   <= (r1_read_ppa_q == r1_source_entry.ppa);
      r2_in_range_q <= r1_in_range;
      r2_buf_q      <= r1_buf_q;
      r2_err_q      <= r1_err_q;
      r2_oob_q      <= r1_oob_q;
      r2_entry_q    <= r1_source_entry;
      r2_part_q     <= r1_part;
    end
  end

  // A read of another member under the same tag belongs to an OOB rebuild
  assign rebuild_valid_o = r2_valid_q && !r2_source_q;
  assign rebuild_err_o = r2_err_q;
  assign rebuild_oob_o = r2_oob_q;

  assign r2_data_kind = (r2_oob_q.kind == OobHost) || (r2_oob_q.kind == OobGc);
  assign r2_check = r2_valid_q && r2_source_q && !r2_err_q && r2_data_kind && r2_in_range_q;
  assign r2_lost = r2_valid_q && r2_source_q && !r2_check;

  // ---------------------------------------------------------------------------
  // Check and lost queues
  // ---------------------------------------------------------------------------

  // Both queues share one RAM, checks in the lower half, and neither can overflow
  // because every entry holds an open read. An entry is read no earlier than the
  // cycle after its write, since the macro returns undefined data for a word
  // being written.
  logic    [QueuePtrWidth-1:0] check_wr_q;
  logic    [QueuePtrWidth-1:0] check_rd_q;
  logic    [  QueuePtrWidth:0] check_count_q;
  logic    [QueuePtrWidth-1:0] lost_wr_q;
  logic    [QueuePtrWidth-1:0] lost_rd_q;
  logic    [  QueuePtrWidth:0] lost_count_q;
  logic                        lost_arrive_q;
  logic                        check_fetch;
  logic                        lost_fetch;
  queued_t                     queue_wdata;

  assign queue_wdata.buf_id = r2_buf_q;
  assign queue_wdata.ctx = r2_entry_q.ctx;
  assign queue_wdata.part = r2_part_q;
  assign queue_wdata.ppa = r2_entry_q.ppa;
  assign queue_wdata.map_idx = r2_oob_q.word[MapIdxWidth-1:0];

  // Fetch a head into its free register, lost units first
  assign lost_fetch = (lost_count_q != '0) && !lost_valid_o && !lost_arrive_q;
  assign check_fetch = !lost_fetch && (check_count_q != '0) && (!chead_valid_q || load_check) &&
                       !check_arrive_q;

  mw_ram_1r1w #(
      .Depth(2 * MaxOpenReads),
      .Width($bits(queued_t))
  ) u_queue (
      .clk_i  (clk_i),
      .we_i   (r2_check || r2_lost),
      .waddr_i(r2_lost ? {1'b1, lost_wr_q} : {1'b0, check_wr_q}),
      .wdata_i(queue_wdata),
      .re_i   (check_fetch || lost_fetch),
      .raddr_i(lost_fetch ? {1'b1, lost_rd_q} : {1'b0, check_rd_q}),
      .rdata_o(queue_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_wr_q     <= '0;
      check_rd_q     <= '0;
      check_count_q  <= '0;
      lost_wr_q      <= '0;
      lost_rd_q      <= '0;
      lost_count_q   <= '0;
      check_arrive_q <= 1'b0;
      lost_arrive_q  <= 1'b0;
    end else begin
      check_arrive_q <= check_fetch;
      lost_arrive_q  <= lost_fetch;

      // Step the pointers
      if (r2_check) begin
        check_wr_q <= check_wr_q + 1'b1;
      end
      if (check_fetch) begin
        check_rd_q <= check_rd_q + 1'b1;
      end
      if (r2_lost) begin
        lost_wr_q <= lost_wr_q + 1'b1;
      end
      if (lost_fetch) begin
        lost_rd_q <= lost_rd_q + 1'b1;
      end
      check_count_q <= check_count_q + (QueuePtrWidth + 1)'(r2_check) -
                       (QueuePtrWidth + 1)'(check_fetch);
      lost_count_q <= lost_count_q + (QueuePtrWidth + 1)'(r2_lost) -
                      (QueuePtrWidth + 1)'(lost_fetch);
    end
  end

  // Hold the lost head until the lost engine takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_valid_o <= 1'b0;
      lost_o       <= '0;
    end else if (lost_arrive_q) begin
      lost_valid_o <= 1'b1;
      lost_o.buf_id <= queue_rdata.buf_id;
      lost_o.ctx <= queue_rdata.ctx;
      lost_o.part <= queue_rdata.part;
      lost_o.ppa <= queue_rdata.ppa;
    end else if (lost_ready_i) begin
      lost_valid_o <= 1'b0;
    end
  end

  // Reads stay open from the request until the map check or the lost engine takes them
  assign read_leave = load_check || (lost_valid_o && lost_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + OpenReadWidth'(emit) - OpenReadWidth'(read_leave);
    end
  end

  // ---------------------------------------------------------------------------
  // Map checks
  // ---------------------------------------------------------------------------

  ppa_t                            rsp_ppa;
  map_entry_t                      check_expected;
  logic                            unit_push;
  logic                            unit_pop;
  logic                            unit_empty;
  logic                            unit_full;
  logic       [CheckSlotWidth-1:0] unit_slot;
  logic       [SlotCountWidth-1:0] unused_unit_count;
  check_t                          unit_entry;

  assign rsp_ppa = check_q[rsp_check_slot].ppa;
  assign check_expected = '{valid: 1'b1, lost: 1'b0, ppa: rsp_ppa};
  assign unit_push = rsp_check && (mapc_rsp_i.rdata == check_expected);
  assign drop_check = rsp_check && !unit_push;
  assign drop_check_buf = check_q[rsp_check_slot].buf_id;

  // Queue the slots of checked units in order
  mw_fifo #(
      .Width(CheckSlotWidth),
      .Depth(CheckSlots)
  ) u_unit_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (unit_push),
      .data_i (rsp_check_slot),
      .pop_i  (unit_pop),
      .data_o (unit_slot),
      .empty_o(unit_empty),
      .full_o (unit_full),
      .count_o(unused_unit_count)
  );

  // Register the hand-off to the allocator, whose intake decision is too deep to
  // follow the slot read mux in the same cycle
  assign unit_pop   = !unit_empty && (!gc_unit_valid_o || gc_unit_ready_i);
  assign unit_entry = check_q[unit_slot];

  logic [GcVictimWidth-1:0] gc_unit_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_unit_valid_o <= 1'b0;
      gc_unit_o       <= '0;
      gc_unit_ctx_q   <= '0;
    end else if (unit_pop) begin
      gc_unit_valid_o    <= 1'b1;
      gc_unit_ctx_q      <= unit_entry.ctx;
      gc_unit_o.tag      <= OpTagWidth'(unit_entry.buf_id);
      gc_unit_o.part     <= unit_entry.part;
      gc_unit_o.map_idx  <= unit_entry.map_idx;
      gc_unit_o.addr     <= buf_addr(scratch_base_q, unit_entry.buf_id);
      gc_unit_o.expected <= '{valid: 1'b1, lost: 1'b0, ppa: unit_entry.ppa};
    end else if (gc_unit_ready_i) begin
      gc_unit_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_busy_q <= '0;
      check_q      <= '0;
    end else begin
      for (int s = 0; s < CheckSlots; s++) begin
        if (load_check && (check_pick == CheckSlotWidth'(s))) begin
          check_busy_q[s] <= 1'b1;
          check_q[s]      <= chead_q;
        end else if ((drop_check && (rsp_check_slot == CheckSlotWidth'(s))) ||
                     (unit_pop && (unit_slot == CheckSlotWidth'(s)))) begin
          check_busy_q[s] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Relocation ends, buffer release and counts
  // ---------------------------------------------------------------------------

  logic [GcBufWidth-1:0] done_buf;

  assign done_take = gc_done_valid_i;
  assign done_buf = gc_done_i.tag[GcBufWidth-1:0];
  assign relocated_o = gc_done_valid_i && gc_done_i.committed;
  assign cas_failed_o = gc_done_valid_i && !gc_done_i.committed;

  // Look up the victim of a relocation end in the buffer's victim RAM. The other
  // unit ends carry their victim with them, so one read port is enough, and the
  // victim's count falls one cycle after the end.
  logic [GcVictimWidth-1:0] done_ctx;
  logic                     done_ctx_valid_q;

  mw_ram_1r1w #(
      .Depth(NumGcBuffers),
      .Width(GcVictimWidth)
  ) u_buf_ctx (
      .clk_i  (clk_i),
      .we_i   (buf_take),
      .waddr_i(buf_pick),
      .wdata_i(pass_ctx_q),
      .re_i   (done_take),
      .raddr_i(done_buf),
      .rdata_o(done_ctx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ctx_valid_q <= 1'b0;
    end else begin
      done_ctx_valid_q <= done_take;
    end
  end

  // Victim of the unit held by the lost engine, which takes one unit at a time
  logic [GcVictimWidth-1:0] lost_ctx_q;
  logic [   GcBufWidth-1:0] lost_buf_q;

  always_ff @(posedge clk_i) begin
    if (lost_valid_o && lost_ready_i) begin
      lost_ctx_q <= lost_o.ctx;
      lost_buf_q <= lost_o.buf_id;
    end
  end

  // Per-victim views of buffer takes and ends
  logic [NumGcVictims-1:0] victim_took;
  logic [NumGcVictims-1:0] victim_dropped;
  logic [NumGcVictims-1:0] victim_finished;
  logic [NumGcVictims-1:0] victim_lost_ended;

  always_comb begin
    victim_took                                 = '0;
    victim_dropped                              = '0;
    victim_finished                             = '0;
    victim_lost_ended                           = '0;
    unit_handed_o                               = '0;
    victim_took[pass_ctx_q]                     = buf_take;
    victim_dropped[check_q[rsp_check_slot].ctx] = drop_check;
    victim_finished[done_ctx]                   = done_ctx_valid_q;
    victim_lost_ended[lost_ctx_q]               = lost_done_valid_i;
    unit_handed_o[gc_unit_ctx_q]                = gc_unit_valid_o && gc_unit_ready_i;
  end

  // Register the map check drops before the counts. The compare of the map cache's
  // answer is too deep to feed the count adders in the same cycle, so a dropped unit
  // leaves its victim's counts one cycle after the answer, like a relocation end.
  logic [NumGcVictims-1:0] victim_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_dropped_q <= '0;
    end else begin
      victim_dropped_q <= victim_dropped;
    end
  end

  // Report unit ends per victim for the set-aside check
  assign unit_moved_o = victim_dropped_q | victim_finished |
                        (lost_done_stuck_i ? '0 : victim_lost_ended);
  assign unit_stuck_o = lost_done_stuck_i ? victim_lost_ended : '0;

  // Count each victim's units from the buffer take, upstream until the hand-off and
  // outstanding until the relocation ends
  function automatic logic [GcBufCountWidth-1:0] count_next(input logic [GcBufCountWidth-1:0] count,
                                                            input logic up, input logic [2:0] down);
    return count + GcBufCountWidth'(up) - GcBufCountWidth'(down[0]) - GcBufCountWidth'(down[1]) -
           GcBufCountWidth'(down[2]);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upstream_o    <= '0;
      outstanding_o <= '0;
    end else begin
      for (int c = 0; c < NumGcVictims; c++) begin
        upstream_o[c] <= count_next(
            upstream_o[c],
            victim_took[c],
            {
              victim_dropped_q[c], unit_handed_o[c], victim_lost_ended[c]
            }
        );
        outstanding_o[c] <= count_next(
            outstanding_o[c],
            victim_took[c],
            {
              victim_dropped_q[c], victim_finished[c], victim_lost_ended[c]
            }
        );
      end
    end
  end

  // Own a buffer from its take until the map check drops it or its relocation or LOST commit ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_free_q <= '1;
    end else begin
      for (int b = 0; b < NumGcBuffers; b++) begin
        logic [GcBufWidth-1:0] index;
        index = GcBufWidth'(b);
        if (buf_take && (buf_pick == index)) begin
          buf_free_q[b] <= 1'b0;
        end else if ((drop_check && (drop_check_buf == index)) ||
                     (done_take && (done_buf == index)) ||
                     (lost_done_valid_i && (lost_done_buf_i == index))) begin
          buf_free_q[b] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_mapc_hs, mapc_valid_o, mapc_ready_i, mapc_req_o)
  `MW_ASSERT_HANDSHAKE(a_rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_gc_unit_hs, gc_unit_valid_o, gc_unit_ready_i, gc_unit_o)
  `MW_ASSERT_HANDSHAKE(a_lost_hs, lost_valid_o, lost_ready_i, lost_o)
  `MW_ASSERT(a_word_rsp_owned, rsp_word |-> word_busy_q[rsp_word_slot])
  `MW_ASSERT(a_check_rsp_owned, rsp_check |-> check_busy_q[rsp_check_slot])
  `MW_ASSERT(a_read_owned, gc_read |-> !buf_free_q[rd_done_i.tag[GcBufWidth-1:0]])
  `MW_ASSERT(a_done_owned, gc_done_valid_i |-> !buf_free_q[done_buf])
  `MW_ASSERT(a_lost_done_owned, lost_done_valid_i |-> !buf_free_q[lost_done_buf_i])
  `MW_ASSERT(a_lost_done_held, lost_done_valid_i |-> (lost_done_buf_i == lost_buf_q))
  `MW_ASSERT(a_check_room, r2_check |-> (check_count_q < (QueuePtrWidth + 1)'(MaxOpenReads)))
  `MW_ASSERT(a_lost_room, r2_lost |-> (lost_count_q < (QueuePtrWidth + 1)'(MaxOpenReads)))
  `MW_ASSERT(a_unit_room, unit_push |-> !unit_full)
  `MW_ASSERT(a_unit_slot_busy, !unit_empty |-> check_busy_q[unit_slot])
  `MW_ASSERT(a_word_room, wfifo_push |-> (wfifo_count < SlotCountWidth'(WordSlots)))
  `MW_ASSERT(a_release_check_done, drop_check && done_take |-> (drop_check_buf != done_buf))
  `MW_ASSERT(a_release_check_lost,
             drop_check && lost_done_valid_i |-> (drop_check_buf != lost_done_buf_i))
  `MW_ASSERT(a_release_done_lost, done_take && lost_done_valid_i |-> (done_buf != lost_done_buf_i))
  `MW_ASSERT_KNOWN(a_rd_req_valid_known, rd_req_valid_o)
  `MW_ASSERT_KNOWN(a_gc_unit_valid_known, gc_unit_valid_o)
  for (genvar c = 0; c < NumGcVictims; c++) begin : g_count_check
    `MW_ASSERT(a_upstream_within, upstream_o[c] <= outstanding_o[c])
  end
  `MW_COVER(c_map_check_stale, drop_check)
  `MW_COVER(c_all_buffers_busy, !buf_any)

endmodule
