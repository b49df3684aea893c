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
  localparam int unsigned UnitFifoDepth = 16;
  localparam int unsigned SlotCountWidth = 5;
  localparam int unsigned BitIdxWidth = 5;

  typedef struct packed {
    logic [PageWidth-1:0] page;
    logic [ChWidth-1:0]   ch;
    logic [31:0]          word;
  } word_t;

  typedef struct packed {
    logic [GcBufWidth-1:0]  buf_id;
    logic                   part;
    ppa_t                   ppa;
    logic [MapIdxWidth-1:0] map_idx;
  } check_t;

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

  logic [NumGcBuffers-1:0]                    buf_free_q;
  logic [NumGcBuffers-1:0][GcVictimWidth-1:0] buf_ctx_q;
  logic                                       buf_any;
  logic [  GcBufWidth-1:0]                    buf_pick;
  logic                                       buf_take;

  logic                                       drop_check;
  logic [  GcBufWidth-1:0]                    drop_check_buf;
  logic                                       done_take;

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

  check_t                      cfifo_head;
  logic                        cfifo_empty;
  logic                        cfifo_pop;
  logic                        chead_valid_q;
  check_t                      chead_q;
  logic   [    CheckSlots-1:0] check_busy_q;
  check_t [    CheckSlots-1:0] check_q;
  logic   [CheckSlotWidth-1:0] check_pick;
  logic                        check_slot_any;
  logic   [SlotCountWidth-1:0] checks_open;
  logic   [SlotCountWidth-1:0] ufifo_count;
  logic                        mapc_load;
  logic                        load_check;
  logic                        load_word;

  always_comb begin
    check_slot_any = 1'b0;
    check_pick     = '0;
    checks_open    = '0;
    for (int s = CheckSlots - 1; s >= 0; s--) begin
      if (!check_busy_q[s]) begin
        check_slot_any = 1'b1;
        check_pick     = CheckSlotWidth'(s);
      end
      checks_open = checks_open + SlotCountWidth'(check_busy_q[s]);
    end
  end

  assign mapc_load = !mapc_valid_o || mapc_ready_i;
  assign load_check = mapc_load && chead_valid_q && check_slot_any &&
                      ({1'b0, checks_open} + {1'b0, ufifo_count} <
                       (SlotCountWidth + 1)'(UnitFifoDepth));
  assign load_word = mapc_load && !load_check && pass_active_q && !issue_done_q &&
                     word_slot_any &&
                     ({1'b0, words_open} + {1'b0, wfifo_count} <
                      (SlotCountWidth + 1)'(WordSlots));
  // Keep the head of the check FIFO in a register, so that the wide FIFO read
  // mux does not sit in front of the slot and request registers
  assign cfifo_pop = !cfifo_empty && (!chead_valid_q || load_check);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chead_valid_q <= 1'b0;
      chead_q       <= '0;
    end else if (cfifo_pop) begin
      chead_valid_q <= 1'b1;
      chead_q       <= cfifo_head;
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

  logic                                         gc_read;
  logic                                         r0_valid_q;
  logic    [   GcBufWidth-1:0]                  r0_buf_q;
  logic                                         r0_err_q;
  oob_t                                         r0_oob_q;
  ppa_t                                         r0_read_ppa_q;
  source_t                                      emit_source;
  source_t                                      r1_source_entry;
  logic                                         r1_valid_q;
  logic    [   GcBufWidth-1:0]                  r1_buf_q;
  logic                                         r1_err_q;
  oob_t                                         r1_oob_q;
  ppa_t                                         r1_read_ppa_q;
  logic    [  MapIdxWidth-1:0]                  r1_base;
  logic    [    MapIdxWidth:0]                  r1_end;
  logic                                         r1_in_range;
  logic                                         r1_part;
  logic                                         r2_valid_q;
  logic                                         r2_source_q;
  logic                                         r2_in_range_q;
  logic    [   GcBufWidth-1:0]                  r2_buf_q;
  logic                                         r2_err_q;
  oob_t                                         r2_oob_q;
  source_t                                      r2_entry_q;
  logic                                         r2_part_q;
  logic                                         r2_data_kind;
  logic                                         r2_check;
  logic                                         r2_lost;
  check_t                                       cfifo_in;
  logic    [OpenReadWidth-1:0]                  unused_check_count;
  logic    [OpenReadWidth-1:0]                  unused_lost_count;
  logic                                         unused_unit_full;
  logic                                         cfifo_full;
  logic                                         lfifo_full;

  // Partition map ranges, registered to keep the configuration off the check path
  logic    [              1:0][MapIdxWidth-1:0] range_base_q;
  logic    [              1:0][  MapIdxWidth:0] range_end_q;
  logic    [              1:0][  MapIdxWidth:0] range_count_q;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q    <= 1'b0;
      r0_buf_q      <= '0;
      r0_err_q      <= 1'b0;
      r0_oob_q      <= '0;
      r0_read_ppa_q <= '0;
    end else begin
      r0_valid_q <= gc_read;
      if (gc_read) begin
        r0_buf_q      <= rd_done_i.tag[GcBufWidth-1:0];
        r0_err_q      <= rd_done_i.err;
        r0_oob_q      <= rd_done_i.oob;
        r0_read_ppa_q <= rd_done_i.ppa;
      end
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
      r1_valid_q <= r0_valid_q;
      if (r0_valid_q) begin
        r1_buf_q      <= r0_buf_q;
        r1_err_q      <= r0_err_q;
        r1_oob_q      <= r0_oob_q;
        r1_read_ppa_q <= r0_read_ppa_q;
      end
    end
  end

  // Trust the OOB only for a data unit whose map index lies in the partition
  assign r1_part = ctx_part_i[r1_source_entry.ctx];
  assign r1_base = range_base_q[r1_part];
  assign r1_end = range_end_q[r1_part];
  assign r1_in_range = ({1'b0, r1_oob_q.word[MapIdxWidth-1:0]} >= {1'b0, r1_base}) &&
                       ({1'b0, r1_oob_q.word[MapIdxWidth-1:0]} < r1_end) &&
                       (r1_oob_q.word[31:MapIdxWidth] == '0);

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
      r2_valid_q <= r1_valid_q;
      if (r1_valid_q) begin
        r2_source_q   <= (r1_read_ppa_q == r1_source_entry.ppa);
        r2_in_range_q <= r1_in_range;
        r2_buf_q      <= r1_buf_q;
        r2_err_q      <= r1_err_q;
        r2_oob_q      <= r1_oob_q;
        r2_entry_q    <= r1_source_entry;
        r2_part_q     <= r1_part;
      end
    end
  end

  // A read of another member under the same tag belongs to an OOB rebuild
  assign rebuild_valid_o = r2_valid_q && !r2_source_q;
  assign rebuild_err_o = r2_err_q;
  assign rebuild_oob_o = r2_oob_q;

  assign r2_data_kind = (r2_oob_q.kind == OobHost) || (r2_oob_q.kind == OobGc);
  assign r2_check = r2_valid_q && r2_source_q && !r2_err_q && r2_data_kind && r2_in_range_q;
  assign r2_lost = r2_valid_q && r2_source_q && !r2_check;

  assign cfifo_in.buf_id = r2_buf_q;
  assign cfifo_in.part = r2_part_q;
  assign cfifo_in.ppa = r2_entry_q.ppa;
  assign cfifo_in.map_idx = r2_oob_q.word[MapIdxWidth-1:0];

  // Keep the map index in a FIFO of its own. Each read pointer then selects half of the
  // entry, which halves its fanout into the head mux in front of chead_q.
  localparam int unsigned CheckIndexWidth = MapIdxWidth;
  localparam int unsigned CheckRestWidth = $bits(check_t) - CheckIndexWidth;

  logic                     unused_index_empty;
  logic                     unused_index_full;
  logic [OpenReadWidth-1:0] unused_index_count;

  mw_fifo #(
      .Width(CheckRestWidth),
      .Depth(MaxOpenReads)
  ) u_check_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r2_check),
      .data_i (cfifo_in[$bits(check_t)-1:CheckIndexWidth]),
      .pop_i  (cfifo_pop),
      .data_o (cfifo_head[$bits(check_t)-1:CheckIndexWidth]),
      .empty_o(cfifo_empty),
      .full_o (cfifo_full),
      .count_o(unused_check_count)
  );

  mw_fifo #(
      .Width(CheckIndexWidth),
      .Depth(MaxOpenReads)
  ) u_check_index_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r2_check),
      .data_i (cfifo_in.map_idx),
      .pop_i  (cfifo_pop),
      .data_o (cfifo_head.map_idx),
      .empty_o(unused_index_empty),
      .full_o (unused_index_full),
      .count_o(unused_index_count)
  );

  // Units whose source stayed uncorrectable wait for the LOST commit
  gc_lost_t lfifo_in;
  logic     lfifo_empty;

  assign lfifo_in.buf_id = r2_buf_q;
  assign lfifo_in.ctx = r2_entry_q.ctx;
  assign lfifo_in.part = r2_part_q;
  assign lfifo_in.ppa = r2_entry_q.ppa;

  mw_fifo #(
      .T    (gc_lost_t),
      .Depth(MaxOpenReads)
  ) u_lost_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r2_lost),
      .data_i (lfifo_in),
      .pop_i  (lost_valid_o && lost_ready_i),
      .data_o (lost_o),
      .empty_o(lfifo_empty),
      .full_o (lfifo_full),
      .count_o(unused_lost_count)
  );

  assign lost_valid_o = !lfifo_empty;

  // Reads stay open from the request until the map check or the lost engine takes them
  assign read_leave   = load_check || (lost_valid_o && lost_ready_i);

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

  gc_unit_t   ufifo_in;
  gc_unit_t   ufifo_head;
  logic       ufifo_push;
  logic       ufifo_pop;
  logic       ufifo_empty;
  map_entry_t check_expected;
  check_t     rsp_entry;

  assign rsp_entry = check_q[rsp_check_slot];
  assign check_expected = '{valid: 1'b1, lost: 1'b0, ppa: rsp_entry.ppa};
  assign ufifo_push = rsp_check && (mapc_rsp_i.rdata == check_expected);
  assign drop_check = rsp_check && !ufifo_push;
  assign drop_check_buf = rsp_entry.buf_id;

  assign ufifo_in.tag = OpTagWidth'(rsp_entry.buf_id);
  assign ufifo_in.part = rsp_entry.part;
  assign ufifo_in.map_idx = rsp_entry.map_idx;
  assign ufifo_in.addr = buf_addr(scratch_base_q, rsp_entry.buf_id);
  assign ufifo_in.expected = check_expected;

  mw_fifo #(
      .T    (gc_unit_t),
      .Depth(UnitFifoDepth)
  ) u_unit_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ufifo_push),
      .data_i (ufifo_in),
      .pop_i  (ufifo_pop),
      .data_o (ufifo_head),
      .empty_o(ufifo_empty),
      .full_o (unused_unit_full),
      .count_o(ufifo_count)
  );

  // Register the hand-off to the allocator, whose intake decision is too deep to
  // follow the FIFO read mux in the same cycle
  assign ufifo_pop = !ufifo_empty && (!gc_unit_valid_o || gc_unit_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_unit_valid_o <= 1'b0;
      gc_unit_o       <= '0;
    end else if (ufifo_pop) begin
      gc_unit_valid_o <= 1'b1;
      gc_unit_o       <= ufifo_head;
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
        end else if (rsp_check && (rsp_check_slot == CheckSlotWidth'(s))) begin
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

  // Report unit ends per victim for the set-aside check
  logic handoff;

  assign handoff = gc_unit_valid_o && gc_unit_ready_i;

  always_comb begin
    unit_handed_o = '0;
    unit_moved_o  = '0;
    unit_stuck_o  = '0;
    if (handoff) begin
      unit_handed_o[buf_ctx_q[gc_unit_o.tag[GcBufWidth-1:0]]] = 1'b1;
    end
    if (drop_check) begin
      unit_moved_o[buf_ctx_q[drop_check_buf]] = 1'b1;
    end
    if (done_take) begin
      unit_moved_o[buf_ctx_q[done_buf]] = 1'b1;
    end
    if (lost_done_valid_i) begin
      if (lost_done_stuck_i) begin
        unit_stuck_o[buf_ctx_q[lost_done_buf_i]] = 1'b1;
      end else begin
        unit_moved_o[buf_ctx_q[lost_done_buf_i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upstream_o <= '0;
    end else begin
      for (int c = 0; c < NumGcVictims; c++) begin
        logic [  GcVictimWidth-1:0] index;
        logic [GcBufCountWidth-1:0] count;
        index = GcVictimWidth'(c);
        count = upstream_o[c];
        if (buf_take && (pass_ctx_q == index)) begin
          count = count + 1'b1;
        end
        if (drop_check && (buf_ctx_q[drop_check_buf] == index)) begin
          count = count - 1'b1;
        end
        if (unit_handed_o[c]) begin
          count = count - 1'b1;
        end
        if (lost_done_valid_i && (buf_ctx_q[lost_done_buf_i] == index)) begin
          count = count - 1'b1;
        end
        upstream_o[c] <= count;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_free_q    <= '1;
      buf_ctx_q     <= '0;
      outstanding_o <= '0;
    end else begin
      for (int b = 0; b < NumGcBuffers; b++) begin
        logic [GcBufWidth-1:0] index;
        index = GcBufWidth'(b);
        if (buf_take && (buf_pick == index)) begin
          buf_free_q[b] <= 1'b0;
          buf_ctx_q[b]  <= pass_ctx_q;
        end else if ((drop_check && (drop_check_buf == index)) ||
                     (done_take && (done_buf == index)) ||
                     (lost_done_valid_i && (lost_done_buf_i == index))) begin
          buf_free_q[b] <= 1'b1;
        end
      end

      for (int c = 0; c < NumGcVictims; c++) begin
        logic [  GcVictimWidth-1:0] index;
        logic [GcBufCountWidth-1:0] count;
        index = GcVictimWidth'(c);
        count = outstanding_o[c];
        if (buf_take && (pass_ctx_q == index)) begin
          count = count + 1'b1;
        end
        if (drop_check && (buf_ctx_q[drop_check_buf] == index)) begin
          count = count - 1'b1;
        end
        if (done_take && (buf_ctx_q[done_buf] == index)) begin
          count = count - 1'b1;
        end
        if (lost_done_valid_i && (buf_ctx_q[lost_done_buf_i] == index)) begin
          count = count - 1'b1;
        end
        outstanding_o[c] <= count;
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
  `MW_ASSERT(a_check_room, r2_check |-> !cfifo_full)
  `MW_ASSERT(a_lost_room, r2_lost |-> !lfifo_full)
  `MW_ASSERT(a_unit_room, ufifo_push |-> (ufifo_count < SlotCountWidth'(UnitFifoDepth)))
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
