// Unit beat stream of one channel

module mw_die_beats
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jobs in header order
    input logic     job_push_i,
    input die_job_t job_i,

    // Read units of the die being streamed
    output logic      [   UnitWidth-1:0] unit_sel_o,
    input  die_unit_t [MaxDiesPerCh-1:0] read_unit_i,

    // Slot RAM share
    output logic                             slot_req_o,
    output logic      [   ProgSlotWidth-1:0] slot_req_slot_o,
    output logic      [ProgUnitIdxWidth-1:0] slot_req_index_o,
    input  logic                             slot_gnt_i,
    input  logic                             slot_data_valid_i,
    input  logic                             slot_for_stage_i,
    input  die_unit_t                        slot_data_i,

    // Power-fail program units
    output logic      [ProgUnitIdxWidth-1:0] pf_index_o,
    input  die_unit_t                        pf_unit_i,

    // Unit channel of the die-operation port
    output die_unit_t die_unit_o,
    output logic      die_unit_valid_o,
    input  logic      die_unit_ready_i
);

  `include "mw_assert.svh"

  localparam int unsigned Dies = MaxDiesPerCh;
  localparam int unsigned JobDepth = 2 * Dies;
  localparam int unsigned UnitFifoDepth = 4;
  localparam int unsigned BeatCountWidth = $clog2(UnitFifoDepth + 1);

  typedef struct packed {
    logic      last;
    logic      parity;
    die_unit_t unit;
  } beat_t;

  function automatic logic [UnitWidth-1:0] lowest_unit(input logic [UnitsPerPlanePage-1:0] mask);
    logic [UnitWidth-1:0] index;
    index = '0;
    for (int u = UnitsPerPlanePage - 1; u >= 0; u--) begin
      if (mask[u]) begin
        index = UnitWidth'(u);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------

  die_job_t job_head;
  logic job_empty;
  logic job_full;
  logic job_pop;
  logic [$clog2(JobDepth + 1)-1:0] unused_job_count;

  mw_fifo #(
      .T    (die_job_t),
      .Depth(JobDepth)
  ) u_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (job_push_i),
      .data_i (job_i),
      .pop_i  (job_pop),
      .data_o (job_head),
      .empty_o(job_empty),
      .full_o (job_full),
      .count_o(unused_job_count)
  );

  // ---------------------------------------------------------------------------
  // Current job
  // ---------------------------------------------------------------------------

  logic cur_valid_q;
  die_job_t cur_q;
  logic [ProgUnitIdxWidth:0] cur_index_q;
  logic beat_parity_q;
  logic fetch_pending_q;
  logic fetch_last_q;
  logic [BeatCountWidth-1:0] unit_count;
  logic unit_room;
  logic stream_read_beat;
  logic stream_pf_beat;
  logic stream_slot_fire;
  logic stream_last;
  logic [UnitsPerPlanePage-1:0] cur_mask_next;
  logic unit_push;
  beat_t unit_push_beat;
  beat_t unit_head;
  logic unit_empty;
  logic unit_full;
  logic unit_pop;

  // One slot is kept for the fetch in flight
  assign unit_room = (unit_count + BeatCountWidth'(fetch_pending_q)) < BeatCountWidth'(UnitFifoDepth);
  assign job_pop = !cur_valid_q && !job_empty;
  assign unit_sel_o = cur_q.mask == '0 ? '0 : lowest_unit(cur_q.mask);
  assign cur_mask_next = cur_q.mask & ~(UnitsPerPlanePage'(1) << unit_sel_o);
  assign stream_read_beat = cur_valid_q && cur_q.read && unit_room;
  assign stream_pf_beat = cur_valid_q && cur_q.pf && unit_room;
  assign slot_req_o = cur_valid_q && !cur_q.read && !cur_q.pf && unit_room;
  assign pf_index_o = (cur_valid_q && cur_q.pf) ? ProgUnitIdxWidth'(cur_index_q) : '0;
  assign stream_slot_fire = slot_req_o && slot_gnt_i;
  assign stream_last = cur_q.read ? (cur_mask_next == '0) :
                                    (cur_index_q + 1'b1 == (ProgUnitIdxWidth + 1)'(cur_q.count));
  assign slot_req_slot_o = cur_q.slot;
  assign slot_req_index_o = ProgUnitIdxWidth'(cur_index_q);

  always_ff @(posedge clk_i) begin
    if (job_pop) begin
      cur_q <= job_head;
    end else if (stream_read_beat) begin
      cur_q.mask <= cur_mask_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q     <= 1'b0;
      cur_index_q     <= '0;
      beat_parity_q   <= 1'b0;
      fetch_pending_q <= 1'b0;
      fetch_last_q    <= 1'b0;
    end else begin
      fetch_pending_q <= stream_slot_fire;
      fetch_last_q    <= stream_slot_fire && stream_last;
      if (job_pop) begin
        cur_valid_q <= 1'b1;
        cur_index_q <= (ProgUnitIdxWidth + 1)'(1);
      end else if (stream_read_beat || stream_pf_beat || stream_slot_fire) begin
        cur_index_q <= cur_index_q + 1'b1;
        if (stream_last) begin
          cur_valid_q <= 1'b0;
        end
      end
      if (unit_push && unit_push_beat.last) begin
        beat_parity_q <= !beat_parity_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat FIFO
  // ---------------------------------------------------------------------------

  // Beats enter the FIFO straight from the read slot or one cycle after a fetch
  always_comb begin
    unit_push = stream_read_beat || stream_pf_beat || (slot_data_valid_i && !slot_for_stage_i);
    unit_push_beat.parity = beat_parity_q;
    if (stream_read_beat) begin
      unit_push_beat.unit = read_unit_i[cur_q.die];
      unit_push_beat.last = stream_last;
    end else if (stream_pf_beat) begin
      unit_push_beat.unit = pf_unit_i;
      unit_push_beat.last = stream_last;
    end else begin
      unit_push_beat.unit = slot_data_i;
      unit_push_beat.last = fetch_last_q;
    end
  end

  mw_fifo #(
      .T    (beat_t),
      .Depth(UnitFifoDepth)
  ) u_units (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (unit_push),
      .data_i (unit_push_beat),
      .pop_i  (unit_pop),
      .data_o (unit_head),
      .empty_o(unit_empty),
      .full_o (unit_full),
      .count_o(unit_count)
  );

  assign unit_pop = !unit_empty && die_unit_ready_i;
  assign die_unit_o = unit_head.unit;
  assign die_unit_valid_o = !unit_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic last_beat_q;
  logic last_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_beat_q   <= 1'b1;
      last_parity_q <= 1'b0;
    end else if (unit_pop) begin
      last_beat_q   <= unit_head.last;
      last_parity_q <= unit_head.parity;
    end
  end

  `MW_ASSERT(a_units_contiguous, !(unit_pop && !last_beat_q && (unit_head.parity != last_parity_q)))
  `MW_ASSERT(a_job_room, !(job_push_i && job_full && !job_pop))
  `MW_ASSERT(a_unit_room, !(unit_push && unit_full))
  `MW_ASSERT(a_pf_not_read, !(cur_valid_q && cur_q.pf && cur_q.read))
  `MW_ASSERT(a_slot_data_expected, !(slot_data_valid_i && !slot_for_stage_i && !fetch_pending_q))

endmodule
