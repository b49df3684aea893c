// GC victim selection sequencer

module mw_gc_seq
  import mw_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    // Only the partition ranges, policies, table size and wear threshold are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                                cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                pwr_fail_i,
    input logic [              1:0]            mount_collect_i,
    input logic [              1:0][SbWidth:0] free_count_i,
    input logic [WriteSeqWidth-1:0]            write_seq_i,

    // Victim contexts
    input logic [              1:0]              running_i,
    input logic [              1:0]              passing_i,
    input logic                                  free_any_i,
    input logic [GcVictimWidth-1:0]              free_pick_i,
    input logic                                  check_any_i,
    input logic [GcVictimWidth-1:0]              check_pick_i,
    input logic [ NumGcVictims-1:0][SbWidth-1:0] ctx_sb_i,
    input logic [ NumGcVictims-1:0]              ctx_part_i,
    input logic [ NumGcVictims-1:0]              ctx_moved_i,
    input logic [ NumGcVictims-1:0]              ctx_stuck_i,

    // Space rules
    input logic [ValidCountWidth-1:0]                  min_gain_i,
    input logic [                1:0][GcRoomWidth-1:0] headroom_i,

    // Outcome of a selection or a check
    output logic                          victim_taken_o,
    output logic                          check_done_o,
    output logic                          set_aside_o,
    output logic                          set_aside_done_o,
    output logic                          select_none_o,
    output logic      [GcVictimWidth-1:0] ctx_o,
    output logic      [      SbWidth-1:0] sb_o,
    output logic                          part_o,
    output logic                          wear_o,
    output sb_entry_t                     entry_o,

    // Superblock table
    output logic                    victim_req_valid_o,
    output logic                    victim_req_part_o,
    input  logic                    victim_req_ready_i,
    input  logic                    victim_rsp_valid_i,
    input  logic      [SbWidth-1:0] victim_rsp_sb_i,
    input  logic                    victim_rsp_empty_i,
    output logic                    scan_req_valid_o,
    output logic      [SbWidth-1:0] scan_req_start_o,
    input  logic                    scan_req_ready_i,
    input  sb_scan_t                scan_i,
    input  logic                    scan_valid_i,
    output logic                    info_req_valid_o,
    output logic      [SbWidth-1:0] info_req_sb_o,
    input  logic                    info_req_ready_i,
    input  logic                    info_rsp_valid_i,
    input  sb_entry_t               info_rsp_i,
    output sb_set_t                 set_o,
    output logic                    set_valid_o,
    input  logic                    set_ready_i,

    // Member mask of the new victim
    output logic               mask_req_valid_o,
    output logic [SbWidth-1:0] mask_req_sb_o,
    input  logic               mask_req_ready_i,
    input  logic               mask_rsp_valid_i
);

  `include "mw_assert.svh"

  localparam int unsigned RetryDelayWidth = 10;

  typedef enum logic [2:0] {
    SqIdle,
    SqSelect,
    SqInfo,
    SqInfoWait,
    SqSet,
    SqMask,
    SqMaskWait
  } seq_state_e;


  seq_state_e                                          seq_state_q;
  logic                                                seq_check_q;
  logic       [GcVictimWidth-1:0]                      seq_ctx_q;
  logic       [      SbWidth-1:0]                      seq_sb_q;
  logic                                                seq_part_q;
  sb_entry_t                                           seq_entry_q;
  logic                                                seq_rr_q;
  logic       [              1:0]                      want;
  logic       [              1:0][RetryDelayWidth-1:0] retry_q;
  logic                                                want_part;
  logic                                                sel_ready;
  logic                                                sel_done;
  logic                                                sel_found;
  logic                                                sel_policy;
  logic                                                seq_policy_q;
  logic                                                seq_wear_q;
  logic                                                seq_aside_q;
  logic       [              1:0]                      wear_last_q;
  logic                                                sel_wear;
  logic       [ValidCountWidth:0]                      info_gain;
  logic                                                gain_ok;
  logic                                                fits;
  logic                                                set_aside;
  logic                                                select_none;
  logic       [      SbWidth-1:0]                      sel_sb;
  logic                                                eligible;
  logic                                                victim_taken;

  for (genvar p = 0; p < 2; p++) begin : g_want
    assign want[p] = running_i[p] && !pwr_fail_i && !passing_i[p] && (retry_q[p] == '0);
  end

  assign want_part = (want == 2'b11) ? seq_rr_q : want[1];
  assign info_req_valid_o = (seq_state_q == SqInfo);
  assign info_req_sb_o = seq_sb_q;
  assign mask_req_valid_o = (seq_state_q == SqMask);
  assign mask_req_sb_o = seq_sb_q;
  // A mount collects RETIRING superblocks. The close of the open superblocks can leave no
  // free superblock for the GC stream, and then a CLOSED one with a count of zero (a victim
  // whose erase was cut) is taken too, because its erase frees one without a copy. The
  // mount takes a RETIRING superblock whatever the room, so its copies wait for that erase.
  assign info_gain = {1'b0, info_rsp_i.capacity} - {1'b0, info_rsp_i.count};
  assign gain_ok = !info_gain[ValidCountWidth] && (info_gain[ValidCountWidth-1:0] >= min_gain_i);
  assign fits = (info_rsp_i.count == '0) || (GcRoomWidth'(info_rsp_i.count) <= headroom_i[seq_part_q]) ||
                (mount_collect_i[seq_part_q] && (info_rsp_i.state == SbRetiring));
  assign eligible = (((info_rsp_i.state == SbClosed) &&
                      (!mount_collect_i[seq_part_q] ||
                       ((info_rsp_i.count == '0) && (free_count_i[seq_part_q] == '0)))) ||
                     (info_rsp_i.state == SbRetiring) ||
                     ((info_rsp_i.state == SbSetAside) && (info_rsp_i.count == '0))) &&
                    (info_rsp_i.part == seq_part_q) && (!seq_policy_q || gain_ok) && fits;

  // Set a victim aside when its last pass read only units whose OOB cannot be rebuilt
  assign set_aside = (info_rsp_i.count != '0) && ctx_stuck_i[seq_ctx_q] && !ctx_moved_i[seq_ctx_q];
  assign select_none = ((seq_state_q == SqSelect) && sel_done && !sel_found) ||
                       ((seq_state_q == SqInfoWait) && info_rsp_valid_i && !seq_check_q && !eligible);

  always_comb begin
    set_o           = '0;
    set_o.sb        = seq_sb_q;
    set_o.state     = seq_aside_q ? SbSetAside : SbVictim;
    set_o.part      = seq_part_q;
    set_o.owner     = seq_entry_q.owner;
    set_o.capacity  = seq_entry_q.capacity;
    set_o.close_seq = seq_entry_q.close_seq;
  end
  assign set_valid_o  = (seq_state_q == SqSet);
  assign victim_taken = (seq_state_q == SqMaskWait) && mask_rsp_valid_i;

  logic sel_started_q;

  mw_gc_select u_select (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .write_seq_i       (write_seq_i),
      .min_gain_i        (min_gain_i),
      .req_valid_i       ((seq_state_q == SqSelect) && !sel_started_q),
      .req_part_i        (seq_part_q),
      .req_alternate_i   (wear_last_q[seq_part_q]),
      .req_ready_o       (sel_ready),
      .done_valid_o      (sel_done),
      .done_found_o      (sel_found),
      .done_policy_o     (sel_policy),
      .done_wear_o       (sel_wear),
      .done_sb_o         (sel_sb),
      .victim_req_valid_o(victim_req_valid_o),
      .victim_req_part_o (victim_req_part_o),
      .victim_req_ready_i(victim_req_ready_i),
      .victim_rsp_valid_i(victim_rsp_valid_i),
      .victim_rsp_sb_i   (victim_rsp_sb_i),
      .victim_rsp_empty_i(victim_rsp_empty_i),
      .scan_req_valid_o  (scan_req_valid_o),
      .scan_req_start_o  (scan_req_start_o),
      .scan_req_ready_i  (scan_req_ready_i),
      .scan_i            (scan_i),
      .scan_valid_i      (scan_valid_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_state_q   <= SqIdle;
      seq_check_q   <= 1'b0;
      seq_ctx_q     <= '0;
      seq_sb_q      <= '0;
      seq_part_q    <= 1'b0;
      seq_entry_q   <= '0;
      seq_policy_q  <= 1'b0;
      seq_wear_q    <= 1'b0;
      seq_aside_q   <= 1'b0;
      wear_last_q   <= '0;
      seq_rr_q      <= 1'b0;
      retry_q       <= '0;
      sel_started_q <= 1'b0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (retry_q[p] != '0) begin
          retry_q[p] <= retry_q[p] - 1'b1;
        end
      end

      unique case (seq_state_q)
        SqIdle: begin
          if (check_any_i) begin
            seq_state_q  <= SqInfo;
            seq_check_q  <= 1'b1;
            seq_policy_q <= 1'b0;
            seq_wear_q   <= 1'b0;
            seq_aside_q  <= 1'b0;
            seq_ctx_q   <= check_pick_i;
            seq_sb_q    <= ctx_sb_i[check_pick_i];
            seq_part_q  <= ctx_part_i[check_pick_i];
          end else if ((want != '0) && free_any_i) begin
            seq_state_q   <= SqSelect;
            seq_check_q   <= 1'b0;
            seq_ctx_q     <= free_pick_i;
            seq_part_q    <= want_part;
            seq_rr_q      <= !want_part;
            seq_aside_q   <= 1'b0;
            sel_started_q <= 1'b0;
          end
        end
        SqSelect: begin
          if (sel_ready) begin
            sel_started_q <= 1'b1;
          end
          if (sel_done) begin
            if (sel_found) begin
              seq_state_q  <= SqInfo;
              seq_sb_q     <= sel_sb;
              seq_policy_q <= sel_policy;
              seq_wear_q   <= sel_wear;
            end else begin
              seq_state_q         <= SqIdle;
              retry_q[seq_part_q] <= '1;
            end
          end
        end
        SqInfo: begin
          if (info_req_ready_i) begin
            seq_state_q <= SqInfoWait;
          end
        end
        SqInfoWait: begin
          if (info_rsp_valid_i) begin
            seq_entry_q <= info_rsp_i;
            if (seq_check_q) begin
              seq_state_q <= set_aside ? SqSet : SqIdle;
              seq_aside_q <= set_aside;
            end else if (eligible) begin
              seq_state_q <= SqSet;
            end else begin
              seq_state_q         <= SqIdle;
              retry_q[seq_part_q] <= '1;
            end
          end
        end
        SqSet: begin
          if (set_ready_i) begin
            seq_state_q <= seq_aside_q ? SqIdle : SqMask;
          end
        end
        SqMask: begin
          if (mask_req_ready_i) begin
            seq_state_q <= SqMaskWait;
          end
        end
        default: begin
          if (mask_rsp_valid_i) begin
            seq_state_q <= SqIdle;
          end
        end
      endcase

      // Alternate wear nominations with policy victims
      if (victim_taken) begin
        if (seq_wear_q) begin
          wear_last_q[seq_part_q] <= 1'b1;
        end else if (seq_policy_q) begin
          wear_last_q[seq_part_q] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------

  assign victim_taken_o   = victim_taken;
  assign check_done_o     = (seq_state_q == SqInfoWait) && seq_check_q && info_rsp_valid_i;
  assign set_aside_o      = set_aside;
  assign set_aside_done_o = set_valid_o && set_ready_i && seq_aside_q;
  assign select_none_o    = select_none;
  assign ctx_o            = seq_ctx_q;
  assign sb_o             = seq_sb_q;
  assign part_o           = seq_part_q;
  assign wear_o           = seq_wear_q;
  assign entry_o          = seq_entry_q;

  `MW_ASSERT_HANDSHAKE(a_set_hs, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT_HANDSHAKE(a_info_hs, info_req_valid_o, info_req_ready_i, info_req_sb_o)
  `MW_ASSERT_HANDSHAKE(a_mask_hs, mask_req_valid_o, mask_req_ready_i, mask_req_sb_o)
  `MW_ASSERT(a_info_rsp_expected, info_rsp_valid_i |-> (seq_state_q == SqInfoWait))
  `MW_ASSERT(a_mask_rsp_expected, mask_rsp_valid_i |-> (seq_state_q == SqMaskWait))
  `MW_ASSERT(a_aside_after_check, (seq_state_q == SqSet) && seq_aside_q |-> seq_check_q)
  `MW_COVER(c_fit_waits, (seq_state_q == SqInfoWait) && info_rsp_valid_i && !seq_check_q && !fits)
  `MW_COVER(c_set_aside, set_aside_done_o)

endmodule
