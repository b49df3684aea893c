// Allocator unit intake

module mw_alloc_intake
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic pwr_fail_i,

    // Host, metadata and GC units
    input  wr_unit_t            wr_unit_i,
    input  logic                wr_unit_valid_i,
    output logic                wr_unit_ready_o,
    output unit_done_t          done_o,
    output logic                done_valid_o,
    input  meta_wr_t            meta_wr_i,
    input  logic                meta_wr_valid_i,
    output logic                meta_wr_ready_o,
    input  gc_unit_t            gc_unit_i,
    input  logic                gc_unit_valid_i,
    output logic                gc_unit_ready_o,
    output gc_unit_done_t       gc_done_o,
    output logic                gc_done_valid_o,
    output pace_evt_t           pace_evt_o,
    input  logic          [1:0] pace_hold_i,

    // Head unit of the requeue of failed programs
    input  alloc_unit_t rq_head_i,
    input  logic        rq_valid_i,
    input  logic        rq_meta_i,
    output logic        rq_pop_o,

    // Unit offered to the placement logic
    output logic                         in_valid_o,
    output alloc_unit_t                  in_unit_o,
    output logic                         in_host_o,
    input  logic        [NumStreams-1:0] stream_consume_i,
    input  logic        [NumStreams-1:0] cur_valid_i,
    input  logic                         in_consume_i,
    input  logic                         place_i,
    input  logic                         act_part_i,

    // RELOC results
    input logic                  reloc_done_i,
    input logic [OpTagWidth-1:0] reloc_tag_i,
    input logic                  reloc_ok_i
);

  `include "mw_assert.svh"

  localparam logic [StreamWidth-1:0] MetaStream = StreamWidth'(NumStreams - 1);

  function automatic logic stream_gc(input logic [StreamWidth-1:0] stream);
    return (stream == StreamWidth'(TempGc)) || (stream == StreamWidth'(3 + TempGc));
  endfunction

  // Requeued units of metadata programs go first, those of other programs after
  // the metadata units
  alloc_unit_t rq_head;
  logic        rq_empty;
  logic        rq_pop;
  alloc_unit_t rq_meta_head;
  logic        rq_meta_empty;
  logic        rq_meta_pop;

  assign rq_head = rq_head_i;
  assign rq_meta_head = rq_head_i;
  assign rq_empty = !rq_valid_i || rq_meta_i;
  assign rq_meta_empty = !rq_valid_i || !rq_meta_i;
  assign rq_pop_o = rq_pop || rq_meta_pop;

  // ---------------------------------------------------------------------------
  // Intake: choose one unit a cycle
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    SrcRequeueMeta,
    SrcRequeue,
    SrcMeta,
    SrcHost,
    SrcGc
  } in_source_e;

  logic                          in_valid;
  in_source_e                    in_source;
  alloc_unit_t                   in_unit;
  logic                          in_host;
  logic                          in_gc;
  logic                          host_offer;
  logic                          gc_offer;
  logic                          gc_turn_q;
  logic                          take_gc;
  logic        [StreamWidth-1:0] host_stream;
  logic        [StreamWidth-1:0] gc_stream;

  assign host_stream = StreamWidth'(wr_unit_i.part) * StreamWidth'(3) +
                       StreamWidth'(wr_unit_i.temp);
  assign gc_stream = StreamWidth'(gc_unit_i.part) * StreamWidth'(3) + StreamWidth'(TempGc);

  // Host units of a partition under pace hold wait here. GC units are never held,
  // and they alternate with host units when both are offered.
  assign host_offer = wr_unit_valid_i && enable_i && !pwr_fail_i && !pace_hold_i[wr_unit_i.part];
  assign gc_offer = gc_unit_valid_i && enable_i && !pwr_fail_i;
  assign take_gc = gc_offer && (!host_offer || gc_turn_q);

  // Let GC units pass a requeued host unit whose stream has no superblock. That
  // stream can wait at the GC reserve, and only GC can free the space it needs.
  // A GC unit commits by compare-and-swap, so it never overtakes a newer host
  // write of its unit. Host units never pass the requeue. The term uses
  // registers alone to keep the free count and GC status out of the select.
  logic rq_held;
  logic gc_bypass;

  assign rq_held   = !rq_empty && !stream_gc(rq_head.stream) && !cur_valid_i[rq_head.stream];
  assign gc_bypass = rq_held && gc_offer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_turn_q <= 1'b0;
    end else if (host_offer && gc_offer) begin
      gc_turn_q <= !gc_turn_q;
    end
  end

  // Take metadata units ahead of requeued host units. A requeued host unit can
  // wait for the open record of its new superblock to become durable, and only
  // metadata programs make the journal durable.
  always_comb begin
    in_valid  = 1'b0;
    in_source = SrcHost;
    in_unit   = '0;
    if (!rq_meta_empty) begin
      in_valid  = 1'b1;
      in_source = SrcRequeueMeta;
      in_unit   = rq_meta_head;
    end else if (meta_wr_valid_i && enable_i) begin
      in_valid = 1'b1;
      in_source = SrcMeta;
      in_unit.stream = MetaStream;
      in_unit.tag = meta_wr_i.tag;
      in_unit.addr = meta_wr_i.addr;
      in_unit.oob = meta_wr_i.oob;
    end else if (!rq_empty && !gc_bypass) begin
      in_valid  = 1'b1;
      in_source = SrcRequeue;
      in_unit   = rq_head;
    end else if (take_gc || gc_bypass) begin
      in_valid = 1'b1;
      in_source = SrcGc;
      in_unit.stream = gc_stream;
      in_unit.tag = gc_unit_i.tag;
      in_unit.addr = gc_unit_i.addr;
      in_unit.oob.kind = OobGc;
      in_unit.oob.word = 32'(gc_unit_i.map_idx);
      in_unit.expected = gc_unit_i.expected;
    end else if (host_offer) begin
      in_valid = 1'b1;
      in_source = SrcHost;
      in_unit.stream = host_stream;
      in_unit.tag = OpTagWidth'(wr_unit_i.tag);
      in_unit.addr = wr_unit_i.addr;
      in_unit.oob.kind = OobHost;
      in_unit.oob.word = 32'(wr_unit_i.map_idx);
    end
    in_host = (in_unit.stream != MetaStream);
    in_gc   = stream_gc(in_unit.stream);
  end

  assign in_valid_o = in_valid;
  assign in_unit_o  = in_unit;
  assign in_host_o  = in_host;

  // Source picked by the intake priority
  logic meta_offer;
  logic pick_rq_meta;
  logic pick_meta;
  logic pick_rq;
  logic pick_gc;
  logic pick_host;

  assign meta_offer = meta_wr_valid_i && enable_i;
  assign pick_rq_meta = !rq_meta_empty;
  assign pick_meta = rq_meta_empty && meta_offer;
  assign pick_rq = rq_meta_empty && !meta_offer && !rq_empty && !gc_bypass;
  assign pick_gc = rq_meta_empty && !meta_offer && (gc_bypass || (rq_empty && take_gc));
  assign pick_host = rq_meta_empty && !meta_offer && rq_empty && !take_gc && host_offer;

  // Take each source from its own stream's terms rather than from the picked unit
  assign wr_unit_ready_o = pick_host && stream_consume_i[host_stream];
  assign gc_unit_ready_o = pick_gc && stream_consume_i[gc_stream];
  assign meta_wr_ready_o = pick_meta && stream_consume_i[MetaStream];
  assign rq_pop = pick_rq && stream_consume_i[rq_head.stream];
  assign rq_meta_pop = pick_rq_meta && stream_consume_i[rq_meta_head.stream];

  // NO_SPACE completions
  logic       done_valid_q;
  unit_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= in_consume_i && !place_i && !in_gc;
      if (in_consume_i && !place_i) begin
        done_q.tag    <= in_unit.tag[TagWidth-1:0];
        done_q.status <= StNoSpace;
      end
    end
  end

  assign done_o = done_q;
  assign done_valid_o = done_valid_q;

  // GC completions: the RELOC result, or no space at all
  gc_unit_done_t gc_done_q;
  logic          gc_done_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_done_valid_q <= 1'b0;
      gc_done_q       <= '0;
    end else begin
      gc_done_valid_q <= reloc_done_i || (in_consume_i && !place_i && in_gc);
      if (reloc_done_i) begin
        gc_done_q.tag       <= reloc_tag_i;
        gc_done_q.committed <= reloc_ok_i;
      end else begin
        gc_done_q.tag       <= in_unit.tag;
        gc_done_q.committed <= 1'b0;
      end
    end
  end

  assign gc_done_o = gc_done_q;
  assign gc_done_valid_o = gc_done_valid_q;

  // Pacing events, one cycle each. A host unit counts as waiting while pace hold
  // or the lack of an open superblock keeps it here.
  pace_evt_t pace_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pace_evt_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        pace_evt_q.host_placed[p] <= place_i && (in_source == SrcHost) && (act_part_i == 1'(p));
        pace_evt_q.gc_placed[p] <= place_i && (in_source == SrcGc) && (act_part_i == 1'(p));
        pace_evt_q.host_waiting[p] <= wr_unit_valid_i && enable_i && !pwr_fail_i &&
                                      (wr_unit_i.part == 1'(p)) && !wr_unit_ready_o &&
                                      (pace_hold_i[p] || !cur_valid_i[host_stream]);
      end
    end
  end

  assign pace_evt_o = pace_evt_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_gc_unit_handshake, gc_unit_valid_i, gc_unit_ready_o, gc_unit_i)
  `MW_ASSERT(a_hold_host, (wr_unit_valid_i && pace_hold_i[wr_unit_i.part]) |-> !wr_unit_ready_o)
  `MW_ASSERT(a_gc_done_single, !(reloc_done_i && in_consume_i && !place_i && in_gc))
  `MW_ASSERT(a_host_behind_requeue, wr_unit_ready_o |-> rq_empty)
  `MW_COVER(c_gc_place, place_i && (in_source == SrcGc))
  `MW_COVER(c_gc_bypass, gc_unit_ready_o && !rq_empty)
  `MW_COVER(c_gc_no_space, in_consume_i && !place_i && in_gc)

endmodule
