// GC lost-unit commit

module mw_gc_lost
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the scratch base and partition map ranges are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  gc_lost_t                                    lost_i,
    input  logic                                        lost_valid_i,
    output logic                                        lost_ready_o,
    input  logic     [NumGcVictims-1:0][MaxMembers-1:0] ctx_mask_i,

    // OOB reads of the other members of the row
    output rd_req_t rd_req_o,
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    input  logic    rebuild_valid_i,
    input  logic    rebuild_err_i,
    input  oob_t    rebuild_oob_i,

    // LOST commit by compare-and-swap
    output upd_req_t  upd_req_o,
    output logic      upd_req_valid_o,
    input  logic      upd_req_ready_i,
    // Only the source, the tag's owner and the CAS outcome matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  upd_done_t upd_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      upd_done_valid_i,

    output logic                  done_valid_o,
    output logic [GcBufWidth-1:0] done_buf_o,
    output logic                  committed_o,
    output logic                  stuck_o
);

  `include "mw_assert.svh"

  localparam int unsigned MemberCountWidth = MemberWidth + 1;

  typedef enum logic [2:0] {
    LoIdle,
    LoIssue,
    LoWait,
    LoCommit,
    LoCommitWait,
    LoDone
  } lo_state_e;

  lo_state_e                                         state_q;
  // The victim context is read from the request, not from the held copy
  /* verilator lint_off UNUSEDSIGNAL */
  gc_lost_t                                          unit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      MaxMembers-1:0]                  todo_q;
  logic      [MemberCountWidth-1:0]                  open_q;
  oob_t                                              sum_q;
  logic                                              failed_q;
  logic                                              ok_q;
  logic                                              stuck_q;
  logic      [     MemberWidth-1:0]                  member;
  logic      [     MapIdxWidth-1:0]                  part_base;
  logic      [       MapIdxWidth:0]                  part_end;
  logic      [     MapIdxWidth-1:0]                  rebuilt_idx;
  logic                                              rebuilt_ok;
  logic                                              issue_fire;
  logic                                              gc_done;

  // Register the configuration used on the request and check paths
  logic      [       AddrWidth-1:0]                  buffer_base_q;
  logic      [                 1:0][MapIdxWidth-1:0] range_base_q;
  logic      [                 1:0][  MapIdxWidth:0] range_end_q;
  logic      [                 1:0][  MapIdxWidth:0] range_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_base_q <= '0;
      range_base_q  <= '0;
      range_end_q   <= '0;
      range_count_q <= '0;
    end else begin
      buffer_base_q <= cfg_i.scratch_base + ScratchGcOffset;
      for (int p = 0; p < 2; p++) begin
        range_base_q[p]  <= cfg_i.part[p].map_base;
        range_count_q[p] <= (MapIdxWidth + 1)'(cfg_i.part[p].capacity);
        // The end settles two cycles after an enable, long before GC can run
        range_end_q[p]   <= {1'b0, range_base_q[p]} + range_count_q[p];
      end
    end
  end

  // Lowest member still to read
  always_comb begin
    member = '0;
    for (int m = MaxMembers - 1; m >= 0; m--) begin
      if (todo_q[m]) begin
        member = MemberWidth'(m);
      end
    end
  end

  assign rd_req_o.src = RdSrcGc;
  assign rd_req_o.tag = OpTagWidth'(unit_q.buf_id);
  assign rd_req_o.ppa = '{
          block: unit_q.ppa.block,
          page: unit_q.ppa.page,
          ch: member[5:3],
          die: member[2:1],
          plane: member[0],
          unit: unit_q.ppa.unit
      };
  assign rd_req_o.addr = buffer_base_q + AddrWidth'({unit_q.buf_id, 12'h000});
  assign rd_req_o.oob_only = 1'b1;
  assign rd_req_valid_o = (state_q == LoIssue) && (todo_q != '0);
  assign issue_fire = rd_req_valid_o && rd_req_ready_i;

  // The XOR of every other member's OOB at this unit position, parity included,
  // is the lost unit's OOB apart from the kind
  assign part_base = range_base_q[unit_q.part];
  assign part_end = range_end_q[unit_q.part];
  assign rebuilt_idx = sum_q.word[MapIdxWidth-1:0];
  assign rebuilt_ok = !failed_q && (sum_q.word[31:MapIdxWidth] == '0) &&
                      ({1'b0, rebuilt_idx} >= {1'b0, part_base}) && ({1'b0, rebuilt_idx} < part_end);

  always_comb begin
    upd_req_o          = '0;
    upd_req_o.op       = UpdReloc;
    upd_req_o.tag      = OpTagWidth'(unit_q.buf_id);
    upd_req_o.map_idx  = rebuilt_idx;
    upd_req_o.expected = '{valid: 1'b1, lost: 1'b0, ppa: unit_q.ppa};
    upd_req_o.lost     = 1'b1;
  end
  assign upd_req_valid_o = (state_q == LoCommit);
  assign gc_done = upd_done_valid_i && (upd_done_i.src == UpdSrcWidth'(UpdSrcGc));

  assign lost_ready_o = (state_q == LoIdle);
  assign done_buf_o = unit_q.buf_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LoIdle;
      unit_q       <= '0;
      todo_q       <= '0;
      open_q       <= '0;
      sum_q        <= '0;
      failed_q     <= 1'b0;
      ok_q         <= 1'b0;
      stuck_q      <= 1'b0;
      done_valid_o <= 1'b0;
      committed_o  <= 1'b0;
      stuck_o      <= 1'b0;
    end else begin
      done_valid_o <= 1'b0;
      committed_o <= 1'b0;
      stuck_o <= 1'b0;

      open_q <= open_q + MemberCountWidth'(issue_fire) - MemberCountWidth'(rebuild_valid_i);
      if (rebuild_valid_i) begin
        sum_q <= sum_q ^ rebuild_oob_i;
        if (rebuild_err_i) begin
          failed_q <= 1'b1;
        end
      end

      unique case (state_q)
        LoIdle: begin
          if (lost_valid_i) begin
            state_q  <= LoIssue;
            unit_q   <= lost_i;
            todo_q   <= ctx_mask_i[lost_i.ctx] & ~(MaxMembers'(1) << member_of(lost_i.ppa));
            sum_q    <= '0;
            failed_q <= 1'b0;
            stuck_q  <= 1'b0;
          end
        end
        LoIssue: begin
          if (issue_fire) begin
            todo_q[member] <= 1'b0;
          end
          if ((todo_q == '0) || (issue_fire && ((todo_q & ~(MaxMembers'(1) << member)) == '0))) begin
            state_q <= LoWait;
          end
        end
        LoWait: begin
          if ((open_q == '0) && !rebuild_valid_i) begin
            state_q <= rebuilt_ok ? LoCommit : LoDone;
            ok_q    <= 1'b0;
            stuck_q <= !rebuilt_ok;
          end
        end
        LoCommit: begin
          if (upd_req_ready_i) begin
            state_q <= LoCommitWait;
          end
        end
        LoCommitWait: begin
          if (gc_done) begin
            state_q <= LoDone;
            ok_q    <= upd_done_i.ok;
          end
        end
        default: begin
          state_q      <= LoIdle;
          done_valid_o <= 1'b1;
          committed_o  <= ok_q;
          stuck_o      <= stuck_q;
        end
      endcase
    end
  end

  `MW_ASSERT_HANDSHAKE(a_rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_upd_hs, upd_req_valid_o, upd_req_ready_i, upd_req_o)
  `MW_ASSERT(a_rebuild_expected, rebuild_valid_i |-> (open_q != '0) || issue_fire)
  `MW_ASSERT(a_done_expected, gc_done |-> (state_q == LoCommitWait))
  `MW_ASSERT(a_stuck_not_committed, stuck_o |-> done_valid_o && !committed_o)
  `MW_COVER(c_lost_committed, done_valid_o && committed_o)
  `MW_COVER(c_rebuild_failed, (state_q == LoWait) && (open_q == '0) && !rebuilt_ok)

endmodule
