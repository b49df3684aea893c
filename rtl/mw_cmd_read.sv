// Host read dispatch

module mw_cmd_read
  import mw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [1:0][AddrWidth-1:0] lookup_base_i,

    // Decoded READ
    input logic                      dec_read_i,
    input logic [      TagWidth-1:0] dec_tag_i,
    input logic [UnitCountWidth-1:0] dec_units_i,
    input logic [UnitCountWidth-1:0] dec_lookups_i,
    input logic [     AddrWidth-1:0] dec_lookup_addr_i,
    input logic [    AddrWidth-13:0] dec_buf_unit_i,

    // Context RAM read
    output logic                    ram_req_o,
    output logic     [TagWidth-1:0] ram_tag_o,
    input  logic                    ram_gnt_i,
    input  cmd_ctx_t                ram_rdata_i,

    // Map lookups
    output mapc_req_t lookup_req_o,
    output logic      lookup_valid_o,
    input  logic      lookup_ready_i,
    input  mapc_rsp_t lookup_rsp_i,
    input  logic      lookup_rsp_valid_i,

    // Die reads
    output rd_req_t rd_req_o,
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,

    // Zero fill
    output logic                  zero_valid_o,
    output logic [  TagWidth-1:0] zero_tag_o,
    output logic [AddrWidth-13:0] zero_unit_o,
    input  logic                  zero_pop_i,

    // Lost units
    output logic                lost_o,
    output logic [TagWidth-1:0] lost_tag_o
);

  `include "mw_assert.svh"

  // Sixteen slots, as many as the map cache has MSHRs. A zero unit keeps its
  // slot until its fill write is issued.
  localparam int unsigned NumSlots = 16;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned UnitAddrWidth = AddrWidth - 12;

  // Waiting READs
  logic rq_push;
  logic rq_pop;
  logic rq_empty;
  logic rq_full;
  logic [TagWidth-1:0] rq_head;
  logic [TagWidth:0] rq_count;

  mw_fifo #(
      .Depth(NumTags),
      .Width(TagWidth)
  ) u_read_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rq_push),
      .data_i (dec_tag_i),
      .pop_i  (rq_pop),
      .data_o (rq_head),
      .empty_o(rq_empty),
      .full_o (rq_full),
      .count_o(rq_count)
  );

  // Engine state
  logic active_q;
  logic [TagWidth-1:0] tag_q;
  logic [AddrWidth-1:0] addr_q;
  logic [UnitAddrWidth-1:0] unit_q;
  logic [UnitCountWidth-1:0] left_q;
  logic [UnitCountWidth-1:0] look_q;
  logic load_q;
  logic [TagWidth-1:0] load_tag_q;

  // A READ decoded into an idle engine issues its first unit in the decode
  // cycle. The unit fields are selected by the engine state alone, so the
  // decode reaches only the valid and the advance.
  logic fast;
  logic engaged;
  logic [TagWidth-1:0] cur_tag;
  logic [AddrWidth-1:0] cur_addr;
  logic [UnitAddrWidth-1:0] cur_unit;
  logic [UnitCountWidth-1:0] cur_left;
  logic [UnitCountWidth-1:0] cur_look;

  assign fast      = dec_read_i && rq_empty && !load_q && !active_q;
  assign engaged   = active_q || fast;
  assign cur_tag   = active_q ? tag_q : dec_tag_i;
  assign cur_addr  = active_q ? addr_q : dec_lookup_addr_i;
  assign cur_unit  = active_q ? unit_q : dec_buf_unit_i;
  assign cur_left  = active_q ? left_q : dec_units_i;
  assign cur_look  = active_q ? look_q : dec_lookups_i;

  assign rq_push   = dec_read_i && !fast;
  assign ram_req_o = !rq_empty && !load_q && !active_q;
  assign ram_tag_o = rq_head;
  assign rq_pop    = ram_req_o && ram_gnt_i;

  // Slots. The tag and unit address stay in flops because the response, the
  // hit queue head and the zero queue head each read one in the same cycle.
  logic [NumSlots-1:0] slot_free_q;
  logic [TagWidth-1:0] slot_tag_q[NumSlots];
  logic [UnitAddrWidth-1:0] slot_unit_q[NumSlots];
  logic [SlotWidth-1:0] slot_q;
  logic slot_valid_q;

  // Lookup responses
  map_entry_t entry;
  logic [SlotWidth-1:0] rsp_slot;
  logic rsp_hit;
  logic rsp_zero;
  logic rsp_lost;

  assign entry    = map_entry_t'(lookup_rsp_i.rdata);
  assign rsp_slot = lookup_rsp_i.id[SlotWidth-1:0];
  assign rsp_lost = lookup_rsp_valid_i && entry.lost;
  assign rsp_hit  = lookup_rsp_valid_i && !entry.lost && entry.valid;
  assign rsp_zero = lookup_rsp_valid_i && !entry.lost && !entry.valid;

  // Unit issue, one per cycle
  logic look_now;
  logic zero_go;
  logic advance;

  assign look_now       = (cur_look != '0);
  assign lookup_valid_o = engaged && look_now && slot_valid_q;
  assign zero_go        = engaged && !look_now && slot_valid_q && !rsp_zero;
  assign advance        = (lookup_valid_o && lookup_ready_i) || zero_go;

  always_comb begin
    lookup_req_o      = '0;
    lookup_req_o.op   = MapcRead;
    lookup_req_o.id   = MapcIdWidth'(slot_q);
    lookup_req_o.addr = cur_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      load_q   <= 1'b0;
    end else begin
      load_q <= rq_pop;
      if (load_q) begin
        active_q <= 1'b1;
      end else if (engaged) begin
        active_q <= !(advance && (cur_left == UnitCountWidth'(1)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rq_pop) begin
      load_tag_q <= rq_head;
    end
    if (load_q) begin
      tag_q  <= load_tag_q;
      addr_q <= lookup_base_i[ram_rdata_i.part] + AddrWidth'({ram_rdata_i.lba, 2'b0});
      unit_q <= ram_rdata_i.buf_unit;
      left_q <= ram_rdata_i.units;
      look_q <= ram_rdata_i.lookups;
    end else if (advance) begin
      tag_q  <= cur_tag;
      addr_q <= cur_addr + AddrWidth'(4);
      unit_q <= cur_unit + 1'b1;
      left_q <= cur_left - 1'b1;
      look_q <= cur_look - UnitCountWidth'(look_now);
    end else if (fast) begin
      tag_q  <= dec_tag_i;
      addr_q <= dec_lookup_addr_i;
      unit_q <= dec_buf_unit_i;
      left_q <= dec_units_i;
      look_q <= dec_lookups_i;
    end
  end

  // Hits wait here while the die port is busy. The head of the queue sits in a
  // register, so the slot arrays are never indexed through the FIFO read mux.
  logic out_free;
  logic rdq_pop;
  logic rdq_push;
  logic direct;
  logic rdq_empty;
  logic rdq_full;
  logic rdq_load;
  logic [SlotWidth-1:0] rdq_next;
  logic [SlotWidth:0] rdq_count;
  logic rdq_head_valid_q;
  logic [SlotWidth-1:0] rdq_head_q;
  logic rd_valid_q;
  rd_req_t rd_q;

  assign out_free = !rd_valid_q || rd_req_ready_i;
  assign direct   = rsp_hit && rdq_empty && !rdq_head_valid_q && out_free;
  assign rdq_pop  = rdq_head_valid_q && out_free;
  assign rdq_push = rsp_hit && !direct;
  assign rdq_load = !rdq_empty && (!rdq_head_valid_q || rdq_pop);

  mw_fifo #(
      .Depth(NumSlots),
      .Width(SlotWidth)
  ) u_hit_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rdq_push),
      .data_i (rsp_slot),
      .pop_i  (rdq_load),
      .data_o (rdq_next),
      .empty_o(rdq_empty),
      .full_o (rdq_full),
      .count_o(rdq_count)
  );

  // Read the PPA of the next waiting hit as its slot moves to the head
  logic [$bits(ppa_t)-1:0] wait_ppa;

  mw_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(ppa_t))
  ) u_wait_ppa (
      .clk_i  (clk_i),
      .we_i   (rdq_push),
      .waddr_i(rsp_slot),
      .wdata_i(entry.ppa),
      .re_i   (rdq_load),
      .raddr_i(rdq_next),
      .rdata_o(wait_ppa)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdq_head_valid_q <= 1'b0;
      rdq_head_q       <= '0;
    end else if (rdq_load) begin
      rdq_head_valid_q <= 1'b1;
      rdq_head_q       <= rdq_next;
    end else if (rdq_pop) begin
      rdq_head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else if (direct || rdq_pop) begin
      rd_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      rd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (direct) begin
      rd_q.src      <= RdSrcHost;
      rd_q.tag      <= OpTagWidth'(slot_tag_q[rsp_slot]);
      rd_q.ppa      <= entry.ppa;
      rd_q.addr     <= {slot_unit_q[rsp_slot], 12'h000};
      rd_q.oob_only <= 1'b0;
    end else if (rdq_pop) begin
      rd_q.src      <= RdSrcHost;
      rd_q.tag      <= OpTagWidth'(slot_tag_q[rdq_head_q]);
      rd_q.ppa      <= ppa_t'(wait_ppa);
      rd_q.addr     <= {slot_unit_q[rdq_head_q], 12'h000};
      rd_q.oob_only <= 1'b0;
    end
  end

  assign rd_req_o       = rd_q;
  assign rd_req_valid_o = rd_valid_q;

  // Unmapped units and units past the write pointer, with the head in a register
  logic zq_push;
  logic zq_empty;
  logic zq_full;
  logic zq_load;
  logic [SlotWidth-1:0] zq_next;
  logic [SlotWidth:0] zq_count;
  logic zq_head_valid_q;
  logic [SlotWidth-1:0] zq_head_q;

  assign zq_push = rsp_zero || zero_go;
  assign zq_load = !zq_empty && (!zq_head_valid_q || zero_pop_i);

  mw_fifo #(
      .Depth(NumSlots),
      .Width(SlotWidth)
  ) u_zero_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (zq_push),
      .data_i (rsp_zero ? rsp_slot : slot_q),
      .pop_i  (zq_load),
      .data_o (zq_next),
      .empty_o(zq_empty),
      .full_o (zq_full),
      .count_o(zq_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zq_head_valid_q <= 1'b0;
      zq_head_q       <= '0;
    end else if (zq_load) begin
      zq_head_valid_q <= 1'b1;
      zq_head_q       <= zq_next;
    end else if (zero_pop_i) begin
      zq_head_valid_q <= 1'b0;
    end
  end

  assign zero_valid_o = zq_head_valid_q;
  assign zero_tag_o   = slot_tag_q[zq_head_q];
  assign zero_unit_o  = slot_unit_q[zq_head_q];

  // Slot bookkeeping
  logic [NumSlots-1:0] slot_alloc;
  logic [NumSlots-1:0] slot_release;
  logic [NumSlots-1:0] slot_avail;

  always_comb begin
    slot_alloc   = '0;
    slot_release = '0;
    if (advance) begin
      slot_alloc[slot_q] = 1'b1;
    end
    if (direct || rsp_lost) begin
      slot_release[rsp_slot] = 1'b1;
    end
    if (rdq_pop) begin
      slot_release[rdq_head_q] = 1'b1;
    end
    if (zero_pop_i) begin
      slot_release[zq_head_q] = 1'b1;
    end
  end

  assign slot_avail = slot_free_q & ~slot_alloc;

  // Prepare the slot after this one and the first free slot from registers,
  // so an issue only selects between them. A READ decoded in this cycle can
  // issue, and a pick behind it would not fit in the cycle.
  logic [NumSlots-1:0] slot_others;
  logic after_valid;
  logic [SlotWidth-1:0] after_slot;
  logic free_valid;
  logic [SlotWidth-1:0] free_slot;

  assign slot_others = slot_free_q & ~(NumSlots'(1) << slot_q);

  mw_cmd_pick #(
      .Width(NumSlots)
  ) u_after_pick (
      .req_i  (slot_others),
      .valid_o(after_valid),
      .index_o(after_slot)
  );

  mw_cmd_pick #(
      .Width(NumSlots)
  ) u_free_pick (
      .req_i  (slot_free_q),
      .valid_o(free_valid),
      .index_o(free_slot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q  <= '1;
      slot_q       <= '0;
      slot_valid_q <= 1'b1;
    end else begin
      slot_free_q <= slot_avail | slot_release;
      if (advance) begin
        slot_valid_q <= after_valid;
        slot_q       <= after_slot;
      end else if (!slot_valid_q) begin
        slot_valid_q <= free_valid;
        slot_q       <= free_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      slot_tag_q[slot_q]  <= cur_tag;
      slot_unit_q[slot_q] <= cur_unit;
    end
  end

  // Lost units count as media errors
  logic lost_q;
  logic [TagWidth-1:0] lost_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else begin
      lost_q <= rsp_lost;
    end
  end

  always_ff @(posedge clk_i) begin
    lost_tag_q <= slot_tag_q[rsp_slot];
  end

  logic unused_inputs;
  assign unused_inputs = ^{ram_rdata_i, lookup_rsp_i.ok, rq_count};

  assign lost_o        = lost_q;
  assign lost_tag_o    = lost_tag_q;

  `MW_ASSERT_HANDSHAKE(LookupHandshake, lookup_valid_o, lookup_ready_i, lookup_req_o)
  `MW_ASSERT_HANDSHAKE(ReadHandshake, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MW_ASSERT(ReadQueueRoom, rq_push |-> !rq_full)
  `MW_ASSERT(HitQueueRoom, rdq_push |-> !rdq_full)
  `MW_ASSERT(WaitPpaNoCollision, (rdq_push && rdq_load) |-> (rsp_slot != rdq_next))
  `MW_ASSERT(ZeroQueueRoom, zq_push |-> !zq_full)
  `MW_ASSERT(ZeroPopValid, zero_pop_i |-> zq_head_valid_q)
  `MW_ASSERT(SlotAllocFree, advance |-> slot_free_q[slot_q])
  `MW_ASSERT(SlotHeldFree, slot_valid_q |-> slot_free_q[slot_q])
  `MW_ASSERT(
      ResponseForBusySlot,
      lookup_rsp_valid_i |-> (!slot_free_q[rsp_slot] && (lookup_rsp_i.id[MapcIdWidth-1:SlotWidth] == '0)))
  `MW_ASSERT(ReleaseBusySlots, (slot_release & slot_free_q) == '0)
  `MW_ASSERT(ReleaseDistinct, $countones(slot_release)
             == (32'(direct || rsp_lost) + 32'(rdq_pop) + 32'(zero_pop_i)))
  `MW_ASSERT(NoLoadWhileActive, (fast || load_q) |-> !active_q)
  `MW_ASSERT(
      SlotCount,
      32'(rdq_count) + 32'(rdq_head_valid_q) + 32'(zq_count) + 32'(zq_head_valid_q) <= 32'(NumSlots) - $countones
      (slot_free_q))
  `MW_ASSERT_KNOWN(LookupValidKnown, lookup_valid_o)
  `MW_ASSERT_KNOWN(ReadValidKnown, rd_req_valid_o)

endmodule
