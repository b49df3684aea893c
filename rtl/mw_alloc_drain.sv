// Allocator program completion

module mw_alloc_drain
  import mw_pkg::*;
#(
    localparam int unsigned KWidth = DieIdWidth,
    localparam int unsigned SlotUnitWidth = ProgSlotWidth + ProgUnitIdxWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot table
    input  logic [ NumProgSlots-1:0]                         own_i,
    input  logic [ NumProgSlots-1:0]                         free_i,
    input  logic [ NumProgSlots-1:0]                         done_i,
    input  logic [ NumProgSlots-1:0]                         src_done_i,
    input  logic [ NumProgSlots-1:0]                         busy_i,
    input  logic [ NumProgSlots-1:0]                         fail_i,
    input  logic [ NumProgSlots-1:0]                         retire_i,
    input  logic [ NumProgSlots-1:0][ProgUnitCountWidth-1:0] ndata_i,
    input  logic [ NumProgSlots-1:0][       StreamWidth-1:0] stream_i,
    input  logic [ NumProgSlots-1:0][        BlockWidth-1:0] block_i,
    input  logic [ NumProgSlots-1:0][         PageWidth-1:0] page_i,
    input  logic [ NumProgSlots-1:0][            KWidth-1:0] k_i,
    input  logic [ NumProgSlots-1:0][         MaxPlanes-1:0] planes_i,
    output logic                                             pick_o,
    output logic [ProgSlotWidth-1:0]                         pick_slot_o,
    output logic                                             free_o,
    output logic [ProgSlotWidth-1:0]                         free_slot_o,

    // Failed blocks, reported ahead of the retirement
    output alloc_bad_t bad_o,
    output logic       bad_valid_o,
    input  logic       bad_ready_i,

    // Superblock retirement through the stream
    input  logic [ NumStreams-1:0] abandon_i,
    input  logic                   retire_grant_i,
    output logic                   retire_o,
    output logic [StreamWidth-1:0] retire_stream_o,
    output logic [    SbWidth-1:0] retire_sb_o,

    // Unit RAM read
    output logic                           read_o,
    input  logic                           read_grant_i,
    output logic       [SlotUnitWidth-1:0] read_addr_o,
    input  die_unit_t                      read_unit_i,
    input  logic       [   OpTagWidth-1:0] read_tag_i,
    input  map_entry_t                     read_expected_i,

    // Failed program handed to the requeue with its units
    input  logic                          rq_grant_i,
    output logic                          rq_push_o,
    output logic [     ProgSlotWidth-1:0] rq_slot_o,
    output logic [       StreamWidth-1:0] rq_stream_o,
    output logic [ProgUnitCountWidth-1:0] rq_count_o,
    input  logic                          rq_full_i,

    // Completions
    output upd_req_t   upd_req_o,
    output logic       upd_req_valid_o,
    input  logic       upd_req_ready_i,
    output meta_done_t meta_done_o,
    output logic       meta_done_valid_o
);

  `include "mw_assert.svh"

  typedef enum logic [1:0] {
    DrainIdle,
    DrainRetire,
    DrainRun
  } drain_state_e;

  drain_state_e                          state_q;
  logic                                  bad_sent_q;
  logic         [     ProgSlotWidth-1:0] slot_q;
  logic         [ProgUnitCountWidth-1:0] j_q;
  logic                                  inflight_q;
  logic         [      NumProgSlots-1:0] ready;
  logic                                  out_valid_q;
  // The buffer address of a unit is not needed once it is programmed
  // verilator lint_off UNUSEDSIGNAL
  die_unit_t                             out_unit_q;
  // verilator lint_on UNUSEDSIGNAL
  logic         [        OpTagWidth-1:0] out_tag_q;
  map_entry_t                            out_expected_q;
  logic                                  failed;
  logic                                  out_done;
  logic                                  out_host;
  upd_req_t                              upd_q;
  logic                                  upd_valid_q;
  meta_done_t                            meta_done_q;
  logic                                  meta_done_valid_q;

  // Pick an own slot whose program and parity reads have both finished
  always_comb begin
    ready = own_i & done_i & src_done_i & ~busy_i & ~free_i;
    pick_o = (state_q == DrainIdle) && (|ready);
    pick_slot_o = '0;
    for (int i = NumProgSlots - 1; i >= 0; i--) begin
      if (ready[i]) begin
        pick_slot_o = ProgSlotWidth'(i);
      end
    end
  end

  assign bad_valid_o = (state_q == DrainRetire) && !bad_sent_q;
  assign bad_o.stream = stream_i[slot_q];
  assign bad_o.block = block_i[slot_q];
  assign bad_o.page = page_i[slot_q];
  assign bad_o.k = k_i[slot_q];
  assign bad_o.planes = planes_i[slot_q];

  // The superblock turns RETIRING only after its failed block is marked
  assign retire_stream_o = stream_i[slot_q];
  assign retire_sb_o = block_i[slot_q];
  assign retire_o = (state_q == DrainRetire) && bad_sent_q && !abandon_i[retire_stream_o] &&
                    retire_grant_i;

  // A failed program with units is handed to the requeue, which reads them from
  // the unit RAM and frees the slot after the last one
  assign failed = fail_i[slot_q];
  assign read_o = (state_q == DrainRun) && !failed && (j_q != ndata_i[slot_q]) && !inflight_q &&
                  !out_valid_q;
  assign read_addr_o = {slot_q, j_q[ProgUnitIdxWidth-1:0]};
  assign free_o = (state_q == DrainRun) && (j_q == ndata_i[slot_q]) && !inflight_q && !out_valid_q;
  assign free_slot_o = slot_q;

  assign rq_push_o = (state_q == DrainRun) && failed && (ndata_i[slot_q] != '0) && !rq_full_i &&
                     rq_grant_i;
  assign rq_slot_o = slot_q;
  assign rq_stream_o = stream_i[slot_q];
  assign rq_count_o = ndata_i[slot_q];

  // Output stage of one unit
  assign out_host = (out_unit_q.oob.kind == OobHost) || (out_unit_q.oob.kind == OobGc);
  assign out_done = out_valid_q && (!out_host || !upd_valid_q || upd_req_ready_i);

  ppa_t ppa;
  always_comb begin
    ppa.block = block_i[slot_q];
    ppa.page = page_i[slot_q];
    ppa.ch = k_i[slot_q][ChWidth-1:0];
    ppa.die = k_i[slot_q][KWidth-1:ChWidth];
    ppa.plane = out_unit_q.plane;
    ppa.unit = out_unit_q.unit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= DrainIdle;
      bad_sent_q        <= 1'b0;
      slot_q            <= '0;
      j_q               <= '0;
      inflight_q        <= 1'b0;
      out_valid_q       <= 1'b0;
      out_unit_q        <= '0;
      out_tag_q         <= '0;
      out_expected_q    <= '0;
      upd_valid_q       <= 1'b0;
      upd_q             <= '0;
      meta_done_valid_q <= 1'b0;
      meta_done_q       <= '0;
    end else begin
      inflight_q <= read_o && read_grant_i;
      if (read_o && read_grant_i) begin
        j_q <= j_q + 1'b1;
      end
      if (inflight_q) begin
        out_valid_q <= 1'b1;
        out_unit_q <= read_unit_i;
        out_tag_q <= read_tag_i;
        out_expected_q <= read_expected_i;
      end else if (out_done) begin
        out_valid_q <= 1'b0;
      end

      // Host units update the map, GC units commit by RELOC, metadata units
      // complete to the journal
      if (upd_req_ready_i) begin
        upd_valid_q <= 1'b0;
      end
      meta_done_valid_q <= 1'b0;
      if (out_done) begin
        if (out_host) begin
          upd_valid_q    <= 1'b1;
          upd_q          <= '0;
          upd_q.op       <= (out_unit_q.oob.kind == OobGc) ? UpdReloc : UpdHost;
          upd_q.expected <= (out_unit_q.oob.kind == OobGc) ? out_expected_q : '0;
          upd_q.tag      <= out_tag_q;
          upd_q.map_idx  <= out_unit_q.oob.word[MapIdxWidth-1:0];
          upd_q.new_ppa  <= ppa;
          upd_q.count    <= UnitCountWidth'(1);
        end else begin
          meta_done_valid_q <= 1'b1;
          meta_done_q.tag   <= out_tag_q;
          meta_done_q.ppa   <= ppa;
          meta_done_q.ok    <= 1'b1;
        end
      end

      unique case (state_q)
        DrainIdle: begin
          if (pick_o) begin
            slot_q     <= pick_slot_o;
            j_q        <= '0;
            bad_sent_q <= 1'b0;
            state_q    <= retire_i[pick_slot_o] ? DrainRetire : DrainRun;
          end
        end
        DrainRetire: begin
          if (bad_valid_o && bad_ready_i) begin
            bad_sent_q <= 1'b1;
          end
          if (retire_o) begin
            state_q <= DrainRun;
          end
        end
        DrainRun: begin
          if (free_o || rq_push_o) begin
            state_q <= DrainIdle;
          end
        end
        default: state_q <= DrainIdle;
      endcase
    end
  end

  assign upd_req_o = upd_q;
  assign upd_req_valid_o = upd_valid_q;
  assign meta_done_o = meta_done_q;
  assign meta_done_valid_o = meta_done_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_upd_hs, upd_req_valid_o, upd_req_ready_i, upd_req_o)
  `MW_ASSERT_HANDSHAKE(a_bad_hs, bad_valid_o, bad_ready_i, bad_o)
  `MW_ASSERT(a_bad_has_planes, bad_valid_o |-> (bad_o.planes != '0))
  `MW_ASSERT(a_free_allocated, free_o |-> !free_i[slot_q])
  `MW_ASSERT(a_run_owned, (state_q != DrainIdle) |-> busy_i[slot_q])
  `MW_ASSERT(a_upd_kept, (upd_req_valid_o && !upd_req_ready_i) |-> !(out_done && out_host))
  `MW_ASSERT(a_failed_no_read, (inflight_q || out_valid_q) |-> !failed)
  `MW_ASSERT_KNOWN(a_upd_valid_known, upd_req_valid_o)

endmodule
