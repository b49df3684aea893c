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
  localparam int unsigned FillIds = 1 << FillIdWidth;
  localparam int unsigned RamIndexWidth = MapcSetWidth + MapcWayWidth;
  localparam int unsigned WordsPerLine = MapcLineBits / 32;
  localparam int unsigned CleanCountWidth = 32;

  typedef enum logic [2:0] {
    KindFill     = 3'd0,
    KindClient   = 3'd1,
    KindReplay   = 3'd2,
    KindVictim   = 3'd3,
    KindClean    = 3'd4,
    KindCleanRsp = 3'd5
  } kind_e;

  typedef enum logic [1:0] {
    TailNone     = 2'd0,
    TailExec     = 2'd1,
    TailCapture  = 2'd2,
    TailCleanRsp = 2'd3
  } tail_e;

  typedef struct packed {
    logic [FillIdWidth-1:0]  id;
    logic [AxiDataWidth-1:0] data;
    logic                    last;
  } beat_t;

  // Operation in flight through the lookup stages
  typedef struct packed {
    kind_e                    kind;
    logic [MapcLineWidth-1:0] line;
    mapc_entry_t              entry;
    logic [MapcMshrWidth-1:0] mshr;
    logic [MapcWayWidth-1:0]  way;
    logic [AxiDataWidth-1:0]  beat;
    logic                     half;
    logic                     last;
  } lookup_t;

  typedef struct packed {
    logic [MapcWays-1:0] valid;
    logic [MapcWays-1:0] dirty;
    logic [2:0]          plru;
  } set_state_t;

  typedef struct packed {
    tail_e                   kind;
    set_state_t              state;
    mapc_entry_t             entry;
    logic [MapcSetWidth-1:0] set;
    logic [MapcWayWidth-1:0] way;
    logic [MapcWbWidth-1:0]  wb_index;
  } tail_t;

  function automatic logic modifies(input mapc_op_e op);
    return (op == MapcWrite) || (op == MapcCas) || (op == MapcSetBit) || (op == MapcClrBit);
  endfunction

  // Tree pseudo-LRU. Bit 0 points at the older half, bits 1 and 2 at the older way of each half.
  function automatic logic [2:0] plru_touch(input logic [2:0] bits, input logic [1:0] way);
    logic [2:0] result;
    result = bits;
    result[0] = !way[1];
    if (way[1]) begin
      result[2] = !way[0];
    end else begin
      result[1] = !way[0];
    end
    return result;
  endfunction

  function automatic logic [1:0] plru_victim(input logic [2:0] bits);
    return bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
  endfunction

  // ---------------------------------------------------------------------------
  // Valid, dirty and pseudo-LRU bits of each set
  // ---------------------------------------------------------------------------

  set_state_t state_rdata;
  set_state_t state1;
  set_state_t state_new;
  set_state_t state_wdata;
  set_state_t forward_state_q;
  logic state_we;
  logic [MapcSetWidth-1:0] state_waddr;
  logic forward_valid_q;
  logic [MapcSetWidth-1:0] forward_set_q;
  logic sweep_q;
  logic [MapcSetWidth-1:0] sweep_index_q;
  logic state_update;

  // ---------------------------------------------------------------------------
  // Stage registers and shared nets
  // ---------------------------------------------------------------------------

  logic s1_valid_q;
  lookup_t s1_q;
  logic s1_modify_q;
  logic s2_valid_q;
  tail_t s2_q;

  logic [MapcWays-1:0][MapcTagWidth-1:0] tag_rdata;
  logic [MapcLineBits-1:0] ram_rdata;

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
  logic [MapcLineWidth-1:0] retry_line;
  logic replay_valid;
  logic [MapcMshrWidth-1:0] replay_index;
  logic [MapcLineWidth-1:0] replay_line;
  logic [MapcWayWidth-1:0] replay_way;
  mapc_entry_t replay_entry;
  logic [MapcMshrWidth-1:0] beat_index;
  logic [MapcLineWidth-1:0] beat_line;
  logic [MapcWayWidth-1:0] beat_way;
  logic fill_done;

  // Write-back nets
  logic [MapcWbEntries-1:0] wb_match;
  logic wb_full;
  logic wb_alloc;
  logic [MapcLineWidth-1:0] wb_alloc_line;
  logic [MapcWbWidth-1:0] wb_alloc_index;
  logic [MapcWbEntries-1:0] wb_done;
  logic wb_b_ready;

  // ---------------------------------------------------------------------------
  // Stage 0: fill beats, replays, victim retries, clean engine, clients
  // ---------------------------------------------------------------------------

  beat_t beat_in;
  beat_t beat;
  logic beat_valid;
  logic beat_full;
  logic [FillIds-1:0] beat_half_q;

  assign beat_in.id   = axi_rsp_i.r.id[FillIdWidth-1:0];
  assign beat_in.data = axi_rsp_i.r.data;
  assign beat_in.last = axi_rsp_i.r.last;

  logic take_fill;
  logic take_replay;
  logic take_retry;
  logic take_clean;
  logic take_clean_rsp;
  logic client_slot;
  logic can_enter;
  logic alive_q;

  // Clean engine state
  logic clean_busy_q;
  logic [MapcLineWidth-1:0] clean_line_q;
  logic [CleanCountWidth-1:0] clean_left_q;
  logic clean_more_q;
  logic [MapcClientWidth-1:0] clean_client_q;
  logic [MapcIdWidth-1:0] clean_id_q;
  logic [MapcWbEntries-1:0] clean_wait_q;
  logic clean_in_s1;
  logic others_first;
  logic [NumMapcClients-1:0] eligible;
  logic client_ready;
  logic fill_first;
  logic retry_go;
  logic clean_issue;
  logic clean_finish;

  logic beat_empty;
  // Occupancy is not needed beyond empty and full
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] beat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mw_fifo #(
      .Width($bits(beat_t)),
      .Depth(2)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (axi_rsp_i.r_valid && axi_req_o.r_ready),
      .data_i (beat_in),
      .pop_i  (take_fill),
      .data_o (beat),
      .empty_o(beat_empty),
      .full_o (beat_full),
      .count_o(beat_count)
  );

  assign beat_valid = !beat_empty;

  // A modifying operation writes the data RAM in stage 2, so nothing may enter behind it
  assign can_enter = !s1_modify_q && !sweep_q;

  assign clean_in_s1 = s1_valid_q && (s1_q.kind == KindClean);

  // Retry one victim search at a time, so a way is never given twice
  assign retry_go = retry_valid && !(s1_valid_q && (s1_q.kind == KindVictim));
  assign clean_issue = clean_busy_q && clean_more_q && !clean_in_s1;
  assign clean_finish = clean_busy_q && !clean_more_q && !clean_in_s1 && (clean_wait_q == '0);

  // A fill beat gives way to a waiting client until the beat buffer is full
  assign others_first = replay_valid || retry_go || clean_issue || clean_finish;
  assign client_ready = alive_q && (eligible != '0) && !others_first;
  assign fill_first = beat_valid && (beat_full || !client_ready);

  assign take_fill = can_enter && fill_first;
  assign take_replay = can_enter && !fill_first && replay_valid;
  assign take_retry = can_enter && !fill_first && !replay_valid && retry_go;
  assign take_clean = can_enter && !fill_first && !replay_valid && !retry_go && clean_issue;
  assign take_clean_rsp = can_enter && !fill_first && !replay_valid && !retry_go && clean_finish;
  assign client_slot = alive_q && can_enter && !fill_first && !others_first;

  // Accept nothing until the first clock edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Admit a client only if the request in stage 1 leaves room for it
  logic s1_client;
  logic client_room;
  logic [NumMapcClients-1:0] grant;
  logic grant_any;
  logic [MapcClientWidth-1:0] grant_client;
  mapc_req_t grant_req;
  logic grant_clean;

  assign s1_client = s1_valid_q && (s1_q.kind == KindClient);
  assign client_room = (mshr_free_count > (MapcMshrWidth + 1)'(s1_client))
                       && (entry_free_count > (MapcEntryWidth + 1)'(s1_client));

  always_comb begin
    for (int c = 0; c < NumMapcClients; c++) begin
      eligible[c] = req_valid_i[c] && ((req_i[c].op == MapcClean) ? !clean_busy_q : client_room);
    end
  end

  always_comb begin
    grant = '0;
    grant_any = 1'b0;
    grant_client = '0;
    for (int c = NumMapcClients - 1; c >= 0; c--) begin
      if (eligible[c] && client_slot) begin
        grant = NumMapcClients'(1) << c;
        grant_any = 1'b1;
        grant_client = MapcClientWidth'(c);
      end
    end
  end

  assign req_ready_o = grant;
  assign grant_req   = req_i[grant_client];
  assign grant_clean = grant_any && (grant_req.op == MapcClean);

  // Form the stage 0 operation
  logic s0_valid;
  lookup_t s0;

  always_comb begin
    s0 = '0;
    s0_valid = 1'b1;
    if (take_fill) begin
      s0.kind = KindFill;
      s0.line = beat_line;
      s0.mshr = beat_index;
      s0.way  = beat_way;
      s0.beat = beat.data;
      s0.half = beat_half_q[beat.id];
      s0.last = beat.last;
    end else if (take_replay) begin
      s0.kind  = KindReplay;
      s0.line  = replay_line;
      s0.entry = replay_entry;
      s0.mshr  = replay_index;
      s0.way   = replay_way;
    end else if (take_retry) begin
      s0.kind = KindVictim;
      s0.line = retry_line;
      s0.mshr = retry_index;
    end else if (take_clean) begin
      s0.kind = KindClean;
      s0.line = clean_line_q;
    end else if (take_clean_rsp) begin
      s0.kind = KindCleanRsp;
      s0.entry.client = clean_client_q;
      s0.entry.id = clean_id_q;
      s0.entry.op = MapcClean;
    end else begin
      s0.kind = KindClient;
      s0.line = grant_req.addr[AddrWidth-1:MapcOffsetWidth];
      s0.entry.op = grant_req.op;
      s0.entry.id = grant_req.id;
      s0.entry.client = grant_client;
      s0.entry.word = grant_req.addr[MapcOffsetWidth-1:2];
      s0.entry.wdata = grant_req.wdata;
      s0.entry.expected = grant_req.expected;
      s0_valid = grant_any && !grant_clean;
    end
  end

  // Track the half of each fill burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_half_q <= '0;
    end else if (take_fill) begin
      beat_half_q[beat.id] <= !beat.last;
    end
  end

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

  mw_ram_1r1w #(
      .Depth(MapcSets),
      .Width($bits(set_state_t))
  ) u_state (
      .clk_i  (clk_i),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (s0_valid),
      .raddr_i(s0.line[MapcSetWidth-1:0]),
      .rdata_o(state_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_modify_q <= 1'b0;
      s1_q <= '0;
    end else begin
      s1_valid_q <= s0_valid;
      s1_modify_q <= s0_valid && ((s0.kind == KindClient) || (s0.kind == KindReplay)) && modifies(
          s0.entry.op
      );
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
  // Take the set state written in the read cycle from the forward register
  assign state1 = (forward_valid_q && (forward_set_q == set1)) ? forward_state_q : state_rdata;
  assign set_valid = state1.valid;
  assign set_dirty = state1.dirty;
  assign set_plru = state1.plru;
  assign mshr_hit = (mshr_match != '0);

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < MapcWays; w++) begin
      tag_hit[w] = set_valid[w] && (tag_rdata[w] == tag1);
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
  logic clean_done;

  assign is_client = s1_valid_q && (s1_q.kind == KindClient);
  assign is_replay = s1_valid_q && (s1_q.kind == KindReplay);
  assign is_victim = s1_valid_q && (s1_q.kind == KindVictim);
  assign is_clean = s1_valid_q && (s1_q.kind == KindClean);
  assign is_fill = s1_valid_q && (s1_q.kind == KindFill);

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
  logic [31:0] s2_new_word;
  logic ram_req;
  logic ram_we;
  logic [RamIndexWidth-1:0] ram_addr;
  logic [MapcLineBits-1:0] ram_wdata;
  logic [MapcLineBits-1:0] ram_wmask;
  logic s1_ram_use;
  logic [MapcWayWidth-1:0] read_way;

  assign s1_ram_use = s1_valid_q && (s1_q.kind != KindCleanRsp);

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
    if (s2_write) begin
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
      s2_valid_q <= exec || wb_alloc || (s1_valid_q && (s1_q.kind == KindCleanRsp));
      s2_q.entry <= s1_q.entry;
      s2_q.state <= state_new;
      s2_q.set <= set1;
      s2_q.way <= exec_way;
      s2_q.wb_index <= wb_alloc_index;
      if (exec) begin
        s2_q.kind <= TailExec;
      end else if (wb_alloc) begin
        s2_q.kind <= TailCapture;
      end else if (s1_valid_q && (s1_q.kind == KindCleanRsp)) begin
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
  logic [31:0] old_word;
  logic cas_match;
  logic s2_modify;
  logic [31:0] bit_mask;

  assign s2_exec   = s2_valid_q && (s2_q.kind == TailExec);
  assign old_word  = ram_rdata[s2_q.entry.word*32+:32];
  assign cas_match = (old_word == s2_q.entry.expected);
  assign bit_mask  = 32'd1 << s2_q.entry.wdata[4:0];

  always_comb begin
    s2_new_word = old_word;
    s2_modify   = 1'b0;
    unique case (s2_q.entry.op)
      MapcWrite: begin
        s2_new_word = s2_q.entry.wdata;
        s2_modify   = 1'b1;
      end
      MapcCas: begin
        s2_new_word = s2_q.entry.wdata;
        s2_modify   = cas_match;
      end
      MapcSetBit: begin
        s2_new_word = old_word | bit_mask;
        s2_modify   = 1'b1;
      end
      MapcClrBit: begin
        s2_new_word = old_word & ~bit_mask;
        s2_modify   = 1'b1;
      end
      default: begin
        s2_new_word = old_word;
        s2_modify   = 1'b0;
      end
    endcase
  end

  assign s2_write = s2_exec && s2_modify;

  // Answer one client per cycle
  logic rsp_fire;
  mapc_rsp_t rsp_d;
  mapc_rsp_t rsp_q;
  logic [NumMapcClients-1:0] rsp_valid_q;

  assign rsp_fire = s2_valid_q && ((s2_q.kind == TailExec) || (s2_q.kind == TailCleanRsp));

  always_comb begin
    rsp_d.id = s2_q.entry.id;
    rsp_d.rdata = (s2_q.kind == TailExec) ? old_word : '0;
    rsp_d.ok = (s2_q.kind == TailExec) && (s2_q.entry.op == MapcCas) ? cas_match : 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (rsp_fire) begin
        rsp_q <= rsp_d;
        rsp_valid_q[s2_q.entry.client] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumMapcClients; c++) begin : g_rsp
    assign rsp_o[c] = rsp_q;
  end
  assign rsp_valid_o = rsp_valid_q;

  // ---------------------------------------------------------------------------
  // Set state updates
  // ---------------------------------------------------------------------------

  always_comb begin
    state_new = state1;
    if (evict) begin
      state_new.valid[victim_way] = 1'b0;
      state_new.dirty[victim_way] = 1'b0;
      state_new.plru = plru_touch(set_plru, victim_way);
    end
    if (exec) begin
      state_new.plru = plru_touch(set_plru, exec_way);
    end
    if (fill_done) begin
      state_new.valid[s1_q.way] = 1'b1;
    end
    if (clean_write) begin
      state_new.dirty[hit_way] = 1'b0;
    end
  end

  assign state_update = evict || exec || fill_done || clean_write;

  // Write one set per cycle, the sweep first, then a stage 2 dirty mark, then a stage 1 update
  always_comb begin
    state_we = 1'b1;
    state_waddr = set1;
    state_wdata = state_new;
    if (sweep_q) begin
      state_waddr = sweep_index_q;
      state_wdata = '0;
    end else if (s2_write) begin
      state_waddr = s2_q.set;
      state_wdata = s2_q.state;
      state_wdata.dirty[s2_q.way] = 1'b1;
    end else begin
      state_we = state_update;
    end
  end

  // Clear every set after reset and on invalidate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (invalidate_i) begin
      sweep_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweep_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == MapcSetWidth'(MapcSets - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
      forward_set_q   <= '0;
      forward_state_q <= '0;
    end else begin
      forward_valid_q <= state_we;
      forward_set_q   <= state_waddr;
      forward_state_q <= state_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Clean engine
  // ---------------------------------------------------------------------------

  logic [MapcWbEntries-1:0] clean_new_wait;

  always_comb begin
    clean_new_wait = '0;
    if (is_clean) begin
      clean_new_wait = wb_match;
    end
    if (clean_write) begin
      clean_new_wait[wb_alloc_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_busy_q <= 1'b0;
      clean_line_q <= '0;
      clean_left_q <= '0;
      clean_more_q <= 1'b0;
      clean_client_q <= '0;
      clean_id_q <= '0;
      clean_wait_q <= '0;
    end else begin
      clean_wait_q <= (clean_wait_q | clean_new_wait) & ~wb_done;
      if (grant_clean) begin
        clean_busy_q <= 1'b1;
        clean_line_q <= grant_req.addr[AddrWidth-1:MapcOffsetWidth];
        clean_left_q <= grant_req.wdata;
        clean_more_q <= (grant_req.wdata != '0);
        clean_client_q <= grant_client;
        clean_id_q <= grant_req.id;
        clean_wait_q <= '0;
      end else if (take_clean_rsp) begin
        clean_busy_q <= 1'b0;
      end
      if (clean_done) begin
        clean_line_q <= clean_line_q + 1'b1;
        clean_left_q <= clean_left_q - 1'b1;
        clean_more_q <= (clean_left_q != CleanCountWidth'(1));
      end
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
      .retry_line_o      (retry_line),
      .retry_take_i      (take_retry),
      .replay_valid_o    (replay_valid),
      .replay_index_o    (replay_index),
      .replay_line_o     (replay_line),
      .replay_way_o      (replay_way),
      .replay_entry_o    (replay_entry),
      .replay_pop_i      (take_replay),
      .beat_id_i         (beat.id),
      .beat_index_o      (beat_index),
      .beat_line_o       (beat_line),
      .beat_way_o        (beat_way),
      .beat_last_take_i  (take_fill && beat.last),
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

  assign axi_req_o.b_ready = wb_b_ready && alive_q;
  assign axi_req_o.r_ready = !beat_full && alive_q;

  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.r.id[AxiIdWidth-1:FillIdWidth], axi_rsp_i.r.resp};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < NumMapcClients; c++) begin : g_client_check
    `MW_ASSERT_HANDSHAKE(a_req_stable, req_valid_i[c], req_ready_o[c], req_i[c])
    `MW_ASSERT_KNOWN(a_req_valid_known, req_valid_i[c])
  end

  `MW_ASSERT(a_one_grant, $onehot0(req_ready_o))
  `MW_ASSERT(a_grant_valid, (req_ready_o & ~req_valid_i) == '0)
  `MW_ASSERT(a_one_rsp, $onehot0(rsp_valid_o))
  `MW_ASSERT(a_ram_port, !(s2_write && s1_ram_use))
  `MW_ASSERT(a_bubble_after_modify, !(s2_write && s1_valid_q))
  `MW_ASSERT(a_hit_without_miss, !(exec && is_client && mshr_hit))
  `MW_ASSERT(a_single_hit, $onehot0(tag_hit))
  `MW_ASSERT(a_replay_hits, !(is_replay && !set_valid[s1_q.way]))
  `MW_ASSERT(a_alloc_room, !(mshr_alloc && (mshr_free_count == '0)))
  `MW_ASSERT(a_entry_room, !((mshr_alloc || mshr_append) && (entry_free_count == '0)))
  `MW_ASSERT(a_invalidate_idle, !(invalidate_i && (!mshr_idle || clean_busy_q || s1_valid_q)))
  `MW_ASSERT(a_clean_more, !clean_busy_q || (clean_more_q == (clean_left_q != '0)))
  `MW_ASSERT(a_state_port, !(s2_write && state_update))
  `MW_ASSERT(a_sweep_quiet, !(sweep_q && (s1_valid_q || s2_valid_q)))
  `MW_ASSERT(a_fill_locked, !(is_fill && !mshr_lock[s1_q.way]))
  `MW_ASSERT(a_r_okay,
             !(axi_rsp_i.r_valid && axi_req_o.r_ready && (axi_rsp_i.r.resp != AxiRespOkay)))
  `MW_COVER(c_append, mshr_append)
  `MW_COVER(c_evict_dirty, evict_dirty)
  `MW_COVER(c_victim_retry, mshr_victim)
  `MW_COVER(c_clean_retry, clean_retry)
  `MW_COVER(c_wait_writeback, mshr_alloc && ((wb_match & ~wb_done) != '0))

endmodule
