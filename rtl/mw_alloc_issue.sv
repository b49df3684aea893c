// Allocator program issue and parity fill

module mw_alloc_issue
  import mw_pkg::*;
#(
    localparam int unsigned KWidth = DieIdWidth,
    localparam int unsigned SlotUnitWidth = ProgSlotWidth + ProgUnitIdxWidth
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic       [AddrWidth-1:0] scratch_base_i,
    input cell_mode_e                 cell_mode_i,

    // Assembled programs in stripe order
    input logic                     push_i,
    input logic [ProgSlotWidth-1:0] push_slot_i,

    // Slot table
    input  logic [ NumProgSlots-1:0][ProgUnitCountWidth-1:0] ndata_i,
    input  logic [ NumProgSlots-1:0]                         parity_i,
    input  logic [ NumProgSlots-1:0]                         discard_i,
    input  logic [ NumProgSlots-1:0][          AccWidth-1:0] acc_i,
    input  logic [ NumProgSlots-1:0][            KWidth-1:0] k_i,
    input  logic [ NumProgSlots-1:0][         MaxPlanes-1:0] planes_i,
    input  logic [ NumProgSlots-1:0][        BlockWidth-1:0] block_i,
    input  logic [ NumProgSlots-1:0][         PageWidth-1:0] page_i,
    output logic                                             nosrc_o,
    output logic [ProgSlotWidth-1:0]                         nosrc_slot_o,
    output logic                                             discard_o,
    output logic [ProgSlotWidth-1:0]                         discard_slot_o,

    // Unit RAM read and parity writes
    output logic                          read_o,
    output logic      [SlotUnitWidth-1:0] read_addr_o,
    input  logic                          read_grant_i,
    // The parity position is the unit index, so the plane of a source is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  die_unit_t                     read_unit_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          fill_write_o,
    output logic      [SlotUnitWidth-1:0] fill_addr_o,
    output die_unit_t                     fill_unit_o,

    // Parity unit
    output par_src_t        par_src_o,
    output logic            par_src_valid_o,
    input  logic            par_src_ready_i,
    output par_close_t      par_close_o,
    output logic            par_close_valid_o,
    input  logic            par_close_ready_i,
    input  par_close_done_t close_done_i,
    input  logic            close_done_valid_i,

    // Die scheduler
    output prog_req_t prog_o,
    output logic      prog_valid_o,
    input  logic      prog_ready_i
);

  `include "mw_assert.svh"

  localparam int unsigned SlotShift = $clog2(UnitsPerPlanePage * UnitBytes);
  localparam int unsigned UnitShift = $clog2(UnitBytes);

  typedef enum logic [1:0] {
    IssueIdle,
    IssueSrc,
    IssueEnd
  } issue_state_e;

  // ---------------------------------------------------------------------------
  // Program queues: assembled programs, then programs ready for the die scheduler
  // ---------------------------------------------------------------------------

  // A slot waits in at most one of the two queues, so both link their slots
  // through one table of next slots
  logic [ NumProgSlots-1:0][ProgSlotWidth-1:0] link_q;
  logic                                        issue_valid_q;
  logic [ProgSlotWidth-1:0]                    issue_head_q;
  logic [ProgSlotWidth-1:0]                    issue_tail_q;
  logic                                        issue_pop;
  logic                                        issue_last;
  logic                                        ready_valid_q;
  logic [ProgSlotWidth-1:0]                    ready_head_q;
  logic [ProgSlotWidth-1:0]                    ready_tail_q;
  logic                                        ready_push;
  logic [ProgSlotWidth-1:0]                    ready_push_slot;
  logic                                        ready_pop;
  logic                                        ready_last;

  assign issue_last = (issue_head_q == issue_tail_q);
  assign ready_last = (ready_head_q == ready_tail_q);

  always_ff @(posedge clk_i) begin
    if (push_i && issue_valid_q) begin
      link_q[issue_tail_q] <= push_slot_i;
    end
    if (ready_push && ready_valid_q) begin
      link_q[ready_tail_q] <= ready_push_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_head_q  <= '0;
      issue_tail_q  <= '0;
      ready_valid_q <= 1'b0;
      ready_head_q  <= '0;
      ready_tail_q  <= '0;
    end else begin
      // Append at the tail, take from the head
      issue_valid_q <= (issue_valid_q && !(issue_pop && issue_last)) || push_i;
      if (push_i) begin
        issue_tail_q <= push_slot_i;
      end
      if (!issue_valid_q || (issue_pop && issue_last)) begin
        issue_head_q <= push_slot_i;
      end else if (issue_pop) begin
        issue_head_q <= link_q[issue_head_q];
      end

      ready_valid_q <= (ready_valid_q && !(ready_pop && ready_last)) || ready_push;
      if (ready_push) begin
        ready_tail_q <= ready_push_slot;
      end
      if (!ready_valid_q || (ready_pop && ready_last)) begin
        ready_head_q <= ready_push_slot;
      end else if (ready_pop) begin
        ready_head_q <= link_q[ready_head_q];
      end
    end
  end

  // Program request register
  prog_req_t                     prog_q;
  logic                          prog_valid_q;
  logic      [ProgSlotWidth-1:0] ready_head;

  assign ready_head = ready_head_q;
  assign ready_pop  = ready_valid_q && (!prog_valid_q || prog_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_valid_q <= 1'b0;
      prog_q       <= '0;
    end else begin
      if (ready_pop) begin
        prog_valid_q <= 1'b1;
        prog_q.slot <= ready_head;
        prog_q.ch <= k_i[ready_head][ChWidth-1:0];
        prog_q.die <= k_i[ready_head][KWidth-1:ChWidth];
        prog_q.plane_mask <= planes_i[ready_head];
        prog_q.block <= block_i[ready_head];
        prog_q.page <= page_i[ready_head];
        prog_q.cell_mode <= cell_mode_i;
        prog_q.count      <= (planes_i[ready_head] == 2'b11) ?
                             ProgUnitCountWidth'(UnitsPerProgram) :
                             ProgUnitCountWidth'(UnitsPerPlanePage);
      end else if (prog_ready_i) begin
        prog_valid_q <= 1'b0;
      end
    end
  end

  assign prog_o = prog_q;
  assign prog_valid_o = prog_valid_q;

  // ---------------------------------------------------------------------------
  // Issue engine: parity sources, row close, program queue
  // ---------------------------------------------------------------------------

  issue_state_e                          issue_state_q;
  logic         [     ProgSlotWidth-1:0] issue_slot_q;
  logic         [ProgUnitCountWidth-1:0] issue_j_q;
  logic                                  issue_inflight_q;
  logic                                  issue_last_q;
  logic                                  issue_ready_push;
  par_src_t                              par_src_q;
  logic                                  par_src_valid_q;
  logic                                  fill_push;
  logic                                  sources_sent;

  assign issue_pop = (issue_state_q == IssueIdle) && issue_valid_q;
  assign read_o = (issue_state_q == IssueSrc) && (issue_j_q != ndata_i[issue_slot_q]) &&
                  !issue_inflight_q && !par_src_valid_q;
  assign read_addr_o = {issue_slot_q, issue_j_q[ProgUnitIdxWidth-1:0]};
  assign sources_sent = (issue_j_q == ndata_i[issue_slot_q]) && !issue_inflight_q &&
                        !par_src_valid_q;
  assign issue_ready_push = (issue_state_q == IssueEnd) && !parity_i[issue_slot_q] && !fill_push;

  assign par_close_valid_o = (issue_state_q == IssueEnd) && parity_i[issue_slot_q];
  assign par_close_o.acc = acc_i[issue_slot_q];
  assign par_close_o.slot = issue_slot_q;
  assign par_src_o = par_src_q;
  assign par_src_valid_o = par_src_valid_q;

  // Programs without sources complete their parity step at once
  assign nosrc_o = (issue_state_q == IssueSrc) && (ndata_i[issue_slot_q] == '0);
  assign nosrc_slot_o = issue_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q    <= IssueIdle;
      issue_slot_q     <= '0;
      issue_j_q        <= '0;
      issue_inflight_q <= 1'b0;
      issue_last_q     <= 1'b0;
      par_src_valid_q  <= 1'b0;
      par_src_q        <= '0;
    end else begin
      issue_inflight_q <= read_o && read_grant_i;
      if (read_o && read_grant_i) begin
        issue_j_q    <= issue_j_q + 1'b1;
        issue_last_q <= (issue_j_q + 1'b1 == ndata_i[issue_slot_q]);
      end
      if (issue_inflight_q) begin
        par_src_valid_q <= 1'b1;
        par_src_q.acc <= acc_i[issue_slot_q];
        par_src_q.slot <= issue_slot_q;
        par_src_q.position <= read_unit_i.unit;
        par_src_q.last <= issue_last_q;
        par_src_q.addr <= read_unit_i.addr;
        par_src_q.oob <= read_unit_i.oob;
        par_src_q.block <= block_i[issue_slot_q];
        par_src_q.page <= page_i[issue_slot_q];
        par_src_q.member <= {
          k_i[issue_slot_q][ChWidth-1:0], k_i[issue_slot_q][KWidth-1:ChWidth], read_unit_i.plane
        };
      end else if (par_src_ready_i) begin
        par_src_valid_q <= 1'b0;
      end

      unique case (issue_state_q)
        IssueIdle: begin
          if (issue_pop) begin
            issue_slot_q  <= issue_head_q;
            issue_j_q     <= '0;
            issue_state_q <= IssueSrc;
          end
        end
        IssueSrc: begin
          if (sources_sent) begin
            issue_state_q <= IssueEnd;
          end
        end
        IssueEnd: begin
          if ((par_close_valid_o && par_close_ready_i) || issue_ready_push) begin
            issue_state_q <= IssueIdle;
          end
        end
        default: issue_state_q <= IssueIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Parity fill: put the row's parity units into the slot
  // ---------------------------------------------------------------------------

  logic                         fill_valid_q;
  logic [    ProgSlotWidth-1:0] fill_slot_q;
  oob_t [UnitsPerPlanePage-1:0] fill_oob_q;
  logic [          UnitWidth:0] fill_u_q;
  logic [        MaxPlanes-1:0] fill_planes;

  assign discard_o = close_done_valid_i && discard_i[close_done_i.slot];
  assign discard_slot_o = close_done_i.slot;
  assign fill_write_o = fill_valid_q && (fill_u_q != (UnitWidth + 1)'(UnitsPerPlanePage));
  assign fill_push = fill_valid_q && (fill_u_q == (UnitWidth + 1)'(UnitsPerPlanePage));
  assign fill_planes = planes_i[fill_slot_q];

  // Parity takes the upper good plane, units 4 to 7 of a two-plane program
  assign fill_addr_o = {fill_slot_q, (fill_planes == 2'b11), fill_u_q[UnitWidth-1:0]};

  always_comb begin
    fill_unit_o = '0;
    fill_unit_o.plane = fill_planes[1];
    fill_unit_o.unit = fill_u_q[UnitWidth-1:0];
    fill_unit_o.addr = scratch_base_i + ScratchParityOffset +
                       (AddrWidth'(fill_slot_q) << SlotShift) +
                       (AddrWidth'(fill_u_q[UnitWidth-1:0]) << UnitShift);
    fill_unit_o.oob = fill_oob_q[fill_u_q[UnitWidth-1:0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_slot_q  <= '0;
      fill_oob_q   <= '0;
      fill_u_q     <= '0;
    end else begin
      if (close_done_valid_i && !discard_o) begin
        fill_valid_q <= 1'b1;
        fill_slot_q  <= close_done_i.slot;
        fill_oob_q   <= close_done_i.oob;
        fill_u_q     <= '0;
      end else if (fill_push) begin
        fill_valid_q <= 1'b0;
      end else if (fill_write_o) begin
        fill_u_q <= fill_u_q + 1'b1;
      end
    end
  end

  assign ready_push = fill_push || issue_ready_push;
  assign ready_push_slot = fill_push ? fill_slot_q : issue_slot_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_prog_hs, prog_valid_o, prog_ready_i, prog_o)
  `MW_ASSERT_HANDSHAKE(a_par_src_hs, par_src_valid_o, par_src_ready_i, par_src_o)
  `MW_ASSERT_HANDSHAKE(a_par_close_hs, par_close_valid_o, par_close_ready_i, par_close_o)
  // Every queued slot is in one queue once
  logic [NumProgSlots-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (issue_pop) begin
        queued_q[issue_head_q] <= 1'b0;
      end
      if (ready_pop) begin
        queued_q[ready_head_q] <= 1'b0;
      end
      if (push_i) begin
        queued_q[push_slot_i] <= 1'b1;
      end
      if (ready_push) begin
        queued_q[ready_push_slot] <= 1'b1;
      end
    end
  end

  `MW_ASSERT(a_issue_once, push_i |-> !queued_q[push_slot_i])
  `MW_ASSERT(a_ready_once, ready_push |-> !queued_q[ready_push_slot])
  `MW_ASSERT(a_push_distinct, !(push_i && ready_push && (push_slot_i == ready_push_slot)))
  `MW_ASSERT(a_fill_single, close_done_valid_i |-> !fill_valid_q)
  `MW_ASSERT(a_close_done_acc,
             close_done_valid_i |-> (close_done_i.acc == acc_i[close_done_i.slot]))
  `MW_ASSERT(a_src_in_row, par_src_valid_o |-> !discard_i[par_src_o.slot])

endmodule
