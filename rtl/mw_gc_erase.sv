// GC victim erase

module mw_gc_erase
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the geometry and MIN_MEMBERS are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Victim whose gate has opened
    input  gc_victim_t                     start_i,
    input  logic                           start_valid_i,
    output logic                           start_ready_o,
    output logic                           done_valid_o,
    output logic       [GcVictimWidth-1:0] done_ctx_o,

    // Die erases
    output erase_req_t  erase_o,
    output logic        erase_valid_o,
    input  logic        erase_ready_i,
    input  erase_done_t erase_done_i,
    input  logic        erase_done_valid_i,

    // Bad-block table, journal and superblock state
    output bbt_wr_t bbt_wr_o,
    output logic    bbt_wr_valid_o,
    input  logic    bbt_ready_i,
    output jrec_t   jrec_o,
    output logic    jrec_valid_o,
    input  logic    jrec_ready_i,
    output sb_set_t set_o,
    output logic    set_valid_o,
    input  logic    set_ready_i,
    output logic    event_owed_o,

    output logic erased_o,
    output logic erase_failed_o
);

  `include "mw_assert.svh"

  localparam int unsigned DieCountWidth = DieIdWidth + 1;
  localparam int unsigned MemberCountWidth = MemberWidth + 1;

  typedef enum logic [2:0] {
    ErIdle,
    ErIssue,
    ErWait,
    ErBad,
    ErRecord,
    ErSet
  } er_state_e;

  er_state_e                         state_q;
  // The mask is held in mask_q, which loses the failed members
  /* verilator lint_off UNUSEDSIGNAL */
  gc_victim_t                        victim_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [      MaxMembers-1:0] mask_q;
  logic       [      MaxMembers-1:0] fail_q;
  logic       [      DieIdWidth-1:0] die_q;
  logic       [   DieCountWidth-1:0] open_q;
  logic                              bbt_sent_q;
  logic                              dead_q;
  logic       [MemberCountWidth-1:0] members;
  logic                              falls;
  logic                              last_bad;
  logic       [      MaxMembers-1:0] exist_mask;
  logic       [       MaxPlanes-1:0] die_planes;
  logic                              die_exists;
  logic                              issue_fire;
  logic                              done_fire;
  logic       [     MemberWidth-1:0] bad_member;

  assign exist_mask = geometry_members(cfg_i);

  // Planes of the die under the issue pointer
  assign die_planes = {mask_q[{die_q, 1'b1}], mask_q[{die_q, 1'b0}]};
  assign die_exists = (die_planes != '0);

  assign erase_o.tag = {1'b1, victim_q.ctx, die_q};
  assign erase_o.ch = die_q[DieIdWidth-1:DieWidth];
  assign erase_o.die = die_q[DieWidth-1:0];
  assign erase_o.plane_mask = die_planes;
  assign erase_o.block = victim_q.sb;
  assign erase_valid_o = (state_q == ErIssue) && die_exists;
  assign issue_fire = erase_valid_o && erase_ready_i;
  assign done_fire = erase_done_valid_i;

  // Count the members still in the mask
  always_comb begin
    members = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      members = members + MemberCountWidth'(mask_q[m]);
    end
  end

  // The superblock turns BAD at the SB_BAD record that leaves it short of
  // MIN_MEMBERS, as a replay of the records would find it, and its table write
  // follows that record before any further one
  assign falls    = !dead_q && ((members - 1'b1) < cfg_i.min_members);
  assign last_bad = ((fail_q & ~(MaxMembers'(1) << bad_member)) == '0);

  // Lowest failed member not yet recorded
  always_comb begin
    bad_member = '0;
    for (int m = MaxMembers - 1; m >= 0; m--) begin
      if (fail_q[m]) begin
        bad_member = MemberWidth'(m);
      end
    end
  end

  assign start_ready_o = (state_q == ErIdle);

  assign bbt_wr_o.block = victim_q.sb;
  assign bbt_wr_o.member = bad_member;
  assign bbt_wr_o.bad = 1'b1;
  assign bbt_wr_valid_o = (state_q == ErBad) && !bbt_sent_q;

  // Records: SB_BAD for each failed member, then SB_ERASE with the new count
  always_comb begin
    jrec_o = '0;
    jrec_o.map_idx = MapIdxWidth'({victim_q.part, StreamWidth'(0), victim_q.sb});
    if (state_q == ErBad) begin
      jrec_o.typ = JrSbBad;
      jrec_o.new_loc.valid = 1'b1;
      jrec_o.new_loc.ppa = '{
          block: victim_q.sb,
          page: '0,
          ch: bad_member[5:3],
          die: bad_member[2:1],
          plane: bad_member[0],
          unit: '0
      };
    end else begin
      jrec_o.typ = JrSbErase;
      jrec_o.new_loc.ppa = PpaWidth'(victim_q.erase_count + 1'b1);
    end
  end
  assign jrec_valid_o = ((state_q == ErBad) && bbt_sent_q) || (state_q == ErRecord);

  always_comb begin
    set_o            = '0;
    set_o.sb         = victim_q.sb;
    set_o.part       = victim_q.part;
    set_o.state      = dead_q ? SbBad : SbFree;
    set_o.bump_erase = !dead_q;
  end
  assign set_valid_o  = (state_q == ErSet);

  // Every table write follows its record, so it is owed from the record's handshake on
  assign event_owed_o = (state_q == ErSet);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ErIdle;
      victim_q       <= '0;
      mask_q         <= '0;
      fail_q         <= '0;
      die_q          <= '0;
      open_q         <= '0;
      bbt_sent_q     <= 1'b0;
      dead_q         <= 1'b0;
      done_valid_o   <= 1'b0;
      done_ctx_o     <= '0;
      erased_o       <= 1'b0;
      erase_failed_o <= 1'b0;
    end else begin
      done_valid_o   <= 1'b0;
      erased_o       <= 1'b0;
      erase_failed_o <= 1'b0;

      open_q         <= open_q + DieCountWidth'(issue_fire) - DieCountWidth'(done_fire);
      if (done_fire && (erase_done_i.status == DieEraseFail)) begin
        logic [DieIdWidth-1:0] die_id;
        logic [ MaxPlanes-1:0] planes;
        die_id = erase_done_i.tag[DieIdWidth-1:0];
        planes = (erase_done_i.fail_mask != '0) ? erase_done_i.fail_mask : '1;
        erase_failed_o <= 1'b1;
        for (int p = 0; p < MaxPlanes; p++) begin
          if (planes[p] && mask_q[{die_id, 1'(p)}]) begin
            fail_q[{die_id, 1'(p)}] <= 1'b1;
          end
        end
      end

      unique case (state_q)
        ErIdle: begin
          if (start_valid_i) begin
            state_q  <= ErIssue;
            victim_q <= start_i;
            mask_q   <= start_i.mask & exist_mask;
            fail_q   <= '0;
            die_q    <= '0;
          end
        end
        ErIssue: begin
          if (!die_exists || erase_ready_i) begin
            die_q <= die_q + 1'b1;
            if (die_q == '1) begin
              state_q <= ErWait;
            end
          end
        end
        ErWait: begin
          if ((open_q == '0) && !done_fire) begin
            state_q    <= (fail_q != '0) ? ErBad : ErRecord;
            bbt_sent_q <= 1'b0;
            dead_q     <= 1'b0;
          end
        end
        ErBad: begin
          if (bbt_wr_valid_o && bbt_ready_i) begin
            bbt_sent_q <= 1'b1;
          end
          if (jrec_valid_o && jrec_ready_i) begin
            bbt_sent_q         <= 1'b0;
            fail_q[bad_member] <= 1'b0;
            mask_q[bad_member] <= 1'b0;
            if (falls) begin
              dead_q  <= 1'b1;
              state_q <= ErSet;
            end else if (last_bad && !dead_q) begin
              state_q <= ErRecord;
            end else if (last_bad) begin
              state_q      <= ErIdle;
              done_valid_o <= 1'b1;
              done_ctx_o   <= victim_q.ctx;
            end
          end
        end
        ErRecord: begin
          if (jrec_ready_i) begin
            state_q <= ErSet;
          end
        end
        default: begin
          // Record the members that failed after the one that made it BAD
          if (set_ready_i && (fail_q != '0)) begin
            state_q <= ErBad;
          end else if (set_ready_i) begin
            state_q      <= ErIdle;
            done_valid_o <= 1'b1;
            done_ctx_o   <= victim_q.ctx;
            erased_o     <= !dead_q;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_erase_hs, erase_valid_o, erase_ready_i, erase_o)
  `MW_ASSERT_HANDSHAKE(a_bbt_hs, bbt_wr_valid_o, bbt_ready_i, bbt_wr_o)
  `MW_ASSERT_HANDSHAKE(a_jrec_hs, jrec_valid_o, jrec_ready_i, jrec_o)
  `MW_ASSERT_HANDSHAKE(a_set_hs, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT(a_done_expected, erase_done_valid_i |-> (open_q != '0))
  `MW_ASSERT(
      a_done_own_tag,
      erase_done_valid_i |-> erase_done_i.tag[EraseTagGcBit] && (erase_done_i.tag[DieIdWidth+:GcVictimWidth] == victim_q.ctx))
  `MW_ASSERT(a_start_idle, start_valid_i |-> start_ready_o)
  logic members_lost;

  assign members_lost = (mask_q != (victim_q.mask & exist_mask));

  `MW_ASSERT_PAST(a_set_after_record, $rose(event_owed_o) |-> $past(jrec_valid_o && jrec_ready_i))
  `MW_COVER(c_erase_fail_free, (state_q == ErSet) && set_ready_i && !dead_q && members_lost)
  `MW_COVER(c_erase_fail_bad, (state_q == ErSet) && set_ready_i && dead_q)
  `MW_COVER(c_bad_before_last, (state_q == ErSet) && set_ready_i && dead_q && (fail_q != '0))

endmodule
