// Map cache

module mw_mapc
  import mw_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            invalidate_i,
    input  mapc_req_t  [NumMapcClients-1:0] req_i,
    input  logic       [NumMapcClients-1:0] req_valid_i,
    output logic       [NumMapcClients-1:0] req_ready_o,
    output mapc_rsp_t  [NumMapcClients-1:0] rsp_o,
    output logic       [NumMapcClients-1:0] rsp_valid_o,
    output axi_req_t                        axi_req_o,
    input  axi_rsp_t                        axi_rsp_i,
    output mapc_stat_t                      stat_o
);

  `include "mw_assert.svh"

  localparam int unsigned FillIdWidth = AxiIdWidth - AxiClientIdWidth;
  localparam int unsigned RamIndexWidth = MapcSetWidth + MapcWayWidth;
  localparam int unsigned WordsPerLine = MapcLineBits / 32;

  typedef enum logic [1:0] {
    TailNone     = 2'd0,
    TailExec     = 2'd1,
    TailCapture  = 2'd2,
    TailCleanRsp = 2'd3
  } tail_e;

  typedef struct packed {
    tail_e                   kind;
    mapc_set_state_t         state;
    mapc_entry_t             entry;
    logic [MapcSetWidth-1:0] set;
    logic [MapcWayWidth-1:0] way;
    logic [MapcWbWidth-1:0]  wb_index;
  } tail_t;

  function automatic logic modifies(input mapc_op_e op);
    return (op == MapcWrite) || (op == MapcCas) || (op == MapcSetBit) || (op == MapcClrBit);
  endfunction

  function automatic logic [1:0] plru_victim(input logic [2:0] bits);
    return bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers and shared nets
  // ---------------------------------------------------------------------------

  logic s0_valid;
  mapc_lookup_t s0;
  logic s1_valid_q;
  mapc_lookup_t s1_q;
  logic s1_modify_q;
  logic s2_valid_q;
  tail_t s2_q;

  mapc_set_state_t state1;
  mapc_set_state_t state_new;
  logic state_update;
  logic sweep;

  logic [MapcWays-1:0][MapcTagWidth-1:0] tag_rdata;
  logic [MapcLineBits-1:0] ram_rdata;
  logic alive;
  logic clean_busy;

  // MSHR nets
  logic [MapcMshrs-1:0] mshr_match;
  logic [MapcWays-1:0] mshr_lock;
  logic [MapcMshrWidth:0] mshr_free_count;
  logic [MapcEntryWidth:0] entry_free_count;
  logic mshr_idle;
  logic mshr_alloc;
  logic mshr_append;
  logic [MapcMshrWidth-1:0] mshr_append_index;
  logic mshr_victim;
  logic retry_valid;
  logic [MapcMshrWidth-1:0] retry_index;
  logic retry_take;
  logic replay_valid;
  logic [MapcMshrWidth-1:0] replay_index;
  mapc_entry_t replay_entry;
  logic replay_take;
  logic [FillIdWidth-1:0] beat_id;
  logic [MapcMshrWidth-1:0] beat_index;
  logic pick_fill;
  logic [MapcLineWidth-1:0] pick_line;
  logic [MapcWayWidth-1:0] pick_way;
  logic beat_last_take;
  logic fill_done;

  // Write-back nets
  logic [MapcWbEntries-1:0] wb_match;
  logic wb_full;
  logic wb_alloc;
  logic [MapcLineWidth-1:0] wb_alloc_line;
  logic [MapcWbWidth-1:0] wb_alloc_index;
  logic [MapcWbEntries-1:0] wb_done;
  logic wb_b_ready;

  // Clean engine nets
  logic clean_done;
  logic [MapcWbEntries-1:0] clean_new_wait;

  // ---------------------------------------------------------------------------
  // Stage 0: fill beats, replays, victim retries, clean engine, clients
  // ---------------------------------------------------------------------------

  mw_mapc_front u_front (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_i             (req_i),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (req_ready_o),
      .alive_o           (alive),
      .r_i               (axi_rsp_i.r),
      .r_valid_i         (axi_rsp_i.r_valid),
      .r_ready_o         (axi_req_o.r_ready),
      .s1_valid_i        (s1_valid_q),
      .s1_kind_i         (s1_q.kind),
      .s1_modify_i       (s1_modify_q),
      .sweep_i           (sweep),
      .mshr_free_count_i (mshr_free_count),
      .entry_free_count_i(entry_free_count),
      .replay_valid_i    (replay_valid),
      .replay_index_i    (replay_index),
      .replay_entry_i    (replay_entry),
      .replay_take_o     (replay_take),
      .retry_valid_i     (retry_valid),
      .retry_index_i     (retry_index),
      .retry_take_o      (retry_take),
      .beat_id_o         (beat_id),
      .beat_index_i      (beat_index),
      .pick_fill_o       (pick_fill),
      .pick_line_i       (pick_line),
      .pick_way_i        (pick_way),
      .beat_last_take_o  (beat_last_take),
      .clean_done_i      (clean_done),
      .clean_wait_i      (clean_new_wait),
      .wb_done_i         (wb_done),
      .clean_busy_o      (clean_busy),
      .s0_valid_o        (s0_valid),
      .s0_o              (s0)
  );

  // Read the tags of every way
  logic [MapcWays-1:0] tag_we;

  for (genvar w = 0; w < MapcWays; w++) begin : g_tag
    mw_ram_1r1w #(
        .Depth(MapcSets),
        .Width(MapcTagWidth)
    ) u_tag (
        .clk_i  (clk_i),
        .we_i   (tag_we[w]),
        .waddr_i(s1_q.line[MapcSetWidth-1:0]),
        .wdata_i(s1_q.line[MapcLineWidth-1:MapcSetWidth]),
        .re_i   (s0_valid),
        .raddr_i(s0.line[MapcSetWidth-1:0]),
        .rdata_o(tag_rdata[w])
    );
  end

  logic s0_request;
  logic s0_modify;

  assign s0_request = (s0.kind == MapcKindClient) || (s0.kind == MapcKindReplay);
  assign s0_modify  = s0_request && modifies(s0.entry.op);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_modify_q <= 1'b0;
      s1_q <= '0;
    end else begin
      s1_valid_q  <= s0_valid;
      s1_modify_q <= s0_valid && s0_modify;
      if (s0_valid) begin
        s1_q <= s0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: tag compare, miss handling, data RAM read or fill write
  // ---------------------------------------------------------------------------

  logic [MapcSetWidth-1:0] set1;
  logic [MapcTagWidth-1:0] tag1;
  logic [MapcWays-1:0] set_valid;
  logic [MapcWays-1:0] set_dirty;
  logic [2:0] set_plru;
  logic [MapcWays-1:0] tag_hit;
  logic hit;
  logic [MapcWayWidth-1:0] hit_way;
  logic hit_dirty;
  logic mshr_hit;

  assign set1 = s1_q.line[MapcSetWidth-1:0];
  assign tag1 = s1_q.line[MapcLineWidth-1:MapcSetWidth];
  assign set_valid = state1.valid;
  assign set_dirty = state1.dirty;
  assign set_plru = state1.plru;
  assign mshr_hit = (mshr_match != '0);

  // Compare only with an operation in stage 1. The tag and state read registers
  // hold their last read, which is undefined after a read that met a write and is
  // covered by the forwarding register for one cycle only.
  always_comb begin
    hit_way = '0;
    for (int w = 0; w < MapcWays; w++) begin
      tag_hit[w] = s1_valid_q && set_valid[w] && (tag_rdata[w] == tag1);
      if (tag_hit[w]) begin
        hit_way = MapcWayWidth'(w);
      end
    end
  end

  assign hit = (tag_hit != '0);
  assign hit_dirty = set_dirty[hit_way];

  always_comb begin
    mshr_append_index = '0;
    for (int m = 0; m < MapcMshrs; m++) begin
      if (mshr_match[m]) begin
        mshr_append_index = MapcMshrWidth'(m);
      end
    end
  end

  // Choose a free way first, then the pseudo-LRU way, then any unlocked way
  logic [MapcWays-1:0] way_open;
  logic [MapcWays-1:0] way_free;
  logic victim_found;
  logic [MapcWayWidth-1:0] victim_way;
  logic [MapcWayWidth-1:0] plru_way;
  logic [MapcWayWidth-1:0] first_open;
  logic [MapcWayWidth-1:0] first_free;
  logic victim_dirty;
  logic victim_ok;
  logic [MapcLineWidth-1:0] victim_line;

  assign way_open = ~mshr_lock;
  assign way_free = ~set_valid & way_open;
  assign plru_way = plru_victim(set_plru);

  always_comb begin
    first_open = '0;
    first_free = '0;
    for (int w = MapcWays - 1; w >= 0; w--) begin
      if (way_open[w]) begin
        first_open = MapcWayWidth'(w);
      end
      if (way_free[w]) begin
        first_free = MapcWayWidth'(w);
      end
    end
  end

  always_comb begin
    victim_found = (way_open != '0);
    if (way_free != '0) begin
      victim_way = first_free;
    end else if (way_open[plru_way]) begin
      victim_way = plru_way;
    end else begin
      victim_way = first_open;
    end
  end

  assign victim_dirty = set_valid[victim_way] && set_dirty[victim_way];
  assign victim_ok = victim_found && !(victim_dirty && wb_full);
  assign victim_line = {tag_rdata[victim_way], set1};

  // Decide what the stage 1 operation does
  logic is_client;
  logic client_append;
  logic client_hit;
  logic client_miss;
  logic is_replay;
  logic is_victim;
  logic is_clean;
  logic is_fill;
  logic evict;
  logic evict_dirty;
  logic exec;
  logic [MapcWayWidth-1:0] exec_way;
  logic clean_write;
  logic clean_retry;

  assign is_client = s1_valid_q && (s1_q.kind == MapcKindClient);
  assign is_replay = s1_valid_q && (s1_q.kind == MapcKindReplay);
  assign is_victim = s1_valid_q && (s1_q.kind == MapcKindVictim);
  assign is_clean = s1_valid_q && (s1_q.kind == MapcKindClean);
  assign is_fill = s1_valid_q && (s1_q.kind == MapcKindFill);

  assign client_append = is_client && mshr_hit;
  assign client_hit = is_client && !mshr_hit && hit;
  assign client_miss = is_client && !mshr_hit && !hit;

  assign evict = (client_miss || is_victim) && victim_ok;
  assign evict_dirty = evict && victim_dirty;

  assign exec = client_hit || is_replay;
  assign exec_way = is_replay ? s1_q.way : hit_way;

  // A line with a miss pending is cleaned once its queue has drained
  assign clean_retry = is_clean && (mshr_hit || (hit && hit_dirty && wb_full));
  assign clean_write = is_clean && !mshr_hit && hit && hit_dirty && !wb_full;
  assign clean_done = is_clean && !clean_retry;

  assign mshr_alloc = client_miss;
  assign stat_o.hit = client_hit;
  assign stat_o.miss = client_miss || client_append;
  assign mshr_append = client_append;
  assign mshr_victim = is_victim && victim_ok;
  assign fill_done = is_fill && s1_q.last;

  assign wb_alloc = evict_dirty || clean_write;
  assign wb_alloc_line = evict_dirty ? victim_line : s1_q.line;

  always_comb begin
    tag_we = '0;
    tag_we[victim_way] = evict;
  end

  // ---------------------------------------------------------------------------
  // Data RAM port shared by stage 1 reads, fill beats and stage 2 word writes
  // ---------------------------------------------------------------------------

  logic s2_write;
  logic s2_store;
  logic [31:0] s2_new_word;
  logic ram_req;
  logic ram_we;
  logic [RamIndexWidth-1:0] ram_addr;
  logic [MapcLineBits-1:0] ram_wdata;
  logic [MapcLineBits-1:0] ram_wmask;
  logic s1_ram_use;
  logic [MapcWayWidth-1:0] read_way;

  assign s1_ram_use = s1_valid_q && (s1_q.kind != MapcKindCleanRsp);

  always_comb begin
    if (is_fill || is_replay) begin
      read_way = s1_q.way;
    end else if (is_clean || (is_client && hit)) begin
      read_way = hit_way;
    end else begin
      read_way = victim_way;
    end
  end

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = {set1, read_way};
    ram_wdata = {(MapcLineBits / AxiDataWidth) {s1_q.beat}};
    ram_wmask = '0;
    if (s2_store) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = {s2_q.set, s2_q.way};
      ram_wdata = {WordsPerLine{s2_new_word}};
      ram_wmask[s2_q.entry.word*32+:32] = '1;
    end else if (s1_ram_use) begin
      ram_req = 1'b1;
      ram_we  = is_fill;
      if (s1_q.half) begin
        ram_wmask[MapcLineBits-1:AxiDataWidth] = '1;
      end else begin
        ram_wmask[AxiDataWidth-1:0] = '1;
      end
    end
  end

  mw_ram_1p #(
      .Depth(MapcSets * MapcWays),
      .Width(MapcLineBits)
  ) u_data (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_q <= '0;
    end else begin
      s2_valid_q <= exec || wb_alloc || (s1_valid_q && (s1_q.kind == MapcKindCleanRsp));
      s2_q.entry <= s1_q.entry;
      s2_q.state <= state_new;
      s2_q.set <= set1;
      s2_q.way <= exec_way;
      s2_q.wb_index <= wb_alloc_index;
      if (exec) begin
        s2_q.kind <= TailExec;
      end else if (wb_alloc) begin
        s2_q.kind <= TailCapture;
      end else if (s1_valid_q && (s1_q.kind == MapcKindCleanRsp)) begin
        s2_q.kind <= TailCleanRsp;
      end else begin
        s2_q.kind <= TailNone;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: word operation and response
  // ---------------------------------------------------------------------------

  logic s2_exec;

  assign s2_exec  = s2_valid_q && (s2_q.kind == TailExec);

  // Steer the data RAM from stage 2's registers alone
  // Every modifying operation takes the port in stage 2, and a CAS that fails
  // writes its old word back. The CAS compare then reaches only the write data,
  // not the address, mask or enables of the macro.
  assign s2_store = s2_exec && modifies(s2_q.entry.op);

  mw_mapc_word u_word (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .exec_i     (s2_exec),
      .clean_rsp_i(s2_valid_q && (s2_q.kind == TailCleanRsp)),
      .entry_i    (s2_q.entry),
      .line_i     (ram_rdata),
      .write_o    (s2_write),
      .new_word_o (s2_new_word),
      .rsp_o      (rsp_o),
      .rsp_valid_o(rsp_valid_o)
  );

  // ---------------------------------------------------------------------------
  // Set state
  // ---------------------------------------------------------------------------

  assign state_update = evict || exec || fill_done || clean_write;

  mw_mapc_set u_set (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .invalidate_i (invalidate_i),
      .read_i       (s0_valid),
      .read_set_i   (s0.line[MapcSetWidth-1:0]),
      .set_i        (set1),
      .state_o      (state1),
      .update_i     (state_update),
      .evict_i      (evict),
      .victim_way_i (victim_way),
      .exec_i       (exec),
      .exec_way_i   (exec_way),
      .fill_done_i  (fill_done),
      .fill_way_i   (s1_q.way),
      .clean_write_i(clean_write),
      .hit_way_i    (hit_way),
      .state_new_o  (state_new),
      .mark_i       (s2_write),
      .mark_set_i   (s2_q.set),
      .mark_way_i   (s2_q.way),
      .mark_state_i (s2_q.state),
      .sweep_o      (sweep)
  );

  // Write-back entries the clean engine waits for
  always_comb begin
    clean_new_wait = '0;
    if (is_clean) begin
      clean_new_wait = wb_match;
    end
    if (clean_write) begin
      clean_new_wait[wb_alloc_index] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Miss registers and write-back buffer
  // ---------------------------------------------------------------------------

  mw_mapc_mshr u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_line_i     (s1_q.line),
      .lookup_match_o    (mshr_match),
      .lookup_lock_o     (mshr_lock),
      .free_count_o      (mshr_free_count),
      .entry_free_count_o(entry_free_count),
      .idle_o            (mshr_idle),
      .alloc_i           (mshr_alloc),
      .alloc_has_way_i   (victim_ok),
      .alloc_way_i       (victim_way),
      .alloc_wait_i      (wb_match & ~wb_done),
      .append_i          (mshr_append),
      .append_index_i    (mshr_append_index),
      .entry_i           (s1_q.entry),
      .victim_i          (mshr_victim),
      .victim_index_i    (s1_q.mshr),
      .victim_way_i      (victim_way),
      .retry_valid_o     (retry_valid),
      .retry_index_o     (retry_index),
      .retry_take_i      (retry_take),
      .replay_valid_o    (replay_valid),
      .replay_index_o    (replay_index),
      .replay_entry_o    (replay_entry),
      .replay_pop_i      (replay_take),
      .beat_id_i         (beat_id),
      .beat_index_o      (beat_index),
      .pick_fill_i       (pick_fill),
      .pick_line_o       (pick_line),
      .pick_way_o        (pick_way),
      .beat_last_take_i  (beat_last_take),
      .fill_done_i       (fill_done),
      .fill_index_i      (s1_q.mshr),
      .wb_done_i         (wb_done),
      .ar_o              (axi_req_o.ar),
      .ar_valid_o        (axi_req_o.ar_valid),
      .ar_ready_i        (axi_rsp_i.ar_ready)
  );

  mw_mapc_wb u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_line_i  (s1_q.line),
      .lookup_match_o (wb_match),
      .full_o         (wb_full),
      .alloc_i        (wb_alloc),
      .alloc_line_i   (wb_alloc_line),
      .alloc_index_o  (wb_alloc_index),
      .capture_i      (s2_valid_q && (s2_q.kind == TailCapture)),
      .capture_index_i(s2_q.wb_index),
      .capture_data_i (ram_rdata),
      .done_o         (wb_done),
      .aw_o           (axi_req_o.aw),
      .aw_valid_o     (axi_req_o.aw_valid),
      .aw_ready_i     (axi_rsp_i.aw_ready),
      .w_o            (axi_req_o.w),
      .w_valid_o      (axi_req_o.w_valid),
      .w_ready_i      (axi_rsp_i.w_ready),
      .b_i            (axi_rsp_i.b),
      .b_valid_i      (axi_rsp_i.b_valid),
      .b_ready_o      (wb_b_ready)
  );

  assign axi_req_o.b_ready = wb_b_ready && alive;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // A tag word written in the cycle it was read is undefined. It is never used,
  // because the way is evicted (invalid in the forwarded state) and locked by its MSHR.
  logic [MapcWays-1:0] tag_collide_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_collide_q <= '0;
    end else begin
      for (int w = 0; w < MapcWays; w++) begin
        tag_collide_q[w] <= tag_we[w] && s0_valid &&
                            (s0.line[MapcSetWidth-1:0] == s1_q.line[MapcSetWidth-1:0]);
      end
    end
  end

  for (genvar w = 0; w < MapcWays; w++) begin : g_tag_check
    `MW_ASSERT(a_collided_tag_unused,
               tag_collide_q[w] |-> !set_valid[w] && mshr_lock[w] && !(evict && (victim_way == w)))
  end

  `MW_ASSERT(a_ram_port, !(s2_store && s1_ram_use))
  `MW_ASSERT(a_bubble_after_modify, !(s2_store && s1_valid_q))
  `MW_ASSERT(a_store_covers_write, s2_write |-> s2_store)
  `MW_ASSERT(a_hit_without_miss, !(exec && is_client && mshr_hit))
  `MW_ASSERT(a_single_hit, $onehot0(tag_hit))
  `MW_ASSERT(a_replay_hits, !(is_replay && !set_valid[s1_q.way]))
  `MW_ASSERT(a_alloc_room, !(mshr_alloc && (mshr_free_count == '0)))
  `MW_ASSERT(a_entry_room, !((mshr_alloc || mshr_append) && (entry_free_count == '0)))
  `MW_ASSERT(a_invalidate_idle, !(invalidate_i && (!mshr_idle || clean_busy || s1_valid_q)))
  `MW_ASSERT(a_sweep_quiet, !(sweep && (s1_valid_q || s2_valid_q)))
  `MW_ASSERT(a_fill_locked, !(is_fill && !mshr_lock[s1_q.way]))
  `MW_COVER(c_append, mshr_append)
  `MW_COVER(c_evict_dirty, evict_dirty)
  `MW_COVER(c_victim_retry, mshr_victim)
  `MW_COVER(c_clean_retry, clean_retry)
  `MW_COVER(c_wait_writeback, mshr_alloc && ((wb_match & ~wb_done) != '0))
  `MW_COVER(c_tag_collision, |tag_collide_q)

endmodule
