// Read side of one channel

module mw_die_reads
  import mw_pkg::*;
#(
    parameter int unsigned ReadGroups   = 4,
    parameter int unsigned GcReadGroups = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic       [   ChWidth-1:0] ch_i,
    input logic       [RetryWidth-1:0] retry_max_i,
    input cell_mode_e                  cell_mode_i,

    // Enqueue, already routed to this channel
    input  logic                       rd_push_i,
    input  rd_req_t                    rd_push_req_i,
    output logic    [MaxDiesPerCh-1:0] rd_full_o,
    input  logic                       gc_rd_push_i,
    input  rd_req_t                    gc_rd_push_req_i,
    output logic    [MaxDiesPerCh-1:0] gc_rd_full_o,
    output logic                       gc_hold_o,

    // Next READ header
    output logic     read_valid_o,
    output logic     read_waiting_o,
    output die_req_t read_hdr_o,
    output die_job_t read_job_o,
    input  logic     read_load_i,

    // Payload fetches of the unit beats
    input  logic                                    beat_req_i,
    input  logic [    DieWidth-1:0]                 beat_die_i,
    input  logic [   UnitWidth-1:0]                 beat_unit_i,
    output logic                                    beat_gnt_o,
    output logic [MaxDiesPerCh-1:0][PlaneWidth-1:0] beat_plane_o,
    output logic [   AddrWidth-1:0]                 beat_addr_o,

    // Controller responses of READs
    input  logic                      runit_fire_i,
    input  die_runit_t                runit_i,
    output logic                      runit_open_o,
    input  logic                      rsp_fire_i,
    input  logic       [DieWidth-1:0] rsp_die_i,

    // Completion of the read unit taken, payload one cycle later
    output logic           done_final_o,
    output die_rd_result_t done_result_o,
    output die_rd_unit_t   done_payload_o
);

  `include "mw_assert.svh"

  localparam int unsigned Dies = MaxDiesPerCh;
  localparam logic [1:0] KindRead = 2'd0;

  // Host groups, GC groups and the READ at the controller never hold more
  // slots than this. The payload RAM keeps a power-of-two stride per die.
  localparam int unsigned ReadSlots = ReadGroups + GcReadGroups + 1;
  localparam int unsigned ReadSlotWidth = $clog2(ReadSlots);
  localparam int unsigned PayloadDepth = Dies * (2 ** ReadSlotWidth) * UnitsPerPlanePage;
  localparam int unsigned PayloadAddrWidth = $clog2(PayloadDepth);

  typedef struct packed {
    logic [DieWidth-1:0]      die;
    logic [ReadSlotWidth-1:0] slot;
    logic [UnitWidth-1:0]     unit;
  } payload_addr_t;

  // ---------------------------------------------------------------------------
  // Read queues
  // ---------------------------------------------------------------------------

  logic payload_we;
  payload_addr_t payload_waddr;
  die_rd_unit_t payload_wdata;
  logic payload_re;
  payload_addr_t payload_raddr;
  die_rd_unit_t payload_rdata;
  logic push;
  logic push_gc;
  rd_req_t push_req;
  die_rd_key_t push_key;
  logic [Dies-1:0][ReadSlotWidth-1:0] push_slot;
  die_rd_key_t [Dies-1:0][ReadSlots-1:0] slot_keys;
  logic [ReadSlots-1:0] key_match;
  logic [Dies-1:0] cand_valid;
  logic [Dies-1:0] cand_gc;
  logic [Dies-1:0][ReadSlotWidth-1:0] cand_slot;
  die_rd_key_t [Dies-1:0] cand_key;
  logic [Dies-1:0][UnitsPerPlanePage-1:0] cand_mask;
  logic [Dies-1:0][RetryWidth-1:0] cand_retry;
  logic [Dies-1:0][UnitWidth-1:0] cand_first;
  logic [Dies-1:0] cand_ready;
  logic [Dies-1:0][AddrWidth-1:0] cand_addr;
  logic [Dies-1:0] fill_req;
  logic [Dies-1:0] fill_live;
  logic [Dies-1:0] fill_gnt;
  logic [Dies-1:0] fill_valid;
  logic [Dies-1:0] rd_pick;
  logic [Dies-1:0][ReadSlotWidth-1:0] ctx_slot;
  die_rd_key_t [Dies-1:0] ctx_key;
  logic [Dies-1:0][PlaneWidth-1:0] ctx_plane;
  logic [Dies-1:0] rd_busy;
  logic [Dies-1:0] rd_runit_valid;
  logic [Dies-1:0] rd_runit_final;
  logic [Dies-1:0] rd_rsp_valid;

  // Stage every unit taken at the ports for one cycle, so that merging starts
  // from registers. A host unit is captured every cycle to keep the port
  // handshake off its enable. The channel writes one unit a cycle, so a GC unit
  // staged beside a host unit waits one cycle in its stage, and the GC port
  // of this channel stays closed meanwhile.
  rd_req_t host_req_q;
  rd_req_t gc_req_q;
  logic host_push_q;
  logic gc_push_q;
  logic gc_held;

  assign gc_held   = gc_push_q && host_push_q;
  assign gc_hold_o = gc_held;

  always_ff @(posedge clk_i) begin
    host_req_q <= rd_push_req_i;
    if (!gc_held) begin
      gc_req_q <= gc_rd_push_req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_push_q <= 1'b0;
      gc_push_q   <= 1'b0;
    end else begin
      host_push_q <= rd_push_i;
      gc_push_q   <= gc_rd_push_i || gc_held;
    end
  end

  assign push = host_push_q || gc_push_q;
  assign push_gc = !host_push_q;
  assign push_req = host_push_q ? host_req_q : gc_req_q;
  assign push_key = '{
          block: push_req.ppa.block,
          page: push_req.ppa.page,
          plane: push_req.ppa.plane,
          oob_only: push_req.oob_only
      };

  // Compare the staged unit with the group keys of its own die. The channel
  // stages one unit a cycle, so one set of comparators serves all its dies.
  for (genvar s = 0; s < ReadSlots; s++) begin : g_match
    assign key_match[s] = (slot_keys[push_req.ppa.die][s] == push_key);
  end

  for (genvar d = 0; d < Dies; d++) begin : g_rdq
    mw_die_rdq #(
        .HostGroups(ReadGroups),
        .GcGroups  (GcReadGroups)
    ) u_rdq (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .retry_max_i  (retry_max_i),
        .push_i       (push && (push_req.ppa.die == DieWidth'(d))),
        .push_gc_i    (push_gc),
        .push_key_i   (push_key),
        .push_unit_i  (push_req.ppa.unit),
        .push_addr_i  (push_req.addr),
        .push_slot_o  (push_slot[d]),
        .keys_o       (slot_keys[d]),
        .key_match_i  (key_match),
        .full_o       (rd_full_o[d]),
        .gc_full_o    (gc_rd_full_o[d]),
        .cand_valid_o (cand_valid[d]),
        .cand_gc_o    (cand_gc[d]),
        .cand_slot_o  (cand_slot[d]),
        .cand_key_o   (cand_key[d]),
        .cand_mask_o  (cand_mask[d]),
        .cand_retry_o (cand_retry[d]),
        .cand_first_o (cand_first[d]),
        .cand_ready_o (cand_ready[d]),
        .cand_addr_o  (cand_addr[d]),
        .fill_req_o   (fill_req[d]),
        .fill_live_o  (fill_live[d]),
        .fill_gnt_i   (fill_gnt[d]),
        .fill_valid_i (fill_valid[d]),
        .fill_addr_i  (payload_rdata.addr),
        .pick_i       (rd_pick[d]),
        .ctx_slot_o   (ctx_slot[d]),
        .ctx_key_o    (ctx_key[d]),
        .busy_o       (rd_busy[d]),
        .runit_valid_i(rd_runit_valid[d]),
        .runit_i      (runit_i),
        .runit_final_o(rd_runit_final[d]),
        .rsp_valid_i  (rd_rsp_valid[d])
    );

    assign ctx_plane[d] = ctx_key[d].plane;
  end

  // ---------------------------------------------------------------------------
  // Read payload RAM: source, tag and DMA address of every waiting unit, kept
  // until its READ completes
  // ---------------------------------------------------------------------------

  assign payload_we = push;
  assign payload_waddr = '{
          die: push_req.ppa.die,
          slot: push_slot[push_req.ppa.die],
          unit: push_req.ppa.unit
      };
  assign payload_wdata = '{src: push_req.src, tag: push_req.tag, addr: push_req.addr};

  mw_ram_1r1w #(
      .Depth(PayloadDepth),
      .Width($bits(die_rd_unit_t))
  ) u_payload (
      .clk_i  (clk_i),
      .we_i   (payload_we),
      .waddr_i(PayloadAddrWidth'(payload_waddr)),
      .wdata_i(payload_wdata),
      .re_i   (payload_re),
      .raddr_i(PayloadAddrWidth'(payload_raddr)),
      .rdata_o(payload_rdata)
  );

  // ---------------------------------------------------------------------------
  // READ pick
  // ---------------------------------------------------------------------------

  logic read_load;
  die_req_t read_hdr;
  die_job_t read_job;
  logic [Dies-1:0] read_host;
  logic [Dies-1:0] read_request;
  logic read_any;
  logic [DieWidth-1:0] read_pick;
  logic [UnitsPerPlanePage-1:0] pick_mask;
  logic [UnitWidth-1:0] pick_first;

  // Host READs of any die go before GC READs. GC waits for a staged host unit
  // and for a host candidate whose first payload is still being fetched.
  assign read_host = cand_valid & ~cand_gc;
  assign read_request = ((read_host != '0) || host_push_q) ? (cand_ready & ~cand_gc) : cand_ready;

  mw_die_rr #(
      .Count(Dies)
  ) u_read_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(read_request),
      .advance_i(read_load),
      .any_o    (read_any),
      .pick_o   (read_pick)
  );

  assign pick_mask  = cand_mask[read_pick];
  assign pick_first = cand_first[read_pick];

  always_comb begin
    rd_pick = '0;
    rd_pick[read_pick] = read_load;
  end

  // ---------------------------------------------------------------------------
  // Payload RAM read port: candidate fills, then completions, then unit beats
  // ---------------------------------------------------------------------------

  logic fill_any;
  logic [DieWidth-1:0] fill_pick;
  logic fill_read;
  logic fill_data_q;
  logic [DieWidth-1:0] fill_die_q;
  logic beat_read_req;
  logic beat_read_gnt;
  logic [DieWidth-1:0] beat_read_die;
  logic [UnitWidth-1:0] beat_read_unit;
  logic [1:0] runit_kind;
  logic [DieWidth-1:0] runit_die;

  assign {runit_kind, runit_die} = runit_i.tag;

  assign beat_read_req           = beat_req_i;
  assign beat_read_die           = beat_die_i;
  assign beat_read_unit          = beat_unit_i;
  assign beat_gnt_o              = beat_read_gnt;
  assign beat_addr_o             = payload_rdata.addr;
  assign beat_plane_o            = ctx_plane;

  mw_die_rr #(
      .Count(Dies)
  ) u_fill_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(fill_req),
      .advance_i(fill_read),
      .any_o    (fill_any),
      .pick_o   (fill_pick)
  );

  // A stale fill request still takes the port for its cycle, but reads nothing.
  // A read unit is taken only in a cycle without a fill, and looks its payload
  // up as it is taken.
  assign fill_read = fill_any;
  assign runit_open_o = !fill_read;
  assign beat_read_gnt = beat_read_req && !fill_read && !runit_fire_i;
  assign payload_re = (fill_read && fill_live[fill_pick]) || runit_fire_i || beat_read_gnt;

  always_comb begin
    fill_gnt = '0;
    fill_gnt[fill_pick] = fill_read;
  end

  always_comb begin
    if (fill_read) begin
      payload_raddr = '{die: fill_pick, slot: cand_slot[fill_pick], unit: cand_first[fill_pick]};
    end else if (runit_fire_i) begin
      payload_raddr = '{die: runit_die, slot: ctx_slot[runit_die], unit: runit_i.unit};
    end else begin
      payload_raddr = '{die: beat_read_die, slot: ctx_slot[beat_read_die], unit: beat_read_unit};
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_read) begin
      fill_die_q <= fill_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_data_q <= 1'b0;
    end else begin
      fill_data_q <= fill_read;
    end
  end

  always_comb begin
    fill_valid = '0;
    fill_valid[fill_die_q] = fill_data_q;
  end

  // Build the READ header from the picked die's candidate
  always_comb begin
    read_hdr             = '0;
    read_hdr.op          = DieRead;
    read_hdr.die         = read_pick;
    read_hdr.plane_mask  = MaxPlanes'(1) << cand_key[read_pick].plane;
    read_hdr.block       = cand_key[read_pick].block;
    read_hdr.page        = cand_key[read_pick].page;
    read_hdr.retry       = cand_retry[read_pick];
    read_hdr.cell_mode   = cell_mode_i;
    read_hdr.oob_only    = cand_key[read_pick].oob_only;
    read_hdr.tag         = {KindRead, read_pick};
    read_hdr.count       = ProgUnitCountWidth'($countones(pick_mask));
    read_hdr.first.plane = cand_key[read_pick].plane;
    read_hdr.first.unit  = pick_first;
    read_hdr.first.addr  = cand_addr[read_pick];
    read_job             = '0;
    read_job.read        = 1'b1;
    read_job.die         = read_pick;
    read_job.mask        = pick_mask & ~(UnitsPerPlanePage'(1) << pick_first);
  end

  assign read_load = read_load_i;
  assign read_valid_o = read_any;
  assign read_waiting_o = push || (cand_valid != '0);
  assign read_hdr_o = read_hdr;
  assign read_job_o = read_job;

  // ---------------------------------------------------------------------------
  // Read units and responses routed by die
  // ---------------------------------------------------------------------------

  die_rd_key_t done_key;

  // The plane of a read unit is only checked against its die's READ
  logic unused_runit_plane;
  assign unused_runit_plane = runit_i.plane;

  for (genvar d = 0; d < Dies; d++) begin : g_route
    assign rd_runit_valid[d] = runit_fire_i && (runit_die == DieWidth'(d));
    assign rd_rsp_valid[d]   = rsp_fire_i && (rsp_die_i == DieWidth'(d));
  end

  // Hand the final unit to the shared completion stage. Its payload leaves the
  // RAM in the next cycle. The response of the READ comes later than its last
  // unit, so the group slot is still held when the RAM is read.
  assign done_key = ctx_key[runit_die];
  assign done_final_o = rd_runit_final[runit_die];
  assign done_payload_o = payload_rdata;

  // The READ header already carried oob_only
  logic unused_done_oob_only;
  assign unused_done_oob_only = done_key.oob_only;

  always_comb begin
    done_result_o           = '0;
    done_result_o.ppa.block = done_key.block;
    done_result_o.ppa.page  = done_key.page;
    done_result_o.ppa.ch    = ch_i;
    done_result_o.ppa.die   = runit_die;
    done_result_o.ppa.plane = done_key.plane;
    done_result_o.ppa.unit  = runit_i.unit;
    done_result_o.err       = runit_i.status != DieOk;
    done_result_o.oob       = runit_i.oob;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_one_read_per_die, !(read_load && rd_busy[read_pick]))
  `MW_ASSERT(a_read_load_valid, !(read_load && !read_any))
  `MW_ASSERT(a_runit_read, !(runit_fire_i && (runit_kind != KindRead)))
  `MW_ASSERT(a_runit_open, !(runit_fire_i && fill_read))
  `MW_ASSERT(a_payload_collision, !(payload_we && payload_re && (payload_waddr == payload_raddr)))
  `MW_ASSERT(a_gc_stage_closed, !(gc_rd_push_i && gc_held))
  `MW_COVER(c_gc_held, gc_held)
  `MW_COVER(c_merged_read, read_load && (read_hdr.count > 1))
  `MW_COVER(c_runit_beside_beat, runit_fire_i && beat_read_req)
  `MW_COVER(c_beat_yields, beat_read_req && !beat_read_gnt)

endmodule
