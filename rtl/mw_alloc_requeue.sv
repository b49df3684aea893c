// Allocator requeue of failed programs

module mw_alloc_requeue
  import mw_pkg::*;
#(
    localparam int unsigned SlotUnitWidth = ProgSlotWidth + ProgUnitIdxWidth,
    localparam int unsigned UnitsWidth = ProgUnitCountWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Failed program handed over with its units
    input  logic                          push_i,
    input  logic                          push_meta_i,
    input  logic [     ProgSlotWidth-1:0] push_slot_i,
    input  logic [       StreamWidth-1:0] push_stream_i,
    input  logic [ProgUnitCountWidth-1:0] push_count_i,
    output logic                          full_o,
    output logic                          meta_full_o,

    // Unit RAM read
    output logic                                  read_o,
    input  logic                                  read_grant_i,
    output logic              [SlotUnitWidth-1:0] read_addr_o,
    input  alloc_slot_entry_t                     read_entry_i,

    // Unit offered to the intake
    output alloc_unit_t head_o,
    output logic        head_valid_o,
    output logic        head_meta_o,
    input  logic        pop_i,

    // Slot released with its last unit
    output logic                     free_o,
    output logic [ProgSlotWidth-1:0] free_slot_o,

    // Units waiting in each queue, host then metadata
    output logic [1:0][UnitsWidth-1:0] units_o
);

  `include "mw_assert.svh"

  localparam int unsigned ProgDepth = 2;
  localparam int unsigned Host = 0;
  localparam int unsigned Meta = 1;

  typedef struct packed {
    logic [ProgSlotWidth-1:0]      slot;
    logic [StreamWidth-1:0]        stream;
    logic [ProgUnitCountWidth-1:0] count;
  } rq_prog_t;

  // ---------------------------------------------------------------------------
  // Failed programs, one queue for metadata and one for host and GC streams
  // ---------------------------------------------------------------------------

  // Keep metadata programs apart. Behind a host unit that waits for the journal
  // they would hold back the journal itself.
  rq_prog_t [1:0]                            prog;
  logic     [1:0]                            prog_empty;
  logic     [1:0]                            prog_full;
  logic     [1:0]                            prog_push;
  logic     [1:0]                            prog_pop;
  logic     [1:0][$clog2(ProgDepth + 1)-1:0] unused_prog_count;
  rq_prog_t                                  push_prog;

  assign push_prog.slot   = push_slot_i;
  assign push_prog.stream = push_stream_i;
  assign push_prog.count  = push_count_i;
  assign prog_push[Host]  = push_i && !push_meta_i;
  assign prog_push[Meta]  = push_i && push_meta_i;

  for (genvar k = 0; k < 2; k++) begin : g_prog
    mw_fifo #(
        .T    (rq_prog_t),
        .Depth(ProgDepth)
    ) u_prog (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (prog_push[k]),
        .data_i (push_prog),
        .pop_i  (prog_pop[k]),
        .data_o (prog[k]),
        .empty_o(prog_empty[k]),
        .full_o (prog_full[k]),
        .count_o(unused_prog_count[k])
    );
  end

  assign full_o = prog_full[Host];
  assign meta_full_o = prog_full[Meta];

  // ---------------------------------------------------------------------------
  // Head unit
  // ---------------------------------------------------------------------------

  // One head register serves both queues. A host unit in it gives way to a
  // waiting metadata program and is read again later.
  logic        [1:0][ProgUnitCountWidth-1:0] next_q;
  logic        [1:0][        UnitsWidth-1:0] units_q;
  logic                                      head_valid_q;
  logic                                      head_meta_q;
  alloc_unit_t                               head_q;
  logic                                      inflight_q;
  logic                                      inflight_meta_q;
  logic                                      fetch_meta;
  logic                                      preempt;
  logic                                      pop_kind;
  logic                                      pop_last;

  assign fetch_meta = !prog_empty[Meta];
  assign read_o = !(prog_empty[Host] && prog_empty[Meta]) && !head_valid_q && !inflight_q;
  assign read_addr_o = {prog[fetch_meta].slot, next_q[fetch_meta][ProgUnitIdxWidth-1:0]};
  assign preempt = head_valid_q && !head_meta_q && !prog_empty[Meta] && !pop_i;

  assign pop_kind = head_meta_q;
  assign pop_last = (next_q[pop_kind] + 1'b1 == prog[pop_kind].count);
  assign prog_pop[Host] = pop_i && pop_last && !pop_kind;
  assign prog_pop[Meta] = pop_i && pop_last && pop_kind;
  assign free_o = pop_i && pop_last;
  assign free_slot_o = prog[pop_kind].slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q          <= '0;
      units_q         <= '0;
      head_valid_q    <= 1'b0;
      head_meta_q     <= 1'b0;
      inflight_q      <= 1'b0;
      inflight_meta_q <= 1'b0;
    end else begin
      inflight_q <= read_o && read_grant_i;
      if (read_o && read_grant_i) begin
        inflight_meta_q <= fetch_meta;
      end

      if (inflight_q) begin
        head_valid_q <= 1'b1;
        head_meta_q  <= inflight_meta_q;
      end else if (pop_i || preempt) begin
        head_valid_q <= 1'b0;
      end

      // Step to the next unit of the program
      if (pop_i) begin
        next_q[pop_kind] <= pop_last ? '0 : next_q[pop_kind] + 1'b1;
      end

      for (int k = 0; k < 2; k++) begin
        units_q[k] <= units_q[k] + (prog_push[k] ? UnitsWidth'(push_count_i) : '0) -
                      UnitsWidth'(pop_i && (pop_kind == 1'(k)));
      end
    end
  end

  // Load the unit read in the last cycle
  always_ff @(posedge clk_i) begin
    if (inflight_q) begin
      head_q.stream   <= prog[inflight_meta_q].stream;
      head_q.tag      <= read_entry_i.tag;
      head_q.addr     <= read_entry_i.unit.addr;
      head_q.oob      <= read_entry_i.unit.oob;
      head_q.expected <= read_entry_i.expected;
    end
  end

  assign head_o = head_q;
  assign head_valid_o = head_valid_q;
  assign head_meta_o = head_meta_q;
  assign units_o = units_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT(a_push_room, push_i |-> !prog_full[push_meta_i])
  `MW_ASSERT(a_push_units, push_i |-> (push_count_i != '0))
  `MW_ASSERT(a_pop_head, pop_i |-> head_valid_q)
  `MW_ASSERT(a_head_queued, head_valid_q |-> !prog_empty[head_meta_q])
  `MW_ASSERT(a_units_queued, (units_q[Host] == '0) == prog_empty[Host])
  `MW_ASSERT(a_meta_units_queued, (units_q[Meta] == '0) == prog_empty[Meta])
  `MW_ASSERT(a_head_stream,
             head_valid_q |-> ((head_q.stream == StreamWidth'(NumStreams - 1)) == head_meta_q))
  `MW_COVER(c_preempt, preempt)

endmodule
