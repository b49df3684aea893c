// Mount directory lookups

module mw_jrnl_mount_dir
  import mw_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    // Partition ranges
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t       cfg_i,
    input mount_cfg_t mcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Search for the journal unit that holds the oldest label
    input  logic                       search_start_i,
    input  logic [   JrnlSeqWidth-1:0] oldest_label_i,
    output logic                       search_done_o,
    output logic                       start_found_o,
    output ppa_t                       start_ppa_o,
    output logic [   JrnlSeqWidth-1:0] start_seq_o,
    output logic [MountEpochWidth-1:0] start_epoch_o,

    // Lookups of the replay
    input  dir_req_t dir_req_i,
    input  logic     dir_req_valid_i,
    output logic     dir_req_ready_o,
    output dir_rsp_t dir_rsp_o,
    output logic     dir_rsp_valid_o,

    // m_axi reads
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    input  axi_r_t  r_i,
    input  logic    r_valid_i,
    output logic    r_ready_o
);

  `include "mw_assert.svh"

  localparam int unsigned InfoDepth = 8;
  localparam int unsigned InfoCountWidth = $clog2(InfoDepth + 1);
  localparam int unsigned ChunkSlots = 32;
  localparam int unsigned ChunkBeats = ChunkSlots / 2;

  typedef struct packed {
    logic                    read;
    logic                    journal;
    logic                    segment;
    logic                    upper;
    logic [JrnlSeqWidth-1:0] key;
  } info_t;

  // ---------------------------------------------------------------------------
  // Slot of a lookup
  // ---------------------------------------------------------------------------

  logic                      req_read;
  logic      [AddrWidth-1:0] req_addr;
  info_t                     info_head;
  dir_item_t                 rsp_item;
  dir_jrnl_t                 rsp_jrnl;
  dir_jrnl_t                 search_jrnl[2];

  assign rsp_item = dir_item_t'(r_i.data);
  assign rsp_jrnl = dir_jrnl_t'(info_head.upper ? r_i.data[127:64] : r_i.data[63:0]);
  assign search_jrnl[0] = dir_jrnl_t'(r_i.data[63:0]);
  assign search_jrnl[1] = dir_jrnl_t'(r_i.data[127:64]);

  always_comb begin
    logic [MapIdxWidth-1:0] index;
    logic [MapSegWidth-1:0] seg;
    logic [    SbWidth-1:0] sb;
    logic [            3:0] k;
    logic                   in_first;
    logic                   in_second;
    logic                   sb_in_part;

    seg = dir_req_i.key[MapIdxWidth-1:10];
    sb = dir_req_i.key[PpaWidth-1:PpaWidth-SbWidth];
    k = dir_req_i.key[PpaWidth-SbWidth-1:PpaWidth-SbWidth-4];
    index = dir_req_i.key[MapIdxWidth-1:0];
    in_first = mcfg_i.map_on[0] && (index >= mcfg_i.index_first[0]) &&
               (index <= mcfg_i.index_last[0]);
    in_second = mcfg_i.map_on[1] && (index >= mcfg_i.index_first[1]) &&
                (index <= mcfg_i.index_last[1]);
    sb_in_part = (cfg_i.part[0].enable && (sb >= cfg_i.part[0].sb_first) &&
                  (sb <= cfg_i.part[0].sb_last)) ||
                 (cfg_i.part[1].enable && (sb >= cfg_i.part[1].sb_first) &&
                  (sb <= cfg_i.part[1].sb_last));

    req_read = 1'b0;
    req_addr = '0;
    unique case (dir_req_i.kind)
      OobJournal: begin
        req_read = 1'b1;
        req_addr = mcfg_i.jrnl_slot_base + (AddrWidth'(dir_req_i.key & mcfg_i.jrnl_mask) << 3);
      end
      OobCkptMap: begin
        req_read = in_first || in_second;
        req_addr = mcfg_i.map_slot_base + (AddrWidth'(seg) << 4);
      end
      OobCkptBitmap: begin
        req_read = sb_in_part && ({1'b0, k} < mcfg_i.bitmap_segs);
        req_addr = mcfg_i.bitmap_slot_base + (AddrWidth'({sb, k}) << 4);
      end
      OobCkptSbt: begin
        req_read = ({1'b0, dir_req_i.key[SbWidth-1:8]} < mcfg_i.sbt_segs);
        req_addr = mcfg_i.small_base + (AddrWidth'(dir_req_i.key[SbWidth-1:8]) << 4);
      end
      OobCkptPart: begin
        req_read = 1'b1;
        req_addr = mcfg_i.small_base + (AddrWidth'(DirSlotPart) << 4);
      end
      OobCkptBbt: begin
        req_read = ({1'b0, dir_req_i.key[SbWidth-1:9]} < mcfg_i.bbt_segs);
        req_addr = mcfg_i.small_base +
                   (AddrWidth'(DirSlotBbt + 32'(dir_req_i.key[SbWidth-1:9])) << 4);
      end
      default: begin
        req_read = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Start search
  // ---------------------------------------------------------------------------

  logic                    searching_q;
  logic                    search_armed_q;
  logic [JrnlSeqWidth-1:0] low_q;
  logic [JrnlSeqWidth-1:0] chunk_seq_q;
  logic [   AddrWidth-1:0] chunk_addr_q;
  logic [JrnlSeqWidth-1:0] beat_seq_q;
  logic                    chunks_asked_q;
  logic [             4:0] bursts_open_q;
  logic                    search_ar;
  logic                    search_r;

  assign search_ar = searching_q && search_armed_q && !chunks_asked_q;
  assign search_r  = searching_q && r_valid_i;


  // ---------------------------------------------------------------------------
  // Lookup queue
  // ---------------------------------------------------------------------------

  logic                       info_push;
  logic                       info_pop;
  logic                       info_empty;
  logic                       info_full;
  info_t                      info_new;
  logic  [InfoCountWidth-1:0] info_count;

  // Register each lookup with its slot address before the read goes out
  logic                       held_valid_q;
  info_t                      held_info_q;
  logic  [     AddrWidth-1:0] held_addr_q;
  logic                       held_leave;
  logic                       req_take;

  assign held_leave = held_valid_q && !searching_q && !info_full &&
                      (!held_info_q.read || ar_ready_i);
  assign dir_req_ready_o = !searching_q && (!held_valid_q || held_leave);
  assign req_take = dir_req_valid_i && dir_req_ready_o;

  assign info_new = '{
          read: req_read,
          journal: (dir_req_i.kind == OobJournal),
          segment: (dir_req_i.kind == OobCkptMap) || (dir_req_i.kind == OobCkptBitmap),
          upper: req_addr[3],
          key: dir_req_i.key
      };

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      held_info_q <= info_new;
      held_addr_q <= {req_addr[AddrWidth-1:4], 4'h0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (req_take) begin
      held_valid_q <= 1'b1;
    end else if (held_leave) begin
      held_valid_q <= 1'b0;
    end
  end

  assign info_push = held_leave;

  always_comb begin
    ar_o       = '0;
    ar_o.id    = AxiIdWidth'(MountIdDir);
    ar_o.size  = 3'd4;
    ar_o.burst = AxiBurstIncr;
    if (searching_q) begin
      ar_o.addr  = chunk_addr_q;
      ar_o.len   = 8'(ChunkBeats - 1);
      ar_valid_o = search_ar;
    end else begin
      ar_o.addr  = held_addr_q;
      ar_valid_o = held_valid_q && held_info_q.read && !info_full;
    end
  end

  mw_fifo #(
      .T    (info_t),
      .Depth(InfoDepth)
  ) u_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (info_push),
      .data_i (held_info_q),
      .pop_i  (info_pop),
      .data_o (info_head),
      .empty_o(info_empty),
      .full_o (info_full),
      .count_o(info_count)
  );

  // Answer in request order: a lookup without a slot answers at once when it
  // reaches the head
  assign info_pop  = !info_empty && (!info_head.read || (r_valid_i && !searching_q));
  assign r_ready_o = searching_q || info_empty || info_head.read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_rsp_valid_o <= 1'b0;
      dir_rsp_o       <= '0;
    end else begin
      dir_rsp_valid_o <= info_pop;
      if (info_pop) begin
        dir_rsp_o <= '0;
        if (!info_head.read) begin
          dir_rsp_o.found <= 1'b0;
        end else if (info_head.journal) begin
          dir_rsp_o.found <= rsp_jrnl.valid &&
                             (rsp_jrnl.seq_high == info_head.key[JrnlSeqWidth-1:JrnlKeyMin]);
          dir_rsp_o.label <= info_head.key;
          dir_rsp_o.ppa <= rsp_jrnl.ppa;
          dir_rsp_o.epoch <= rsp_jrnl.epoch;
        end else if (rsp_item.valid) begin
          dir_rsp_o.found <= 1'b1;
          dir_rsp_o.label <= rsp_item.label;
          dir_rsp_o.ppa   <= rsp_item.ppa;
          dir_rsp_o.epoch <= rsp_item.epoch;
        end else begin
          // The load zeroed a segment without a copy, so it stands at label 0
          dir_rsp_o.found <= info_head.segment;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start search: chunks of 32 journal slots from the oldest label minus 255
  // ---------------------------------------------------------------------------

  // Chunks are 32-aligned and the key is at least 15 bits, so no burst runs
  // past the top slot. The chunk address follows its sequence a cycle later,
  // and the search waits for it after each step.
  always_ff @(posedge clk_i) begin
    chunk_addr_q <= mcfg_i.jrnl_slot_base + (AddrWidth'(chunk_seq_q & mcfg_i.jrnl_mask) << 3);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searching_q    <= 1'b0;
      search_armed_q <= 1'b0;
      low_q          <= '0;
      chunk_seq_q    <= '0;
      beat_seq_q     <= '0;
      chunks_asked_q <= 1'b0;
      bursts_open_q  <= '0;
      search_done_o  <= 1'b0;
      start_found_o  <= 1'b0;
      start_ppa_o    <= '0;
      start_seq_o    <= '0;
      start_epoch_o  <= '0;
    end else begin
      search_done_o <= 1'b0;
      bursts_open_q <= bursts_open_q + 5'(search_ar && ar_ready_i) - 5'(search_r && r_i.last);

      if (search_start_i) begin
        logic [JrnlSeqWidth-1:0] low;
        low = (oldest_label_i >= JrnlSeqWidth'(255)) ? oldest_label_i - JrnlSeqWidth'(255) : '0;
        searching_q    <= 1'b1;
        search_armed_q <= 1'b0;
        low_q          <= low;
        chunk_seq_q    <= {low[JrnlSeqWidth-1:5], 5'd0};
        beat_seq_q     <= {low[JrnlSeqWidth-1:5], 5'd0};
        chunks_asked_q <= 1'b0;
        start_found_o  <= 1'b0;
      end else if (searching_q) begin
        search_armed_q <= !(search_ar && ar_ready_i);
        if (search_ar && ar_ready_i) begin
          chunk_seq_q <= chunk_seq_q + JrnlSeqWidth'(ChunkSlots);
          if ((oldest_label_i - chunk_seq_q) < JrnlSeqWidth'(ChunkSlots)) begin
            chunks_asked_q <= 1'b1;
          end
        end

        // Both slots of a beat, lower sequence first, so the highest match wins
        if (search_r) begin
          for (int h = 0; h < 2; h++) begin
            logic [JrnlSeqWidth-1:0] first;
            first = beat_seq_q + JrnlSeqWidth'(h);
            if (search_jrnl[h].valid &&
                (search_jrnl[h].seq_high == first[JrnlSeqWidth-1:JrnlKeyMin]) &&
                (first >= low_q) && (first <= oldest_label_i)) begin
              start_found_o <= 1'b1;
              start_ppa_o   <= search_jrnl[h].ppa;
              start_seq_o   <= first;
              start_epoch_o <= search_jrnl[h].epoch;
            end
          end
          beat_seq_q <= beat_seq_q + JrnlSeqWidth'(2);
        end
        if (chunks_asked_q && (bursts_open_q == '0) && !search_r) begin
          searching_q   <= 1'b0;
          search_done_o <= 1'b1;
        end
      end
    end
  end

  // Reads use one ID, slots are read whole, and reserved bits carry nothing
  logic unused_info;
  assign unused_info = ^{info_count, r_i.id, r_i.resp, req_addr[2:0],
                         rsp_item.seq, rsp_item.reserved_0};

  `MW_ASSERT_HANDSHAKE(a_ar_handshake, ar_valid_o, ar_ready_i, ar_o)
  `MW_ASSERT(a_search_alone, !(search_start_i && (!info_empty || held_valid_q || searching_q)))
  `MW_ASSERT(a_r_expected, !(r_valid_i && !searching_q && info_empty))
  `MW_ASSERT(a_bursts_bound, bursts_open_q <= 5'd16)
  `MW_COVER(c_start_found, search_done_o && start_found_o)

endmodule
