// Erase request arbiter

module mw_die_erase
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Metadata erases
    input  erase_req_t  meta_i,
    input  logic        meta_valid_i,
    output logic        meta_ready_o,
    output erase_done_t meta_done_o,
    output logic        meta_done_valid_o,

    // GC erases
    input  erase_req_t  gc_i,
    input  logic        gc_valid_i,
    output logic        gc_ready_o,
    output erase_done_t gc_done_o,
    output logic        gc_done_valid_o,

    // Die scheduler
    output erase_req_t  erase_o,
    output logic        erase_valid_o,
    input  logic        erase_ready_i,
    input  erase_done_t erase_done_i,
    input  logic        erase_done_valid_i
);

  `include "mw_assert.svh"

  logic pick_gc;
  logic last_gc_q;
  logic held_q;
  logic held_gc_q;
  logic fire;

  // Alternate under contention and keep a waiting grant until its handshake
  always_comb begin
    if (held_q) begin
      pick_gc = held_gc_q;
    end else if (meta_valid_i && gc_valid_i) begin
      pick_gc = !last_gc_q;
    end else begin
      pick_gc = gc_valid_i;
    end
  end

  assign erase_o = pick_gc ? gc_i : meta_i;
  assign erase_valid_o = pick_gc ? gc_valid_i : meta_valid_i;
  assign fire = erase_valid_o && erase_ready_i;
  assign meta_ready_o = !pick_gc && erase_ready_i;
  assign gc_ready_o = pick_gc && erase_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gc_q <= 1'b0;
      held_q    <= 1'b0;
      held_gc_q <= 1'b0;
    end else begin
      held_q    <= erase_valid_o && !erase_ready_i;
      held_gc_q <= pick_gc;
      if (fire) begin
        last_gc_q <= pick_gc;
      end
    end
  end

  // Route each completion by the GC bit of its tag
  assign meta_done_o = erase_done_i;
  assign gc_done_o = erase_done_i;
  assign meta_done_valid_o = erase_done_valid_i && !erase_done_i.tag[EraseTagGcBit];
  assign gc_done_valid_o = erase_done_valid_i && erase_done_i.tag[EraseTagGcBit];

  `MW_ASSERT_HANDSHAKE(a_meta_handshake, meta_valid_i, meta_ready_o, meta_i)
  `MW_ASSERT_HANDSHAKE(a_gc_handshake, gc_valid_i, gc_ready_o, gc_i)
  `MW_ASSERT_HANDSHAKE(a_erase_handshake, erase_valid_o, erase_ready_i, erase_o)
  `MW_ASSERT(a_meta_tag, meta_valid_i |-> !meta_i.tag[EraseTagGcBit])
  `MW_ASSERT(a_gc_tag, gc_valid_i |-> gc_i.tag[EraseTagGcBit])
  `MW_ASSERT(a_held_valid, held_q |-> (held_gc_q ? gc_valid_i : meta_valid_i))
  `MW_COVER(c_contention, meta_valid_i && gc_valid_i)

endmodule
