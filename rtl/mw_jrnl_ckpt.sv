// Checkpoint round-robin

module mw_jrnl_ckpt
  import mw_pkg::*;
#(
    parameter int unsigned LaneDepth = 32,
    localparam int unsigned ItemCountWidth = 24,
    localparam int unsigned RecCountWidth = $clog2(LaneDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // Reads the geometry, bases, partitions and CKPT_RATE only
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Control from the journal
    input  logic                      enable_i,
    input  logic                      restart_i,
    input  logic                      restart_tables_i,
    input  logic [ItemCountWidth-1:0] restart_skip_i,
    input  logic                      tables_i,
    output logic                      tables_done_o,
    input  logic                      unit_sent_i,
    input  logic                      eager_i,
    input  logic                      short_i,
    input  logic [  JrnlSeqWidth-1:0] head_i,
    input  logic [  JrnlSeqWidth-1:0] durable_i,
    input  logic [  JrnlSeqWidth-1:0] sealed_i,
    output logic                      quiet_o,
    output logic                      pad_o,
    output logic                      fill_o,
    output logic [ItemCountWidth-1:0] items_started_o,
    output logic [ItemCountWidth-1:0] items_done_o,
    output logic [ItemCountWidth-1:0] round_items_o,

    // Update pipeline hold
    output logic upd_hold_o,
    input  logic upd_idle_i,

    // Superblock event hold
    output logic event_hold_o,
    input  logic event_owed_i,
    input  logic pf_active_i,

    // Map cache CLEAN
    output mapc_req_t mapc_req_o,
    output logic      mapc_valid_o,
    input  logic      mapc_ready_i,
    input  mapc_rsp_t mapc_rsp_i,
    input  logic      mapc_rsp_valid_i,

    // Superblock table, write pointers and member masks
    output logic                                   info_req_valid_o,
    output logic      [   SbWidth-1:0]             info_req_sb_o,
    input  logic                                   info_req_ready_i,
    input  logic                                   info_rsp_valid_i,
    input  sb_entry_t                              info_rsp_i,
    input  logic      [           1:0][LbaWidth:0] part_wptr_i,
    output logic                                   mask_req_valid_o,
    output logic      [   SbWidth-1:0]             mask_req_sb_o,
    input  logic                                   mask_req_ready_i,
    input  logic                                   mask_rsp_valid_i,
    input  logic      [MaxMembers-1:0]             mask_rsp_i,

    // DRAM: the ring writes pass through here, with their records kept in the beat buffer
    input  axi_req_t                     ring_axi_req_i,
    output axi_rsp_t                     ring_axi_rsp_o,
    input  logic                         rec_push_i,
    input  logic     [ AxiDataWidth-1:0] rec_data_i,
    input  logic                         rec_beat_i,
    output logic                         rec_room_o,
    output logic     [RecCountWidth-1:0] rec_level_o,
    output logic     [RecCountWidth-1:0] rec_count_o,
    output axi_req_t                     axi_req_o,
    input  axi_rsp_t                     axi_rsp_i,

    // Metadata stream: ring units go first
    input  meta_wr_t   ring_meta_i,
    input  logic       ring_meta_valid_i,
    output logic       ring_meta_ready_o,
    output logic       ring_done_valid_o,
    output meta_wr_t   meta_wr_o,
    output logic       meta_wr_valid_o,
    input  logic       meta_wr_ready_i,
    input  meta_done_t meta_done_i,
    input  logic       meta_done_valid_i
);

  `include "mw_assert.svh"

  localparam int unsigned Buffers = 4;
  localparam int unsigned BufWidth = 2;
  localparam int unsigned SegWidth = 20;
  localparam int unsigned SubWidth = 4;
  localparam int unsigned BeatWidth = 9;
  // Cycles of idle before a label, because the superblock table writes a count
  // a few cycles after it accepts it
  localparam int unsigned Settle = 8;
  localparam int unsigned CreditWidth = 4;
  localparam logic [OpTagWidth-1:0] CkptTagBase = OpTagWidth'(4);

  typedef enum logic [2:0] {
    StIdle,
    StQuiet,
    StClean,
    StCleanWait,
    StCopy,
    StQueue
  } step_e;

  typedef enum logic [1:0] {
    BufFree,
    BufWait,
    BufSent
  } buf_state_e;

  // ---------------------------------------------------------------------------
  // Round walker
  // ---------------------------------------------------------------------------

  logic                            pos_valid;
  ckpt_item_e                      kind;
  logic       [      SegWidth-1:0] seg;
  logic       [      SubWidth-1:0] sub;
  logic       [      SegWidth-1:0] pos_index;
  logic       [     AddrWidth-1:0] pos_src;
  logic       [     BeatWidth-1:0] pos_beats;
  logic                            advance;
  logic       [ItemCountWidth-1:0] table_items;

  mw_jrnl_ckpt_walk #(
      .SegWidth      (SegWidth),
      .SubWidth      (SubWidth),
      .BeatWidth     (BeatWidth),
      .ItemCountWidth(ItemCountWidth)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .restart_i       (restart_i),
      .restart_tables_i(restart_tables_i),
      .restart_skip_i  (restart_skip_i),
      .advance_i       (advance),
      .valid_o         (pos_valid),
      .kind_o          (kind),
      .seg_o           (seg),
      .sub_o           (sub),
      .index_o         (pos_index),
      .src_o           (pos_src),
      .beats_o         (pos_beats),
      .round_items_o   (round_items_o),
      .table_items_o   (table_items)
  );

  // ---------------------------------------------------------------------------
  // Item sequencer
  // ---------------------------------------------------------------------------

  step_e                           step_q;
  ckpt_item_e                      item_kind_q;
  logic       [      SegWidth-1:0] item_seg_q;
  logic       [      SubWidth-1:0] item_sub_q;
  logic       [ItemCountWidth-1:0] item_count_q;
  logic       [     AddrWidth-1:0] item_src_q;
  logic       [     BeatWidth-1:0] item_beats_q;
  logic       [  JrnlSeqWidth-1:0] label_q;
  logic                            second_quiet_q;
  logic                            event_hold_q;
  logic       [               3:0] settle_q;
  logic       [   CreditWidth-1:0] credit_q;
  logic       [      BufWidth-1:0] alloc_ptr_q;
  logic       [      BufWidth-1:0] lock_buf_q;
  logic                            copy_done;
  logic                            start;
  logic                            quiet_reached;

  // Keep the copy buffers in flops. The pick, the pad check and the batch
  // read every buffer's state and end each cycle. Kind, index and label are
  // read at the offer alone, but four words of them would map to flops in a
  // RAM wrapper too, with the registered read a cycle behind the offer.
  buf_state_e                      buf_state_q    [Buffers];
  ckpt_item_e                      buf_kind_q     [Buffers];
  logic       [      SegWidth-1:0] buf_index_q    [Buffers];
  logic       [  JrnlSeqWidth-1:0] buf_label_q    [Buffers];
  logic       [  JrnlSeqWidth-1:0] buf_end_q      [Buffers];

  logic       [     CreditWidth:0] credit_sum;
  logic       [   CreditWidth-1:0] credit_next;

  // Saturate the credit, and let an item start without any while the log is short
  always_comb begin
    credit_sum = {1'b0, credit_q} + (unit_sent_i ? (CreditWidth + 1)'(cfg_i.ckpt_rate) : '0) -
                 (CreditWidth + 1)'(start && (credit_q != '0));
    credit_next = credit_sum[CreditWidth] ? '1 : credit_sum[CreditWidth-1:0];
  end

  // The format's copies of the tables start without credit and stop before
  // the map segments of the first round
  logic tables_left;

  assign tables_left = (item_count_q != table_items);

  // An item can start with a free copy buffer and a credit, or without credit
  // while the log runs the checkpoint eagerly
  logic can_start;

  assign can_start = pos_valid && (buf_state_q[alloc_ptr_q] == BufFree) &&
                     (tables_i ? tables_left : ((credit_q != '0) || eager_i));
  assign start = enable_i && (step_q == StIdle) && can_start;
  assign advance = (step_q == StQueue);

  // Wait for the table writes of superblock events journaled before a table
  // segment's label. A record taken in the cycle before the hold shows as owed
  // in its first cycle.
  logic quiet_now;

  assign quiet_now = upd_idle_i && !(event_hold_q && event_owed_i);
  assign quiet_reached = (step_q == StQuiet) && quiet_now && (settle_q == 4'(Settle));

  // Hold the pipeline for the label and, for the tables, through the copy.
  // While the log is short of space the pipeline stays held, so the space
  // left goes to the round that lets the log reclaim.
  assign upd_hold_o = (step_q == StQuiet) ||
                      ((step_q == StCopy) && ((item_kind_q == CkptSbt) || (item_kind_q == CkptPart))) ||
                      (short_i && enable_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q         <= StIdle;
      item_kind_q    <= CkptMap;
      item_seg_q     <= '0;
      item_sub_q     <= '0;
      item_count_q   <= '0;
      item_src_q     <= '0;
      item_beats_q   <= '0;
      label_q        <= '0;
      second_quiet_q <= 1'b0;
      settle_q       <= '0;
      credit_q       <= '0;
    end else if (restart_i) begin
      step_q       <= StIdle;
      credit_q     <= '0;
      item_count_q <= '0;
    end else begin
      // Earn CKPT_RATE items per journal unit
      credit_q <= credit_next;

      if (step_q == StQuiet && quiet_now) begin
        settle_q <= (settle_q == 4'(Settle)) ? settle_q : settle_q + 1'b1;
      end else begin
        settle_q <= '0;
      end

      unique case (step_q)
        StIdle: begin
          if (start) begin
            item_kind_q    <= kind;
            item_seg_q     <= pos_index;
            item_sub_q     <= sub;
            item_count_q   <= item_count_q + 1'b1;
            item_src_q     <= pos_src;
            item_beats_q   <= pos_beats;
            second_quiet_q <= 1'b0;
            step_q         <= StQuiet;
          end
        end
        StQuiet: begin
          if (quiet_reached) begin
            if (second_quiet_q) begin
              step_q <= StQueue;
            end else begin
              label_q <= head_i;
              if ((item_kind_q == CkptMap) || (item_kind_q == CkptBitmap)) begin
                step_q <= StClean;
              end else begin
                step_q <= StCopy;
              end
            end
          end
        end
        StClean: begin
          if (mapc_ready_i) begin
            step_q <= StCleanWait;
          end
        end
        StCleanWait: begin
          if (mapc_rsp_valid_i) begin
            step_q <= StCopy;
          end
        end
        StCopy: begin
          if (copy_done) begin
            if ((item_kind_q == CkptMap) || (item_kind_q == CkptBitmap)) begin
              second_quiet_q <= 1'b1;
              step_q         <= StQuiet;
            end else begin
              step_q <= StQueue;
            end
          end
        end
        default: begin
          step_q <= StIdle;
        end
      endcase
    end
  end

  assign items_started_o = item_count_q;

  // Hold superblock events from the start of a table segment item to the end
  // of its copy. The journal takes no event record meanwhile, so no event can
  // fall between the label and the copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_hold_q <= 1'b0;
    end else if (restart_i) begin
      event_hold_q <= 1'b0;
    end else if ((step_q == StIdle) && start) begin
      event_hold_q <= (kind == CkptSbt);
    end else if ((step_q == StCopy) && copy_done) begin
      event_hold_q <= 1'b0;
    end
  end

  assign event_hold_o = event_hold_q;

  // CLEAN of the item's lines, 32 bytes each
  always_comb begin
    mapc_req_o          = '0;
    mapc_req_o.op       = MapcClean;
    mapc_req_o.id       = '0;
    mapc_req_o.addr     = item_src_q;
    mapc_req_o.wdata    = 32'(item_beats_q >> 1);
    mapc_req_o.expected = '0;
  end
  assign mapc_valid_o = (step_q == StClean);

  // ---------------------------------------------------------------------------
  // Copy engine
  // ---------------------------------------------------------------------------

  logic [1:0] copy_source;
  logic       copy_idle;

  always_comb begin
    unique case (item_kind_q)
      CkptSbt:  copy_source = 2'd1;
      CkptPart: copy_source = 2'd2;
      CkptBbt:  copy_source = 2'd3;
      default:  copy_source = 2'd0;
    endcase
  end

  mw_jrnl_ckpt_copy #(
      .StageDepth(LaneDepth)
  ) u_copy (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .load_i          ((step_q == StIdle) && start),
      .load_dram_i     ((kind == CkptMap) || (kind == CkptBitmap)),
      .load_beats_i    (pos_beats),
      .load_block_i    ((kind == CkptSbt) ? SbWidth'(seg << 8) : SbWidth'(seg << 9)),
      .active_i        (step_q == StCopy),
      .source_i        (copy_source),
      .src_addr_i      (item_src_q),
      .beats_i         (item_beats_q),
      .buffer_i        (alloc_ptr_q),
      .done_o          (copy_done),
      .idle_o          (copy_idle),
      .info_req_valid_o(info_req_valid_o),
      .info_req_sb_o   (info_req_sb_o),
      .info_req_ready_i(info_req_ready_i),
      .info_rsp_valid_i(info_rsp_valid_i),
      .info_rsp_i      (info_rsp_i),
      .part_wptr_i     (part_wptr_i),
      .mask_req_valid_o(mask_req_valid_o),
      .mask_req_sb_o   (mask_req_sb_o),
      .mask_req_ready_i(mask_req_ready_i),
      .mask_rsp_valid_i(mask_rsp_valid_i),
      .mask_rsp_i      (mask_rsp_i),
      .ring_axi_req_i  (ring_axi_req_i),
      .ring_axi_rsp_o  (ring_axi_rsp_o),
      .rec_push_i      (rec_push_i),
      .rec_data_i      (rec_data_i),
      .rec_beat_i      (rec_beat_i),
      .rec_room_o      (rec_room_o),
      .rec_level_o     (rec_level_o),
      .rec_count_o     (rec_count_o),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Copy buffers and programs
  // ---------------------------------------------------------------------------

  logic                          sel_ckpt;
  logic                          lock_q;
  logic                          lock_ckpt_q;
  logic                          ckpt_ready;
  logic                          ckpt_done;
  logic                          ring_done;
  logic     [      BufWidth-1:0] done_buf;
  logic                          batch_q;
  meta_wr_t                      ckpt_meta;
  logic     [ItemCountWidth-1:0] done_prefix;

  // Copies take the buffers in turn, so the buffer at the allocation pointer
  // holds the oldest copy and the others follow in ring order. The oldest
  // waiting copy, a retry after a failed program or else the next in copy
  // order, is the first waiting buffer from the pointer on.
  logic     [      BufWidth-1:0] pick_buf;
  logic                          pick_any;
  logic     [      BufWidth-1:0] offer_buf;
  logic                          busy_any;
  logic     [      BufWidth-1:0] busy_offset;

  always_comb begin
    pick_any    = 1'b0;
    pick_buf    = alloc_ptr_q;
    busy_any    = 1'b0;
    busy_offset = '0;
    for (int step = Buffers - 1; step >= 0; step--) begin
      logic [BufWidth-1:0] candidate;
      candidate = alloc_ptr_q + BufWidth'(step);
      if (buf_state_q[candidate] == BufWait) begin
        pick_any = 1'b1;
        pick_buf = candidate;
      end
      if (buf_state_q[candidate] != BufFree) begin
        busy_any    = 1'b1;
        busy_offset = BufWidth'(step);
      end
    end
  end

  // Register the pick and its durable check, because the offer feeds the
  // allocator's intake. A pick made before a copy changed state is stale for
  // one cycle and offers nothing, so the oldest copy still goes first. The
  // durable pointer only grows, so a registered check is never too early.
  logic                pick_ready;
  logic [BufWidth-1:0] pick_buf_q;
  logic                pick_ready_q;
  logic                pick_stale_q;
  logic                buf_change;

  assign pick_ready = pick_any && seq_reached(durable_i, buf_end_q[pick_buf]);

  assign offer_buf = lock_q ? lock_buf_q : pick_buf_q;
  assign ckpt_ready = lock_q || (pick_ready_q && !pick_stale_q);
  // Offer nothing new once the block is disabled, formatting or warned of a
  // power failure. A unit already offered stays until it is taken.
  assign sel_ckpt = lock_q ? lock_ckpt_q : (!ring_meta_valid_i && ckpt_ready && enable_i && batch_q);

  always_comb begin
    ckpt_meta           = '0;
    ckpt_meta.tag       = CkptTagBase + OpTagWidth'(offer_buf);
    ckpt_meta.addr      = cfg_i.scratch_base + ScratchCkptOffset + (AddrWidth'(offer_buf) << 12);
    ckpt_meta.oob.index = buf_index_q[offer_buf];
    ckpt_meta.oob.word  = buf_label_q[offer_buf];
    unique case (buf_kind_q[offer_buf])
      CkptMap:    ckpt_meta.oob.kind = OobCkptMap;
      CkptBitmap: ckpt_meta.oob.kind = OobCkptBitmap;
      CkptSbt:    ckpt_meta.oob.kind = OobCkptSbt;
      CkptPart:   ckpt_meta.oob.kind = OobCkptPart;
      default:    ckpt_meta.oob.kind = OobCkptBbt;
    endcase
  end

  assign meta_wr_o = sel_ckpt ? ckpt_meta : ring_meta_i;
  assign meta_wr_valid_o = sel_ckpt ? ckpt_ready : ring_meta_valid_i;
  assign ring_meta_ready_o = !sel_ckpt && meta_wr_ready_i;

  assign ckpt_done = meta_done_valid_i &&
                     (meta_done_i.tag[OpTagWidth-1:BufWidth] == (OpTagWidth - BufWidth)'(1));
  assign ring_done = meta_done_valid_i && !ckpt_done;
  assign done_buf = meta_done_i.tag[BufWidth-1:0];
  assign ring_done_valid_o = ring_done;

  // Oldest item not yet on flash. Items finish out of order, but every item
  // older than the oldest busy one is done. The buffer at the allocation
  // pointer took the item queued Buffers items ago.
  logic [ItemCountWidth-1:0] items_queued;

  assign items_queued = item_count_q - ItemCountWidth'(step_q != StIdle);
  assign done_prefix  = busy_any ? items_queued - ItemCountWidth'(Buffers) + ItemCountWidth'(busy_offset) :
                                   items_queued;

  // The log reclaims on this count, so one cycle late is only conservative
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_done_o <= '0;
    end else if (restart_i) begin
      items_done_o <= '0;
    end else begin
      items_done_o <= done_prefix;
    end
  end

  // Ask for the open journal unit to be padded when an item is due, the next
  // copy in turn is taken and a waiting copy needs a record of that unit,
  // because no full unit may carry it soon. A copy that waits only for sealed
  // units asks for nothing, so later records stay in the open unit and the
  // next batch of copies shares it.
  logic next_busy;
  logic any_blocked;
  logic any_open_need;

  always_comb begin
    any_blocked   = 1'b0;
    any_open_need = 1'b0;
    for (int b = 0; b < Buffers; b++) begin
      if ((buf_state_q[b] == BufWait) && !seq_reached(durable_i, buf_end_q[b])) begin
        any_blocked = 1'b1;
      end
      if ((buf_state_q[b] == BufWait) && !seq_reached(sealed_i, buf_end_q[b])) begin
        any_open_need = 1'b1;
      end
    end
  end

  assign next_busy = (buf_state_q[alloc_ptr_q] != BufFree);
  assign pad_o     = next_busy && any_open_need && enable_i && ((credit_q != '0) || eager_i);

  // Offer copies in batches, so that they share die programs instead of each
  // being padded into one of its own. A batch opens once no new item can
  // start, and closes when no copy is left to offer. While items start without
  // credit, a batch also waits until no copy is in flight and every waiting
  // copy has its records durable, because copies of buffers that come free one
  // by one would otherwise go out one to a die program. Buffers are taken in
  // turn, so the batches settle at four copies.
  logic batch_open;
  logic any_waiting;
  logic any_sent;
  logic whole;

  always_comb begin
    any_waiting = 1'b0;
    any_sent    = 1'b0;
    for (int b = 0; b < Buffers; b++) begin
      if (buf_state_q[b] == BufWait) begin
        any_waiting = 1'b1;
      end
      if (buf_state_q[b] == BufSent) begin
        any_sent = 1'b1;
      end
    end
  end

  assign whole = next_busy && !any_sent && !any_blocked;
  assign batch_open = !enable_i || (tables_i && !tables_left) ||
                      (eager_i ? whole : (next_busy || (credit_q == '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      batch_q <= 1'b0;
    end else if (restart_i || !any_waiting) begin
      batch_q <= 1'b0;
    end else if (batch_open) begin
      batch_q <= 1'b1;
    end
  end

  assign buf_change = (step_q == StQueue) || (sel_ckpt && meta_wr_valid_o && meta_wr_ready_i) ||
                      ckpt_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_buf_q   <= '0;
      pick_ready_q <= 1'b0;
      pick_stale_q <= 1'b1;
    end else begin
      pick_buf_q   <= pick_buf;
      pick_ready_q <= pick_ready && !restart_i;
      pick_stale_q <= buf_change || restart_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= 1'b0;
      lock_ckpt_q <= 1'b0;
      alloc_ptr_q <= '0;
      lock_buf_q  <= '0;
      for (int b = 0; b < Buffers; b++) begin
        buf_state_q[b] <= BufFree;
        buf_kind_q[b]  <= CkptMap;
        buf_index_q[b] <= '0;
        buf_label_q[b] <= '0;
        buf_end_q[b]   <= '0;
      end
    end else if (restart_i) begin
      lock_q      <= 1'b0;
      alloc_ptr_q <= '0;
      for (int b = 0; b < Buffers; b++) begin
        buf_state_q[b] <= BufFree;
      end
    end else begin
      lock_q      <= meta_wr_valid_o && !meta_wr_ready_i;
      lock_ckpt_q <= sel_ckpt;
      lock_buf_q  <= offer_buf;

      // Queue the finished copy
      if (step_q == StQueue) begin
        buf_state_q[alloc_ptr_q] <= BufWait;
        buf_kind_q[alloc_ptr_q] <= item_kind_q;
        buf_index_q[alloc_ptr_q] <= item_seg_q;
        buf_label_q[alloc_ptr_q] <= label_q;
        buf_end_q[alloc_ptr_q]   <= ((item_kind_q == CkptMap) || (item_kind_q == CkptBitmap)) ? head_i :
                                    label_q;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end

      // Send in copy order once the durable pointer has passed the copy
      if (sel_ckpt && meta_wr_valid_o && meta_wr_ready_i) begin
        buf_state_q[offer_buf] <= BufSent;
      end

      if (ckpt_done) begin
        buf_state_q[done_buf] <= meta_done_i.ok ? BufFree : BufWait;
      end
    end
  end

  assign quiet_o = (step_q == StIdle) && copy_idle;

  // Tell the log that a copy is on its way: one in the sequencer, one that can
  // start, or one that waits to be offered in an open or whole batch
  logic fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= 1'b0;
    end else begin
      fill_q <= enable_i && !restart_i &&
                ((step_q != StIdle) || can_start || (pick_ready && (batch_q || whole)) ||
                 (lock_q && lock_ckpt_q));
    end
  end

  assign fill_o = fill_q;

  // Report the format's copies on flash
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tables_done_o <= 1'b0;
    end else begin
      tables_done_o <= tables_i && !restart_i && !tables_left && (step_q == StIdle) && !busy_any;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{mapc_rsp_i, item_sub_q, meta_done_i.ppa};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_meta_handshake, meta_wr_valid_o, meta_wr_ready_i, meta_wr_o)
  `MW_ASSERT_HANDSHAKE(a_mapc_handshake, mapc_valid_o, mapc_ready_i, mapc_req_o)
  `MW_ASSERT(a_done_sent, ckpt_done |-> (buf_state_q[done_buf] == BufSent))
  `MW_ASSERT(a_sent_durable, (sel_ckpt && meta_wr_valid_o) |-> seq_reached(durable_i,
                                                                           buf_end_q[offer_buf]))
  `MW_ASSERT(a_offer_waiting, (sel_ckpt && meta_wr_valid_o) |-> (buf_state_q[offer_buf] == BufWait))
  `MW_ASSERT(a_offer_oldest, (!lock_q && sel_ckpt && meta_wr_valid_o) |-> (offer_buf == pick_buf))
  `MW_ASSERT(a_pad_open_records, pad_o |-> !seq_reached(sealed_i, head_i))
  `MW_ASSERT(a_label_before_end, (buf_state_q[offer_buf] == BufWait) |-> seq_reached(
                                 buf_end_q[offer_buf], buf_label_q[offer_buf]))
  `MW_ASSERT(
      a_hold_quiet,
      ((step_q == StCopy) && (item_kind_q == CkptSbt || item_kind_q == CkptPart)) |-> upd_idle_i)
  `MW_ASSERT(
      a_event_hold_step,
      event_hold_q == (((step_q == StQuiet) || (step_q == StCopy)) && (item_kind_q == CkptSbt)))
  // A record dropped at a power failure lets its table write go ahead
  `MW_ASSERT(a_event_quiet,
             ((step_q == StCopy) && (item_kind_q == CkptSbt) && !pf_active_i) |-> !event_owed_i)
  `MW_COVER(c_eager_item, start && (credit_q == '0))
  `MW_COVER(c_event_owed_label, event_hold_q && (step_q == StQuiet) && event_owed_i)

endmodule
