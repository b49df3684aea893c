// Map cache intake

module mw_mapc_front
  import mw_pkg::*;
#(
    localparam int unsigned FillIdWidth = AxiIdWidth - AxiClientIdWidth,
    localparam int unsigned FillIds = 1 << FillIdWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Clients
    input  mapc_req_t [NumMapcClients-1:0] req_i,
    input  logic      [NumMapcClients-1:0] req_valid_i,
    output logic      [NumMapcClients-1:0] req_ready_o,
    output logic                           alive_o,

    // Fill beats
    input  axi_r_t r_i,
    input  logic   r_valid_i,
    output logic   r_ready_o,

    // Lookup stage 1
    input logic       s1_valid_i,
    input mapc_kind_e s1_kind_i,
    input logic       s1_modify_i,
    input logic       sweep_i,

    // Miss registers
    input  logic        [  MapcMshrWidth:0] mshr_free_count_i,
    input  logic        [ MapcEntryWidth:0] entry_free_count_i,
    input  logic                            replay_valid_i,
    input  logic        [MapcMshrWidth-1:0] replay_index_i,
    input  mapc_entry_t                     replay_entry_i,
    output logic                            replay_take_o,
    input  logic                            retry_valid_i,
    input  logic        [MapcMshrWidth-1:0] retry_index_i,
    output logic                            retry_take_o,
    output logic        [  FillIdWidth-1:0] beat_id_o,
    input  logic        [MapcMshrWidth-1:0] beat_index_i,
    output logic                            pick_fill_o,
    input  logic        [MapcLineWidth-1:0] pick_line_i,
    input  logic        [ MapcWayWidth-1:0] pick_way_i,
    output logic                            beat_last_take_o,

    // Clean engine
    input  logic                     clean_done_i,
    input  logic [MapcWbEntries-1:0] clean_wait_i,
    input  logic [MapcWbEntries-1:0] wb_done_i,
    output logic                     clean_busy_o,

    // Stage 0 operation
    output logic         s0_valid_o,
    output mapc_lookup_t s0_o
);

  `include "mw_assert.svh"

  localparam int unsigned CleanCountWidth = 32;

  typedef struct packed {
    logic [FillIdWidth-1:0]  id;
    logic [AxiDataWidth-1:0] data;
    logic                    last;
  } beat_t;

  // Fill beat buffer
  beat_t beat_in;
  beat_t beat;
  logic beat_valid;
  logic beat_full;
  logic beat_empty;
  logic [FillIds-1:0] beat_half_q;
  logic take_fill;
  // Occupancy is not needed beyond empty and full
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] beat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_in.id   = r_i.id[FillIdWidth-1:0];
  assign beat_in.data = r_i.data;
  assign beat_in.last = r_i.last;

  mw_fifo #(
      .Width($bits(beat_t)),
      .Depth(2)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r_valid_i && r_ready_o),
      .data_i (beat_in),
      .pop_i  (take_fill),
      .data_o (beat),
      .empty_o(beat_empty),
      .full_o (beat_full),
      .count_o(beat_count)
  );

  assign beat_valid = !beat_empty;

  // Accept nothing until the first clock edge after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign alive_o   = alive_q;
  assign r_ready_o = !beat_full && alive_q;

  // Clean engine state
  logic clean_busy_q;
  logic [MapcLineWidth-1:0] clean_line_q;
  logic [CleanCountWidth-1:0] clean_left_q;
  logic clean_more_q;
  logic [MapcClientWidth-1:0] clean_client_q;
  logic [MapcIdWidth-1:0] clean_id_q;
  logic [MapcWbEntries-1:0] clean_wait_q;

  // Pick the source of stage 0
  logic take_replay;
  logic take_retry;
  logic take_clean;
  logic take_clean_rsp;
  logic client_slot;
  logic can_enter;
  logic clean_in_s1;
  logic others_first;
  logic [NumMapcClients-1:0] eligible;
  logic client_ready;
  logic fill_first;
  logic retry_go;
  logic clean_issue;
  logic clean_finish;

  // A modifying operation writes the data RAM in stage 2, so nothing may enter behind it
  assign can_enter = !s1_modify_i && !sweep_i;

  assign clean_in_s1 = s1_valid_i && (s1_kind_i == MapcKindClean);

  // Retry one victim search at a time, so a way is never given twice
  assign retry_go = retry_valid_i && !(s1_valid_i && (s1_kind_i == MapcKindVictim));
  assign clean_issue = clean_busy_q && clean_more_q && !clean_in_s1;
  assign clean_finish = clean_busy_q && !clean_more_q && !clean_in_s1 && (clean_wait_q == '0);

  // A fill beat gives way to a waiting client until the beat buffer is full
  assign others_first = replay_valid_i || retry_go || clean_issue || clean_finish;
  assign client_ready = alive_q && (eligible != '0) && !others_first;
  assign fill_first = beat_valid && (beat_full || !client_ready);

  assign take_fill = can_enter && fill_first;
  assign take_replay = can_enter && !fill_first && replay_valid_i;
  assign take_retry = can_enter && !fill_first && !replay_valid_i && retry_go;
  assign take_clean = can_enter && !fill_first && !replay_valid_i && !retry_go && clean_issue;
  assign take_clean_rsp = can_enter && !fill_first && !replay_valid_i && !retry_go && clean_finish;
  assign client_slot = alive_q && can_enter && !fill_first && !others_first;

  // Admit a client only if the request in stage 1 leaves room for it
  logic s1_client;
  logic client_room;
  logic [NumMapcClients-1:0] grant;
  logic grant_any;
  logic [MapcClientWidth-1:0] grant_client;
  mapc_req_t grant_req;
  logic grant_clean;

  assign s1_client = s1_valid_i && (s1_kind_i == MapcKindClient);
  assign client_room = (mshr_free_count_i > (MapcMshrWidth + 1)'(s1_client))
                       && (entry_free_count_i > (MapcEntryWidth + 1)'(s1_client));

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
  always_comb begin
    s0_o = '0;
    s0_valid_o = 1'b1;
    if (take_fill) begin
      s0_o.kind = MapcKindFill;
      s0_o.line = pick_line_i;
      s0_o.mshr = beat_index_i;
      s0_o.way  = pick_way_i;
      s0_o.beat = beat.data;
      s0_o.half = beat_half_q[beat.id];
      s0_o.last = beat.last;
    end else if (take_replay) begin
      s0_o.kind  = MapcKindReplay;
      s0_o.line  = pick_line_i;
      s0_o.entry = replay_entry_i;
      s0_o.mshr  = replay_index_i;
      s0_o.way   = pick_way_i;
    end else if (take_retry) begin
      s0_o.kind = MapcKindVictim;
      s0_o.line = pick_line_i;
      s0_o.mshr = retry_index_i;
    end else if (take_clean) begin
      s0_o.kind = MapcKindClean;
      s0_o.line = clean_line_q;
    end else if (take_clean_rsp) begin
      s0_o.kind = MapcKindCleanRsp;
      s0_o.entry.client = clean_client_q;
      s0_o.entry.id = clean_id_q;
      s0_o.entry.op = MapcClean;
    end else begin
      s0_o.kind = MapcKindClient;
      s0_o.line = grant_req.addr[AddrWidth-1:MapcOffsetWidth];
      s0_o.entry.op = grant_req.op;
      s0_o.entry.id = grant_req.id;
      s0_o.entry.client = grant_client;
      s0_o.entry.word = grant_req.addr[MapcOffsetWidth-1:2];
      s0_o.entry.wdata = grant_req.wdata;
      s0_o.entry.expected = grant_req.expected;
      s0_valid_o = grant_any && !grant_clean;
    end
  end

  assign pick_fill_o      = beat_valid;
  assign replay_take_o    = take_replay;
  assign retry_take_o     = take_retry;
  assign beat_id_o        = beat.id;
  assign beat_last_take_o = take_fill && beat.last;

  // Track the half of each fill burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_half_q <= '0;
    end else if (take_fill) begin
      beat_half_q[beat.id] <= !beat.last;
    end
  end

  // Walk the clean range one line at a time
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
      clean_wait_q <= (clean_wait_q | clean_wait_i) & ~wb_done_i;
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
      if (clean_done_i) begin
        clean_line_q <= clean_line_q + 1'b1;
        clean_left_q <= clean_left_q - 1'b1;
        clean_more_q <= (clean_left_q != CleanCountWidth'(1));
      end
    end
  end

  assign clean_busy_o = clean_busy_q;

  logic unused_r;
  assign unused_r = ^{r_i.id[AxiIdWidth-1:FillIdWidth], r_i.resp};

  for (genvar c = 0; c < NumMapcClients; c++) begin : g_client_check
    `MW_ASSERT_HANDSHAKE(a_req_stable, req_valid_i[c], req_ready_o[c], req_i[c])
    `MW_ASSERT_KNOWN(a_req_valid_known, req_valid_i[c])
  end

  `MW_ASSERT(a_pick_fill_first, !((take_replay || take_retry) && beat_valid))
  `MW_ASSERT(a_pick_replay_first, !(take_retry && replay_valid_i))
  `MW_ASSERT(a_one_grant, $onehot0(req_ready_o))
  `MW_ASSERT(a_grant_valid, (req_ready_o & ~req_valid_i) == '0)
  `MW_ASSERT(a_clean_more, !clean_busy_q || (clean_more_q == (clean_left_q != '0)))
  `MW_ASSERT(a_r_okay, !(r_valid_i && r_ready_o && (r_i.resp != AxiRespOkay)))

endmodule
