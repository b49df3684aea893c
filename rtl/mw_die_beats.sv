// Unit beat stream of one channel

module mw_die_beats
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jobs in header order
    input logic     job_push_i,
    input die_job_t job_i,

    // Read payload RAM share
    output logic                                    read_req_o,
    output logic [    DieWidth-1:0]                 read_die_o,
    output logic [   UnitWidth-1:0]                 read_unit_o,
    input  logic                                    read_gnt_i,
    input  logic [MaxDiesPerCh-1:0][PlaneWidth-1:0] read_plane_i,
    input  logic [   AddrWidth-1:0]                 read_addr_i,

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
  // Two beats cover the slot RAM latency. The port takes at most one a cycle,
  // and every beat carries a 16-byte OOB, so more depth only costs flops.
  localparam int unsigned UnitFifoDepth = 2;
  localparam int unsigned BeatCountWidth = $clog2(UnitFifoDepth + 1);

  typedef struct packed {
    logic      last;
    logic      parity;
    die_unit_t unit;
  } beat_t;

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
  logic stream_read_fire;
  logic stream_pf_beat;
  logic [UnitWidth-1:0] unit_sel;
  logic read_fetch_q;
  logic [PlaneWidth-1:0] read_plane_q;
  logic [UnitWidth-1:0] read_unit_q;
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
  assign unit_sel = lowest_unit(cur_q.mask);
  assign cur_mask_next = cur_q.mask & ~(UnitsPerPlanePage'(1) << unit_sel);
  assign read_req_o = cur_valid_q && cur_q.read && unit_room;
  assign read_die_o = cur_q.die;
  assign read_unit_o = unit_sel;
  assign stream_read_fire = read_req_o && read_gnt_i;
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
    end else if (stream_read_fire) begin
      cur_q.mask <= cur_mask_next;
    end
    if (stream_read_fire) begin
      read_plane_q <= read_plane_i[cur_q.die];
      read_unit_q  <= unit_sel;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q     <= 1'b0;
      cur_index_q     <= '0;
      beat_parity_q   <= 1'b0;
      fetch_pending_q <= 1'b0;
      fetch_last_q    <= 1'b0;
      read_fetch_q    <= 1'b0;
    end else begin
      fetch_pending_q <= stream_slot_fire || stream_read_fire;
      fetch_last_q    <= (stream_slot_fire || stream_read_fire) && stream_last;
      read_fetch_q    <= stream_read_fire;
      if (job_pop) begin
        cur_valid_q <= 1'b1;
        cur_index_q <= (ProgUnitIdxWidth + 1)'(1);
      end else if (stream_read_fire || stream_pf_beat || stream_slot_fire) begin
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

  // Read and slot beats enter the FIFO one cycle after their fetch
  always_comb begin
    unit_push = stream_pf_beat || read_fetch_q || (slot_data_valid_i && !slot_for_stage_i);
    unit_push_beat.parity = beat_parity_q;
    unit_push_beat.unit = '0;
    if (stream_pf_beat) begin
      unit_push_beat.unit = pf_unit_i;
      unit_push_beat.last = stream_last;
    end else if (read_fetch_q) begin
      unit_push_beat.unit.plane = read_plane_q;
      unit_push_beat.unit.unit  = read_unit_q;
      unit_push_beat.unit.addr  = read_addr_i;
      unit_push_beat.last       = fetch_last_q;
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
  `MW_ASSERT(a_read_fetch_alone, !(read_fetch_q && slot_data_valid_i && !slot_for_stage_i))
  `MW_ASSERT(a_read_mask_left, !(cur_valid_q && cur_q.read && (cur_q.mask == '0)))

endmodule
