// GC space rules

module mw_gc_room
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the geometry is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic     [1:0][SbWidth:0] free_count_i,
    input gc_room_t                  gc_room_i,
    input logic     [1:0]            mount_collect_i,
    input logic     [1:0]            running_i,

    // Victim contexts
    input logic [NumGcVictims-1:0]                      ctx_busy_i,
    input logic [NumGcVictims-1:0]                      ctx_pass_i,
    input logic [NumGcVictims-1:0]                      ctx_part_i,
    input logic [NumGcVictims-1:0][ValidCountWidth-1:0] ctx_count_i,
    input logic [NumGcVictims-1:0]                      ctx_count_read_i,
    input logic [NumGcVictims-1:0][GcBufCountWidth-1:0] upstream_i,
    input logic [NumGcVictims-1:0]                      unit_handed_i,
    input logic [NumGcVictims-1:0]                      ctx_no_gain_i,

    // Selections
    input logic select_part_i,
    input logic select_none_i,
    input logic victim_taken_i,

    output logic            [ValidCountWidth-1:0]                  min_gain_o,
    output logic            [                1:0][GcRoomWidth-1:0] headroom_o,
    output gc_part_status_t                                        part_status_o
);

  `include "mw_assert.svh"

  localparam int unsigned MemberCountWidth = MemberWidth + 1;

  // Geometry figures, settled long before GC can run after an enable
  logic [MemberCountWidth-1:0] members_q;
  logic [ ValidCountWidth-1:0] min_gain_q;
  logic [ ValidCountWidth-1:0] sb_units_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      members_q  <= '0;
      min_gain_q <= '0;
      sb_units_q <= '0;
    end else begin
      members_q  <= MemberCountWidth'(cfg_i.channels) * MemberCountWidth'(cfg_i.dies_per_ch) *
                    MemberCountWidth'(cfg_i.planes);
      min_gain_q <= ValidCountWidth'(members_q) * ValidCountWidth'(UnitsPerPlanePage);
      sb_units_q <= ValidCountWidth'(members_q - 1'b1) * ValidCountWidth'(cfg_i.pages) *
                    ValidCountWidth'(UnitsPerPlanePage);
    end
  end

  assign min_gain_o = min_gain_q;

  // Count units handed to the GC stream since each victim's count was read
  logic [NumGcVictims-1:0][ValidCountWidth-1:0] handed_q;
  logic [NumGcVictims-1:0][ValidCountWidth-1:0] remaining;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
    end else begin
      for (int c = 0; c < NumGcVictims; c++) begin
        if (ctx_count_read_i[c]) begin
          handed_q[c] <= '0;
        end else if (unit_handed_i[c] && (handed_q[c] != '1)) begin
          handed_q[c] <= handed_q[c] + 1'b1;
        end
      end
    end
  end

  // Clamp at zero on the borrow of the subtraction
  always_comb begin
    for (int c = 0; c < NumGcVictims; c++) begin
      logic [ValidCountWidth:0] difference;
      difference   = {1'b0, ctx_count_i[c]} - {1'b0, handed_q[c]};
      remaining[c] = difference[ValidCountWidth] ? '0 : difference[ValidCountWidth-1:0];
    end
  end

  // Room for the copies: the open GC superblock and every free superblock above the last
  logic [1:0][GcRoomWidth-1:0] free_units_q;
  logic [1:0][GcRoomWidth-1:0] room_q;
  logic [1:0][GcRoomWidth-1:0] committed_q;

  for (genvar p = 0; p < 2; p++) begin : g_room
    logic [SbWidth:0] usable_q;
    logic [GcRoomWidth-1:0] committed;

    // Keep the last free superblock back, except for a mount's collection. The count is
    // registered first, so the multiply starts from flops.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        usable_q <= '0;
      end else begin
        usable_q <= mount_collect_i[p] ? free_count_i[p] :
                    (free_count_i[p] > (SbWidth + 1)'(1)) ? free_count_i[p] - 1'b1 : '0;
      end
    end

    always_comb begin
      committed = '0;
      for (int c = 0; c < NumGcVictims; c++) begin
        if (ctx_busy_i[c] && (ctx_part_i[c] == 1'(p))) begin
          committed = committed + GcRoomWidth'(remaining[c]);
        end
      end
    end

    logic [GcRoomWidth:0] spare;

    assign spare = {1'b0, room_q[p]} - {1'b0, committed_q[p]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_units_q[p] <= '0;
        room_q[p]       <= '0;
        committed_q[p]  <= '0;
        headroom_o[p]   <= '0;
      end else begin
        free_units_q[p] <= GcRoomWidth'(usable_q) * GcRoomWidth'(sb_units_q);
        room_q[p]       <= free_units_q[p] + GcRoomWidth'(gc_room_i[p]);
        committed_q[p]  <= committed;
        headroom_o[p]   <= spare[GcRoomWidth] ? '0 : spare[GcRoomWidth-1:0];
      end
    end
  end

  // Last fit: the victims' remaining units need more than the GC stream holds, and
  // one more superblock takes them. The GC stream may then open the last free
  // superblock, because the victims' erases give it back.
  logic [1:0][ValidCountWidth-1:0] stream_room_q;
  logic [1:0]                      last_fit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_room_q <= '0;
      last_fit_q    <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        stream_room_q[p] <= gc_room_i[p];
        last_fit_q[p] <= (committed_q[p] > GcRoomWidth'(stream_room_q[p])) &&
                         (committed_q[p] <= GcRoomWidth'(stream_room_q[p]) + GcRoomWidth'(sb_units_q));
      end
    end
  end

  assign part_status_o.last_fit = last_fit_q;

  // Partition status for the allocator
  logic [1:0] pending;
  logic [1:0] in_collection;
  logic [1:0] gaining;
  logic [1:0] no_victim_q;
  logic [1:0] stalled_q;

  always_comb begin
    pending = '0;
    in_collection = '0;
    gaining = '0;
    for (int c = 0; c < NumGcVictims; c++) begin
      if (ctx_pass_i[c] || (ctx_busy_i[c] && (upstream_i[c] != '0))) begin
        pending[ctx_part_i[c]] = 1'b1;
      end
      if (ctx_busy_i[c]) begin
        in_collection[ctx_part_i[c]] = 1'b1;
      end
      if (ctx_busy_i[c] && !ctx_no_gain_i[c]) begin
        gaining[ctx_part_i[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_victim_q                 <= '0;
      stalled_q                   <= '0;
      part_status_o.units_pending <= '0;
    end else begin
      part_status_o.units_pending <= pending;
      stalled_q                   <= in_collection & ~gaining;
      for (int p = 0; p < 2; p++) begin
        if (!running_i[p] || (victim_taken_i && (select_part_i == 1'(p)))) begin
          no_victim_q[p] <= 1'b0;
        end else if (select_none_i && (select_part_i == 1'(p)) && !in_collection[p]) begin
          no_victim_q[p] <= 1'b1;
        end
      end
    end
  end

  assign part_status_o.no_victim = no_victim_q;
  assign part_status_o.stalled   = stalled_q;

  `MW_ASSERT(a_no_victim_alone, (no_victim_q & in_collection) == '0)
  `MW_ASSERT(a_stalled_not_idle, (stalled_q & no_victim_q) == '0)
  `MW_ASSERT(a_select_ends_once, !(select_none_i && victim_taken_i))
  `MW_ASSERT(a_pass_busy, (ctx_pass_i & ~ctx_busy_i) == '0)
  `MW_ASSERT_KNOWN(a_status_known, part_status_o)
  `MW_COVER(c_no_victim, |no_victim_q)
  `MW_COVER(c_room_short, (headroom_o[0] == '0) && in_collection[0])
  `MW_COVER(c_last_fit, last_fit_q[0] && (free_count_i[0] == (SbWidth + 1)'(1)))
  `MW_COVER(c_stalled, stalled_q[0])

endmodule
