// Garbage collection

module mw_gc
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic state_ready_i,
    input logic pwr_fail_i,
    // Mount: collect the partition before the block is ready
    input logic [1:0] mount_collect_i,

    input logic [              1:0][SbWidth:0] free_count_i,
    input logic [WriteSeqWidth-1:0]            write_seq_i,

    // Space rules shared with the allocator
    input  gc_room_t        gc_room_i,
    output gc_part_status_t part_status_o,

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
    input  logic                    zero_valid_i,
    input  logic      [SbWidth-1:0] zero_sb_i,
    output logic                    info_req_valid_o,
    output logic      [SbWidth-1:0] info_req_sb_o,
    input  logic                    info_req_ready_i,
    input  logic                    info_rsp_valid_i,
    input  sb_entry_t               info_rsp_i,
    output sb_set_t                 set_o,
    output logic                    set_valid_o,
    input  logic                    set_ready_i,
    output logic                    event_owed_o,

    // Member masks and bad blocks
    output logic                     mask_req_valid_o,
    output logic    [   SbWidth-1:0] mask_req_sb_o,
    input  logic                     mask_req_ready_i,
    input  logic                     mask_rsp_valid_i,
    input  logic    [MaxMembers-1:0] mask_rsp_i,
    output bbt_wr_t                  bbt_wr_o,
    output logic                     bbt_wr_valid_o,
    input  logic                     bbt_ready_i,

    // Map cache client
    output mapc_req_t mapc_req_o,
    output logic      mapc_valid_o,
    input  logic      mapc_ready_i,
    input  mapc_rsp_t mapc_rsp_i,
    input  logic      mapc_rsp_valid_i,

    // Die reads and erases
    output rd_req_t                   rd_req_o,
    output logic                      rd_req_valid_o,
    input  logic                      rd_req_ready_i,
    input  rd_done_t                  rd_done_i,
    input  logic                      rd_done_valid_i,
    input  logic        [NumTags-1:0] rd_busy_i,
    output erase_req_t                erase_o,
    output logic                      erase_valid_o,
    input  logic                      erase_ready_i,
    input  erase_done_t               erase_done_i,
    input  logic                      erase_done_valid_i,

    // Journal
    output jrec_t                    jrec_o,
    output logic                     jrec_valid_o,
    input  logic                     jrec_ready_i,
    input  logic  [JrnlSeqWidth-1:0] jrnl_head_i,
    input  logic  [JrnlSeqWidth-1:0] jrnl_durable_i,

    // LOST commits
    output upd_req_t  upd_req_o,
    output logic      upd_req_valid_o,
    input  logic      upd_req_ready_i,
    input  upd_done_t upd_done_i,
    input  logic      upd_done_valid_i,

    // Relocation through the allocator and pacing
    output gc_unit_t            gc_unit_o,
    output logic                gc_unit_valid_o,
    input  logic                gc_unit_ready_i,
    input  gc_unit_done_t       gc_done_i,
    input  logic                gc_done_valid_i,
    // host_waiting is for the statistics and the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input  pace_evt_t           pace_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [1:0] pace_hold_o,

    output gc_stat_t stat_o
);

  `include "mw_assert.svh"

  localparam int unsigned BackoffWidth = 12;

  typedef enum logic [2:0] {
    CtxFree,
    CtxPass,
    CtxDrain,
    CtxCheck,
    CtxBackoff,
    CtxGate,
    CtxErase
  } ctx_state_e;

  // ---------------------------------------------------------------------------
  // Victim contexts
  // ---------------------------------------------------------------------------

  ctx_state_e [ NumGcVictims-1:0]                      ctx_state_q;
  logic       [ NumGcVictims-1:0][        SbWidth-1:0] ctx_sb_q;
  logic       [ NumGcVictims-1:0]                      ctx_part_q;
  logic       [ NumGcVictims-1:0][ValidCountWidth-1:0] ctx_count_q;
  logic       [ NumGcVictims-1:0][EraseCountWidth-1:0] ctx_erase_q;
  logic       [ NumGcVictims-1:0][     MaxMembers-1:0] ctx_mask_q;
  logic       [ NumGcVictims-1:0]                      ctx_started_q;
  logic       [ NumGcVictims-1:0]                      ctx_stalled_q;
  logic       [ NumGcVictims-1:0]                      ctx_wear_q;
  logic       [ NumGcVictims-1:0]                      ctx_moved_q;
  logic       [ NumGcVictims-1:0]                      ctx_stuck_q;
  logic       [ NumGcVictims-1:0][        NumTags-1:0] ctx_snap_q;
  logic       [ NumGcVictims-1:0][   JrnlSeqWidth-1:0] ctx_head_q;
  logic       [ NumGcVictims-1:0][   BackoffWidth-1:0] ctx_wait_q;
  logic       [ NumGcVictims-1:0][GcBufCountWidth-1:0] outstanding;
  logic       [ NumGcVictims-1:0][GcBufCountWidth-1:0] upstream;
  logic       [ NumGcVictims-1:0]                      unit_handed;
  logic       [ NumGcVictims-1:0]                      unit_moved;
  logic       [ NumGcVictims-1:0]                      unit_stuck;
  logic       [ NumGcVictims-1:0]                      ctx_busy;
  logic       [ NumGcVictims-1:0]                      ctx_pass;
  logic       [ NumGcVictims-1:0]                      ctx_count_read;
  logic       [ NumGcVictims-1:0]                      ctx_no_gain;
  logic       [              1:0]                      wearing;

  logic       [              1:0]                      running;
  logic       [              1:0]                      passing;
  logic       [              1:0]                      collecting;
  logic                                                ctx_free_any;
  logic       [GcVictimWidth-1:0]                      ctx_free_pick;
  logic                                                check_any;
  logic       [GcVictimWidth-1:0]                      check_pick;
  logic                                                pass_any;
  logic       [GcVictimWidth-1:0]                      pass_pick;
  logic                                                erase_any;
  logic       [GcVictimWidth-1:0]                      erase_pick;

  always_comb begin
    passing       = '0;
    collecting    = '0;
    wearing       = '0;
    ctx_busy      = '0;
    ctx_pass      = '0;
    ctx_no_gain   = '0;
    ctx_free_any  = 1'b0;
    ctx_free_pick = '0;
    check_any     = 1'b0;
    check_pick    = '0;
    pass_any      = 1'b0;
    pass_pick     = '0;
    erase_any     = 1'b0;
    erase_pick    = '0;
    for (int c = NumGcVictims - 1; c >= 0; c--) begin
      unique case (ctx_state_q[c])
        CtxFree: begin
          ctx_free_any  = 1'b1;
          ctx_free_pick = GcVictimWidth'(c);
        end
        CtxPass: begin
          passing[ctx_part_q[c]] = 1'b1;
          ctx_pass[c] = 1'b1;
          if (!ctx_started_q[c]) begin
            pass_any  = 1'b1;
            pass_pick = GcVictimWidth'(c);
          end
        end
        CtxCheck: begin
          check_any  = 1'b1;
          check_pick = GcVictimWidth'(c);
        end
        CtxErase: begin
          if (!ctx_started_q[c]) begin
            erase_any  = 1'b1;
            erase_pick = GcVictimWidth'(c);
          end
        end
        default: ;
      endcase
      ctx_busy[c] = (ctx_state_q[c] != CtxFree);

      // A wear nomination is paced by share until its last unit has gone to the allocator
      if (ctx_wear_q[c] && (ctx_pass[c] || (ctx_busy[c] && (upstream[c] != '0)))) begin
        wearing[ctx_part_q[c]] = 1'b1;
      end
      if ((ctx_state_q[c] == CtxPass) || (ctx_state_q[c] == CtxDrain) ||
          (ctx_state_q[c] == CtxCheck) || (ctx_state_q[c] == CtxBackoff)) begin
        if (ctx_stalled_q[c]) begin
          ctx_no_gain[c] = 1'b1;
        end else begin
          collecting[ctx_part_q[c]] = 1'b1;
        end
      end
    end
  end

  // GC of a partition runs while its free count is at or below GC_START, and during a
  // mount while RETIRING superblocks closed by the mount still hold valid units
  for (genvar p = 0; p < 2; p++) begin : g_running
    assign running[p] = cfg_i.enable && cfg_i.part[p].enable &&
                        ((state_ready_i && (free_count_i[p] <= {1'b0, cfg_i.gc_start})) ||
                         mount_collect_i[p]);
  end

  // ---------------------------------------------------------------------------
  // Selection, table and mask sequencer
  // ---------------------------------------------------------------------------

  logic                                             victim_taken;
  logic                                             check_done;
  logic                                             set_aside;
  logic                                             set_aside_done;
  logic                                             select_none;
  logic      [  GcVictimWidth-1:0]                  seq_ctx;
  logic      [        SbWidth-1:0]                  seq_sb;
  logic                                             seq_part;
  logic                                             seq_wear;
  // Only the count, capacity and erase count of the new victim are kept
  /* verilator lint_off UNUSEDSIGNAL */
  sb_entry_t                                        seq_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  sb_set_t                                          seq_set;
  logic                                             seq_set_valid;
  logic                                             seq_set_ready;
  logic      [ValidCountWidth-1:0]                  min_gain;
  logic      [                1:0][GcRoomWidth-1:0] headroom;

  mw_gc_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .pwr_fail_i        (pwr_fail_i),
      .mount_collect_i   (mount_collect_i),
      .free_count_i      (free_count_i),
      .write_seq_i       (write_seq_i),
      .running_i         (running),
      .passing_i         (passing),
      .free_any_i        (ctx_free_any),
      .free_pick_i       (ctx_free_pick),
      .check_any_i       (check_any),
      .check_pick_i      (check_pick),
      .ctx_sb_i          (ctx_sb_q),
      .ctx_part_i        (ctx_part_q),
      .ctx_moved_i       (ctx_moved_q),
      .ctx_stuck_i       (ctx_stuck_q),
      .min_gain_i        (min_gain),
      .headroom_i        (headroom),
      .victim_taken_o    (victim_taken),
      .check_done_o      (check_done),
      .set_aside_o       (set_aside),
      .set_aside_done_o  (set_aside_done),
      .select_none_o     (select_none),
      .ctx_o             (seq_ctx),
      .sb_o              (seq_sb),
      .part_o            (seq_part),
      .wear_o            (seq_wear),
      .entry_o           (seq_entry),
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
      .scan_valid_i      (scan_valid_i),
      .info_req_valid_o  (info_req_valid_o),
      .info_req_sb_o     (info_req_sb_o),
      .info_req_ready_i  (info_req_ready_i),
      .info_rsp_valid_i  (info_rsp_valid_i),
      .info_rsp_i        (info_rsp_i),
      .set_o             (seq_set),
      .set_valid_o       (seq_set_valid),
      .set_ready_i       (seq_set_ready),
      .mask_req_valid_o  (mask_req_valid_o),
      .mask_req_sb_o     (mask_req_sb_o),
      .mask_req_ready_i  (mask_req_ready_i),
      .mask_rsp_valid_i  (mask_rsp_valid_i)
  );

  // ---------------------------------------------------------------------------
  // Copy pipeline and lost units
  // ---------------------------------------------------------------------------

  logic                         pass_ready;
  logic                         pass_done;
  logic     [GcVictimWidth-1:0] pass_done_ctx;
  gc_lost_t                     lost;
  logic                         lost_valid;
  logic                         lost_ready;
  logic                         lost_done;
  logic     [   GcBufWidth-1:0] lost_done_buf;
  logic                         lost_committed;
  logic                         lost_stuck;
  logic                         rebuild_valid;
  logic                         rebuild_err;
  oob_t                         rebuild_oob;
  rd_req_t                      copy_rd;
  logic                         copy_rd_valid;
  logic                         copy_rd_ready;
  rd_req_t                      lost_rd;
  logic                         lost_rd_valid;
  logic                         lost_rd_ready;
  logic                         relocated;
  logic                         cas_failed;

  mw_gc_copy u_copy (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .pass_ctx_i       (pass_pick),
      .pass_sb_i        (ctx_sb_q[pass_pick]),
      .pass_valid_i     (pass_any),
      .pass_ready_o     (pass_ready),
      .pass_done_o      (pass_done),
      .pass_done_ctx_o  (pass_done_ctx),
      .ctx_part_i       (ctx_part_q),
      .outstanding_o    (outstanding),
      .upstream_o       (upstream),
      .unit_handed_o    (unit_handed),
      .unit_moved_o     (unit_moved),
      .unit_stuck_o     (unit_stuck),
      .mapc_req_o       (mapc_req_o),
      .mapc_valid_o     (mapc_valid_o),
      .mapc_ready_i     (mapc_ready_i),
      .mapc_rsp_i       (mapc_rsp_i),
      .mapc_rsp_valid_i (mapc_rsp_valid_i),
      .rd_req_o         (copy_rd),
      .rd_req_valid_o   (copy_rd_valid),
      .rd_req_ready_i   (copy_rd_ready),
      .rd_done_i        (rd_done_i),
      .rd_done_valid_i  (rd_done_valid_i),
      .lost_o           (lost),
      .lost_valid_o     (lost_valid),
      .lost_ready_i     (lost_ready),
      .lost_done_valid_i(lost_done),
      .lost_done_buf_i  (lost_done_buf),
      .lost_done_stuck_i(lost_stuck),
      .rebuild_valid_o  (rebuild_valid),
      .rebuild_err_o    (rebuild_err),
      .rebuild_oob_o    (rebuild_oob),
      .gc_unit_o        (gc_unit_o),
      .gc_unit_valid_o  (gc_unit_valid_o),
      .gc_unit_ready_i  (gc_unit_ready_i),
      .gc_done_i        (gc_done_i),
      .gc_done_valid_i  (gc_done_valid_i),
      .relocated_o      (relocated),
      .cas_failed_o     (cas_failed)
  );

  mw_gc_lost u_lost (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .lost_i          (lost),
      .lost_valid_i    (lost_valid),
      .lost_ready_o    (lost_ready),
      .ctx_mask_i      (ctx_mask_q),
      .rd_req_o        (lost_rd),
      .rd_req_valid_o  (lost_rd_valid),
      .rd_req_ready_i  (lost_rd_ready),
      .rebuild_valid_i (rebuild_valid),
      .rebuild_err_i   (rebuild_err),
      .rebuild_oob_i   (rebuild_oob),
      .upd_req_o       (upd_req_o),
      .upd_req_valid_o (upd_req_valid_o),
      .upd_req_ready_i (upd_req_ready_i),
      .upd_done_i      (upd_done_i),
      .upd_done_valid_i(upd_done_valid_i),
      .done_valid_o    (lost_done),
      .done_buf_o      (lost_done_buf),
      .committed_o     (lost_committed),
      .stuck_o         (lost_stuck)
  );

  // Share the read port
  mw_gc_share #(
      .T(rd_req_t)
  ) u_rd_share (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_i       (lost_rd),
      .first_valid_i (lost_rd_valid),
      .first_ready_o (lost_rd_ready),
      .second_i      (copy_rd),
      .second_valid_i(copy_rd_valid),
      .second_ready_o(copy_rd_ready),
      .req_o         (rd_req_o),
      .valid_o       (rd_req_valid_o),
      .ready_i       (rd_req_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Erase
  // ---------------------------------------------------------------------------

  gc_victim_t                     erase_start;
  logic                           erase_start_ready;
  logic                           erase_done;
  logic       [GcVictimWidth-1:0] erase_done_ctx;
  sb_set_t                        erase_set;
  logic                           erase_set_valid;
  logic                           erase_set_ready;
  logic                           erased;
  logic                           erase_failed;

  assign erase_start.ctx = erase_pick;
  assign erase_start.sb = ctx_sb_q[erase_pick];
  assign erase_start.part = ctx_part_q[erase_pick];
  assign erase_start.erase_count = ctx_erase_q[erase_pick];
  assign erase_start.mask = ctx_mask_q[erase_pick];

  mw_gc_erase u_erase (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .start_i           (erase_start),
      .start_valid_i     (erase_any && erase_start_ready),
      .start_ready_o     (erase_start_ready),
      .done_valid_o      (erase_done),
      .done_ctx_o        (erase_done_ctx),
      .erase_o           (erase_o),
      .erase_valid_o     (erase_valid_o),
      .erase_ready_i     (erase_ready_i),
      .erase_done_i      (erase_done_i),
      .erase_done_valid_i(erase_done_valid_i),
      .bbt_wr_o          (bbt_wr_o),
      .bbt_wr_valid_o    (bbt_wr_valid_o),
      .bbt_ready_i       (bbt_ready_i),
      .jrec_o            (jrec_o),
      .jrec_valid_o      (jrec_valid_o),
      .jrec_ready_i      (jrec_ready_i),
      .set_o             (erase_set),
      .set_valid_o       (erase_set_valid),
      .set_ready_i       (erase_set_ready),
      .event_owed_o      (event_owed_o),
      .erased_o          (erased),
      .erase_failed_o    (erase_failed)
  );

  // Share the set port
  mw_gc_share #(
      .T(sb_set_t)
  ) u_set_share (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_i       (erase_set),
      .first_valid_i (erase_set_valid),
      .first_ready_o (erase_set_ready),
      .second_i      (seq_set),
      .second_valid_i(seq_set_valid),
      .second_ready_o(seq_set_ready),
      .req_o         (set_o),
      .valid_o       (set_valid_o),
      .ready_i       (set_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Context updates
  // ---------------------------------------------------------------------------


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumGcVictims; c++) begin
        ctx_state_q[c] <= CtxFree;
      end
      ctx_sb_q      <= '0;
      ctx_part_q    <= '0;
      ctx_count_q   <= '0;
      ctx_erase_q   <= '0;
      ctx_mask_q    <= '0;
      ctx_started_q <= '0;
      ctx_stalled_q <= '0;
      ctx_wear_q    <= '0;
      ctx_moved_q   <= '0;
      ctx_stuck_q   <= '0;
      ctx_snap_q    <= '0;
      ctx_head_q    <= '0;
      ctx_wait_q    <= '0;
    end else begin
      for (int c = 0; c < NumGcVictims; c++) begin
        logic [GcVictimWidth-1:0] index;
        index = GcVictimWidth'(c);

        // Collect the unit ends of the pass for the set-aside check
        if (unit_moved[c]) begin
          ctx_moved_q[c] <= 1'b1;
        end
        if (unit_stuck[c]) begin
          ctx_stuck_q[c] <= 1'b1;
        end

        unique case (ctx_state_q[c])
          CtxFree: begin
            if (victim_taken && (seq_ctx == index)) begin
              ctx_state_q[c]   <= CtxPass;
              ctx_started_q[c] <= 1'b0;
              ctx_stalled_q[c] <= 1'b0;
              ctx_wear_q[c]    <= seq_wear;
              ctx_moved_q[c]   <= 1'b0;
              ctx_stuck_q[c]   <= 1'b0;
              ctx_sb_q[c]      <= seq_sb;
              ctx_part_q[c]    <= seq_part;
              ctx_count_q[c]   <= seq_entry.count;
              ctx_erase_q[c]   <= seq_entry.erase_count;
              ctx_mask_q[c]    <= mask_rsp_i;
            end
          end
          CtxPass: begin
            if (pass_any && pass_ready && (pass_pick == index)) begin
              ctx_started_q[c] <= 1'b1;
            end
            if (pass_done && (pass_done_ctx == index)) begin
              ctx_state_q[c] <= CtxDrain;
            end
          end
          CtxDrain: begin
            if (outstanding[c] == '0) begin
              ctx_state_q[c] <= CtxCheck;
            end
          end
          CtxCheck: begin
            // Sample the read tags and the journal head once the count is zero
            if (check_done && (seq_ctx == index)) begin
              ctx_erase_q[c] <= info_rsp_i.erase_count;
              ctx_count_q[c] <= info_rsp_i.count;
              if (info_rsp_i.count == '0) begin
                ctx_state_q[c] <= CtxGate;
                ctx_snap_q[c]  <= rd_busy_i;
                ctx_head_q[c]  <= jrnl_head_i;
              end else if (set_aside) begin
                // The sequencer sets the superblock aside, and the slot frees now
                ctx_state_q[c] <= CtxFree;
              end else if (info_rsp_i.count < ctx_count_q[c]) begin
                ctx_state_q[c]   <= CtxPass;
                ctx_started_q[c] <= 1'b0;
                ctx_stalled_q[c] <= 1'b0;
                ctx_moved_q[c]   <= 1'b0;
                ctx_stuck_q[c]   <= 1'b0;
              end else begin
                // Stop pacing the host against a victim that makes no
                // progress, so that its writes can reach NO_SPACE
                ctx_state_q[c]   <= CtxBackoff;
                ctx_stalled_q[c] <= 1'b1;
                ctx_wait_q[c]    <= '1;
              end
            end
          end
          CtxBackoff: begin
            ctx_wait_q[c] <= ctx_wait_q[c] - 1'b1;
            if (zero_valid_i && (zero_sb_i == ctx_sb_q[c])) begin
              ctx_state_q[c] <= CtxCheck;
            end else if (ctx_wait_q[c] == '0) begin
              ctx_state_q[c]   <= CtxPass;
              ctx_started_q[c] <= 1'b0;
              ctx_moved_q[c]   <= 1'b0;
              ctx_stuck_q[c]   <= 1'b0;
            end
          end
          CtxGate: begin
            ctx_snap_q[c] <= ctx_snap_q[c] & rd_busy_i;
            if (((ctx_snap_q[c] & rd_busy_i) == '0) && seq_reached(
                    jrnl_durable_i, ctx_head_q[c]
                )) begin
              ctx_state_q[c]   <= CtxErase;
              ctx_started_q[c] <= 1'b0;
            end
          end
          CtxErase: begin
            if (erase_any && erase_start_ready && (erase_pick == index)) begin
              ctx_started_q[c] <= 1'b1;
            end
            if (erase_done && (erase_done_ctx == index)) begin
              ctx_state_q[c] <= CtxFree;
            end
          end
          default: begin
            ctx_state_q[c] <= CtxFree;
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Space rules
  // ---------------------------------------------------------------------------

  assign ctx_count_read = {NumGcVictims{victim_taken || check_done}} &
                          (NumGcVictims'(1) << seq_ctx);

  mw_gc_room u_room (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .free_count_i    (free_count_i),
      .gc_room_i       (gc_room_i),
      .mount_collect_i (mount_collect_i),
      .running_i       (running),
      .ctx_busy_i      (ctx_busy),
      .ctx_pass_i      (ctx_pass),
      .ctx_part_i      (ctx_part_q),
      .ctx_count_i     (ctx_count_q),
      .ctx_count_read_i(ctx_count_read),
      .upstream_i      (upstream),
      .unit_handed_i   (unit_handed),
      .ctx_no_gain_i   (ctx_no_gain),
      .select_part_i   (seq_part),
      .select_none_i   (select_none),
      .victim_taken_i  (victim_taken),
      .min_gain_o      (min_gain),
      .headroom_o      (headroom),
      .part_status_o   (part_status_o)
  );

  // ---------------------------------------------------------------------------
  // Pacing and statistics
  // ---------------------------------------------------------------------------

  // Partitions with a victim in collection now or from the next cycle
  logic [1:0] collect_soon;

  always_comb begin
    collect_soon = collecting;
    if (victim_taken) begin
      collect_soon[seq_part] = 1'b1;
    end
    if (check_done) begin
      collect_soon[ctx_part_q[seq_ctx]] = 1'b1;
    end
  end

  mw_gc_pace u_pace (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .free_count_i         (free_count_i),
      .running_i            (running),
      .collecting_i         (collecting),
      .collect_soon_i       (collect_soon),
      .wear_i               (wearing),
      .latch_valid_i        (victim_taken && !seq_wear),
      .latch_part_i         (seq_part),
      .latch_valid_count_i  (seq_entry.count),
      .latch_invalid_count_i(seq_entry.capacity - seq_entry.count),
      .latch_capacity_i     (seq_entry.capacity),
      .pace_evt_i           (pace_evt_i),
      .pace_hold_o          (pace_hold_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o <= '0;
    end else begin
      stat_o.victim       <= victim_taken;
      stat_o.relocated    <= relocated;
      stat_o.cas_failed   <= cas_failed;
      stat_o.erased       <= erased;
      stat_o.erase_failed <= erase_failed;
      stat_o.lost         <= lost_done && lost_committed;
      stat_o.set_aside    <= set_aside_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_set_hs, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT(a_erase_needs_empty,
             erase_any && erase_start_ready |-> (outstanding[erase_pick] == '0))
  `MW_ASSERT(a_victim_once, victim_taken |-> (ctx_state_q[seq_ctx] == CtxFree))
  `MW_ASSERT_KNOWN(a_hold_known, pace_hold_o)
  `MW_ASSERT_KNOWN(a_stat_known, stat_o)
  `MW_COVER(c_two_victims, (ctx_state_q[0] != CtxFree) && (ctx_state_q[1] != CtxFree))
  `MW_COVER(c_second_pass, check_done && (info_rsp_i.count != '0))
  `MW_COVER(c_gate_waits_reads, (ctx_state_q[0] == CtxGate) && (ctx_snap_q[0] != '0))

endmodule
