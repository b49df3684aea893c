// Mount sequencer

module mw_jrnl_mount
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Control
    input  logic start_i,
    input  logic ready_i,
    input  logic tables_ready_i,
    output logic busy_o,
    output logic done_o,
    output logic error_o,
    output logic mapc_invalidate_o,

    // Journal restart at the end of the walk
    output logic                       restart_o,
    output logic [   JrnlSeqWidth-1:0] restart_seq_o,
    output logic [MountEpochWidth-1:0] restart_epoch_o,
    output logic [  WriteSeqWidth-1:0] restart_write_seq_o,
    output logic [        SbWidth-1:0] restart_meta_sb_o,
    output logic [        SbWidth-1:0] restart_tail_sb_o,
    output logic [               23:0] restart_resume_o,
    // Groups of the metadata log in use after the restart
    output logic                       group_valid_o,
    output logic [        SbWidth-1:0] group_end_o,
    output logic [               23:0] group_count_o,
    input  logic [               23:0] round_items_i,
    // Hold after a restart next to the oldest superblock in use until the log has room
    output logic                       hold_o,
    input  logic                       log_room_i,

    // Die reads and DRAM
    output rd_req_t  rd_req_o,
    output logic     rd_valid_o,
    input  logic     rd_ready_i,
    input  rd_done_t rd_done_i,
    input  logic     rd_done_valid_i,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Shared ports of the journal
    output sb_set_t               set_o,
    output logic                  set_valid_o,
    input  logic                  set_ready_i,
    output bbt_wr_t               bbt_wr_o,
    output logic                  bbt_wr_valid_o,
    input  logic                  bbt_ready_i,
    output logic                  mask_req_valid_o,
    output logic    [SbWidth-1:0] mask_req_sb_o,
    input  logic                  mask_req_ready_i,
    input  logic                  mask_rsp_valid_i,
    output logic    [SbWidth-1:0] erase_sb_o,
    output logic                  erase_valid_o,
    input  logic                  erase_ready_i,
    input  logic                  erase_done_i,
    output logic                  wptr_valid_o,
    output logic                  wptr_part_o,
    output logic    [ LbaWidth:0] wptr_o,

    // Replay
    output logic       replay_start_o,
    output mount_ctx_t replay_ctx_o,
    input  logic       replay_end_valid_i,
    input  mount_end_t replay_end_i,
    output logic       replay_live_o,
    input  logic       replay_done_i,
    input  logic       replay_error_i,

    input  dir_req_t dir_req_i,
    input  logic     dir_req_valid_i,
    output logic     dir_req_ready_o,
    output dir_rsp_t dir_rsp_o,
    output logic     dir_rsp_valid_o,

    input  rd_req_t replay_rd_i,
    input  logic    replay_rd_valid_i,
    output logic    replay_rd_ready_o,

    input  axi_ax_t replay_ar_i,
    input  logic    replay_ar_valid_i,
    output logic    replay_ar_ready_o,
    output axi_r_t  replay_r_o,
    output logic    replay_r_valid_o,
    input  logic    replay_r_ready_i,

    input  sb_set_t               replay_set_i,
    input  logic                  replay_set_valid_i,
    output logic                  replay_set_ready_o,
    input  bbt_wr_t               replay_bbt_i,
    input  logic                  replay_bbt_valid_i,
    output logic                  replay_bbt_ready_o,
    input  logic                  replay_mask_req_valid_i,
    input  logic    [SbWidth-1:0] replay_mask_req_sb_i,
    output logic                  replay_mask_req_ready_o,
    output logic                  replay_mask_rsp_valid_o,
    input  logic                  replay_wptr_valid_i,
    input  logic                  replay_wptr_part_i,
    input  logic    [ LbaWidth:0] replay_wptr_i
);

  `include "mw_assert.svh"

  // Torn programs used write sequences that no read returns, at most one per unit
  // of every program slot and the power-fail program, so the restart skips them
  localparam int unsigned WriteSeqGap = 1024;
  // Cycles for the registered configuration figures to settle after a start
  localparam int unsigned CfgSettle = 6;
  localparam int unsigned SettleWidth = $clog2(CfgSettle + 1);

  // Cycles after the restart before the hold is decided, long enough for the
  // groups to reach the log and for two passes of its room check
  localparam int unsigned DecideCycles = 192;
  localparam int unsigned DecideWidth = $clog2(DecideCycles + 1);

  typedef enum logic [3:0] {
    MIdle,
    MWait,
    MClear,
    MScan,
    MJournalClear,
    MList,
    MLoad,
    MErase,
    MSearch,
    MReplay,
    MDecide,
    MHold,
    MLive,
    MFinish
  } mount_step_e;

  mount_step_e step_q;
  logic [DecideWidth-1:0] decide_q;
  mount_cfg_t mcfg_run;
  logic scan_done;
  logic fail_q;

  function automatic logic [SbWidth-1:0] ring_next(input logic [SbWidth-1:0] sb,
                                                   input logic [SbWidth-1:0] first,
                                                   input logic [SbWidth-1:0] last);
    return (sb == last) ? first : sb + 1'b1;
  endfunction

  function automatic logic [SbWidth-1:0] ring_prev(input logic [SbWidth-1:0] sb,
                                                   input logic [SbWidth-1:0] first,
                                                   input logic [SbWidth-1:0] last);
    return (sb == first) ? last : sb - 1'b1;
  endfunction

  function automatic logic [SbWidth:0] ring_ahead(
      input logic [SbWidth-1:0] sb, input logic [SbWidth-1:0] from, input logic [SbWidth:0] len);
    return (sb >= from) ? {1'b0, sb - from} : {1'b0, sb} + len - {1'b0, from};
  endfunction

  // Superblocks from one up to another, that one included and the other not
  function automatic logic [SbWidth-1:0] ring_count(
      input logic [SbWidth-1:0] from, input logic [SbWidth-1:0] to, input logic [SbWidth-1:0] first,
      input logic [SbWidth-1:0] last);
    return (to >= from) ? to - from : (last - from) + (to - first) + 1'b1;
  endfunction

  logic [SbWidth:0] range_len;

  assign range_len = mcfg_run.meta_count;

  // ---------------------------------------------------------------------------
  // Configuration figures
  // ---------------------------------------------------------------------------

  logic [JrnlSeqWidth-1:0] jrnl_span;
  logic jrnl_found;

  mw_jrnl_mount_cfg u_cfg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .take_key_i  ((step_q == MScan) && scan_done),
      .jrnl_found_i(jrnl_found),
      .jrnl_span_i (jrnl_span),
      .mcfg_o      (mcfg_run)
  );

  // ---------------------------------------------------------------------------
  // Directory clear
  // ---------------------------------------------------------------------------

  logic                 zero_start;
  logic                 zero_done;
  logic [AddrWidth-1:0] zero_addr;
  logic [          7:0] zero_len;
  logic                 zero_aw_valid;
  logic                 zero_w_valid;
  logic                 zero_w_last;
  logic                 zero_b_valid;

  mw_jrnl_mount_clear u_clear (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg_i),
      .mcfg_i    (mcfg_run),
      .start_i   (zero_start),
      .journal_i (step_q == MScan),
      .done_o    (zero_done),
      .aw_addr_o (zero_addr),
      .aw_len_o  (zero_len),
      .aw_valid_o(zero_aw_valid),
      .aw_ready_i(axi_rsp_i.aw_ready),
      .w_valid_o (zero_w_valid),
      .w_last_o  (zero_w_last),
      .w_ready_i (axi_rsp_i.w_ready),
      .b_valid_i (zero_b_valid)
  );

  // ---------------------------------------------------------------------------
  // Scan, loads, erase and lookups
  // ---------------------------------------------------------------------------

  logic scan_start;
  logic list_start;
  logic scan_busy;
  rd_req_t scan_rd;
  logic scan_rd_valid;
  axi_req_t scan_axi_req;
  axi_rsp_t scan_axi_rsp;
  logic scan_found;
  logic [WriteSeqWidth-1:0] newest_seq;
  logic [MountEpochWidth-1:0] newest_epoch;
  logic [SbWidth-1:0] newest_sb;
  logic [SbWidth-1:0] oldest_sb;
  logic epoch_alone;
  logic newest_jrnl;
  logic mount_done_valid;

  assign mount_done_valid = rd_done_valid_i && (rd_done_i.src == RdSrcMount) &&
                            !rd_done_i.tag[MountTagReplayBit];

  mw_jrnl_mount_scan u_scan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .mcfg_i         (mcfg_run),
      .start_i        (scan_start),
      .list_start_i   (list_start),
      .busy_o         (scan_busy),
      .done_o         (scan_done),
      .rd_req_o       (scan_rd),
      .rd_valid_o     (scan_rd_valid),
      .rd_ready_i     (rd_ready_i && (step_q == MScan)),
      .rd_done_i      (rd_done_i),
      .rd_done_valid_i(mount_done_valid && (step_q == MScan)),
      .axi_req_o      (scan_axi_req),
      .axi_rsp_i      (scan_axi_rsp),
      .found_o        (scan_found),
      .newest_seq_o   (newest_seq),
      .newest_epoch_o (newest_epoch),
      .newest_sb_o    (newest_sb),
      .oldest_sb_o    (oldest_sb),
      .epoch_alone_o  (epoch_alone),
      .newest_jrnl_o  (newest_jrnl),
      .jrnl_found_o   (jrnl_found),
      .jrnl_span_o    (jrnl_span)
  );

  logic load_start;
  logic load_done;
  logic load_busy;
  logic load_error;
  logic load_stale;
  logic load_zeroed;
  logic load_late;
  logic load_copy_seen;
  logic [SbWidth-1:0] load_copy_sb;
  logic load_item_valid;
  dir_item_t load_item;
  logic [JrnlSeqWidth-1:0] oldest_label;
  rd_req_t load_rd;
  logic load_rd_valid;
  axi_req_t load_axi_req;
  axi_rsp_t load_axi_rsp;
  sb_set_t load_set;
  logic load_set_valid;
  bbt_wr_t load_bbt;
  logic load_bbt_valid;
  logic load_wptr_valid;
  logic load_wptr_part;
  logic [LbaWidth:0] load_wptr;

  mw_jrnl_mount_load u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .mcfg_i         (mcfg_run),
      .start_i        (load_start),
      .busy_o         (load_busy),
      .done_o         (load_done),
      .error_o        (load_error),
      .oldest_label_o (oldest_label),
      .newest_epoch_i (newest_epoch),
      .stale_o        (load_stale),
      .zeroed_o       (load_zeroed),
      .label_late_o   (load_late),
      .oldest_sb_i    (oldest_sb),
      .copy_seen_o    (load_copy_seen),
      .copy_sb_o      (load_copy_sb),
      .item_valid_o   (load_item_valid),
      .item_o         (load_item),
      .rd_req_o       (load_rd),
      .rd_valid_o     (load_rd_valid),
      .rd_ready_i     (rd_ready_i && (step_q == MLoad)),
      .rd_done_i      (rd_done_i),
      .rd_done_valid_i(mount_done_valid && (step_q == MLoad)),
      .axi_req_o      (load_axi_req),
      .axi_rsp_i      (load_axi_rsp),
      .set_o          (load_set),
      .set_valid_o    (load_set_valid),
      .set_ready_i    (set_ready_i && (step_q == MLoad)),
      .bbt_wr_o       (load_bbt),
      .bbt_wr_valid_o (load_bbt_valid),
      .bbt_ready_i    (bbt_ready_i && (step_q == MLoad)),
      .wptr_valid_o   (load_wptr_valid),
      .wptr_part_o    (load_wptr_part),
      .wptr_o         (load_wptr)
  );

  // ---------------------------------------------------------------------------
  // Items each superblock in use waits for
  // ---------------------------------------------------------------------------

  // Table A counts every copy. Table B counts the copies in the newest
  // superblock as missing, for a full log whose newest superblock is erased.
  localparam int unsigned PosWidth = 6;

  logic                jrnl_seen;
  logic                need_a_ready;
  logic                need_b_ready;
  logic [        23:0] need_a_resume;
  logic [        23:0] need_b_resume;
  logic [PosWidth-1:0] need_a_lead;
  logic [PosWidth-1:0] need_b_lead;
  logic                need_a_valid;
  logic                need_b_valid;
  logic [ SbWidth-1:0] need_a_end;
  logic [ SbWidth-1:0] need_b_end;
  logic [        23:0] need_a_count;
  logic [        23:0] need_b_count;
  logic                need_emit;
  logic [PosWidth-1:0] emit_from;
  logic [PosWidth-1:0] emit_last;
  logic [PosWidth-1:0] emit_from_q;
  logic [PosWidth-1:0] emit_last_q;
  logic                log_full;
  logic                reuse;

  logic                scan_end;

  assign scan_end = (step_q == MScan) && scan_done;
  assign jrnl_seen = mount_done_valid && (step_q == MScan) && !rd_done_i.err &&
                     (rd_done_i.oob.kind == OobJournal);

  mw_jrnl_mount_need u_need_a (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mcfg_i        (mcfg_run),
      .round_items_i (round_items_i),
      .scan_start_i  (scan_start),
      .scan_done_i   (scan_end),
      .jrnl_valid_i  (jrnl_seen),
      .jrnl_sb_i     (rd_done_i.ppa.block),
      .jrnl_first_i  (rd_done_i.oob.word),
      .oldest_sb_i   (oldest_sb),
      .newest_sb_i   (newest_sb),
      .newest_epoch_i(newest_epoch),
      .newest_jrnl_i (newest_jrnl),
      .drop_newest_i (1'b0),
      .load_start_i  (load_start),
      .item_valid_i  (load_item_valid && (step_q == MLoad)),
      .item_i        (load_item),
      .load_done_i   (load_done && (step_q == MLoad)),
      .load_error_i  (load_error),
      .ready_o       (need_a_ready),
      .resume_o      (need_a_resume),
      .lead_zero_o   (need_a_lead),
      .emit_i        (need_emit && !reuse),
      .emit_from_i   (emit_from_q),
      .emit_last_i   (emit_last_q),
      .group_valid_o (need_a_valid),
      .group_end_o   (need_a_end),
      .group_count_o (need_a_count)
  );

  mw_jrnl_mount_need u_need_b (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mcfg_i        (mcfg_run),
      .round_items_i (round_items_i),
      .scan_start_i  (scan_start),
      .scan_done_i   (scan_end),
      .jrnl_valid_i  (jrnl_seen),
      .jrnl_sb_i     (rd_done_i.ppa.block),
      .jrnl_first_i  (rd_done_i.oob.word),
      .oldest_sb_i   (oldest_sb),
      .newest_sb_i   (newest_sb),
      .newest_epoch_i(newest_epoch),
      .newest_jrnl_i (newest_jrnl),
      .drop_newest_i (log_full),
      .load_start_i  (load_start),
      .item_valid_i  (load_item_valid && (step_q == MLoad)),
      .item_i        (load_item),
      .load_done_i   (load_done && (step_q == MLoad)),
      .load_error_i  (load_error),
      .ready_o       (need_b_ready),
      .resume_o      (need_b_resume),
      .lead_zero_o   (need_b_lead),
      .emit_i        (need_emit && reuse),
      .emit_from_i   (emit_from_q),
      .emit_last_i   (emit_last_q),
      .group_valid_o (need_b_valid),
      .group_end_o   (need_b_end),
      .group_count_o (need_b_count)
  );

  // Table B leads with the copies of Sn taken as missing, so its lead is not used
  logic unused_need;
  assign unused_need   = ^need_b_lead;

  assign group_valid_o = reuse ? need_b_valid : need_a_valid;
  assign group_end_o   = reuse ? need_b_end : need_a_end;
  assign group_count_o = reuse ? need_b_count : need_a_count;

  // A full log was cut during a hold, which leaves only checkpoint copies of
  // the newest epoch in Sn, or its oldest superblock holds only old units on a
  // member that a program failure retired, which no erase reaches. When no
  // item needs So once every copy counts, the mount erases the superblocks that
  // nothing needs and restarts in the first of them. Otherwise the log never
  // erased So after a hold, and the mount erases Sn and restarts in it, with
  // the items of Sn taken from their older copies. Any other full log fails.
  logic round_whole;
  logic free_front;
  logic stuck_full;
  logic tight;
  logic [SbWidth-1:0] tail_sb;
  logic [SbWidth-1:0] tail_sb_q;
  logic trim;
  logic [SbWidth-1:0] kept_sb;
  logic [SbWidth:0] front_sum;
  logic [SbWidth-1:0] front_sb;

  assign log_full = (ring_next(newest_sb, mcfg_run.meta_first, mcfg_run.meta_last) == oldest_sb);
  assign round_whole = epoch_alone && !load_stale;
  assign reuse = log_full && epoch_alone && (need_a_lead == '0);
  assign free_front = log_full && (need_a_lead != '0);
  assign stuck_full = log_full && !epoch_alone && (need_a_lead == '0);
  assign front_sum = {1'b0, oldest_sb} + (SbWidth + 1)'(need_a_lead);
  assign front_sb = (front_sum > {1'b0, mcfg_run.meta_last}) ? SbWidth'(front_sum - range_len) :
                    SbWidth'(front_sum);

  logic erase_start;
  logic erase_done;
  logic erase_busy;
  logic [SbWidth-1:0] erase_first;
  logic [SbWidth-1:0] erase_count;
  logic [SbWidth-1:0] erase_sb_q;
  logic [SbWidth-1:0] erase_left_q;
  logic [SbWidth-1:0] erase_wait_q;
  logic erase_fire;
  logic erase_paced;

  // Erase from the restart superblock up to the oldest superblock kept, in ring order
  assign erase_first = reuse ? newest_sb : ring_next(
      newest_sb, mcfg_run.meta_first, mcfg_run.meta_last
  );
  assign tail_sb = free_front ? front_sb : (trim ? kept_sb : oldest_sb);
  assign erase_count = ring_count(erase_first, tail_sb, mcfg_run.meta_first, mcfg_run.meta_last);

  // Hold when the log has no room: too few usable superblocks before the
  // oldest in use, no power-fail reserve yet, or a group of the superblocks in
  // use that could not reach its count at the cost of the short state. The
  // log counts them, because a superblock that lost its members lies in the
  // ring but is skipped by the stream.
  assign tight = !log_room_i;

  // Groups from the oldest superblock kept up to the last one in use
  assign emit_from = PosWidth'(ring_ahead(tail_sb, oldest_sb, range_len));
  assign emit_last = PosWidth'(ring_ahead(
      reuse ? ring_prev(
          newest_sb, mcfg_run.meta_first, mcfg_run.meta_last
      ) : newest_sb,
      oldest_sb,
      range_len
  ));

  // Register the tail and the group positions in two stages to cut the ring
  // arithmetic. They hold still from the search on and are read only at the
  // restart, which the settled assertions check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_sb_q   <= '0;
      emit_from_q <= '0;
      emit_last_q <= '0;
    end else begin
      tail_sb_q   <= tail_sb;
      emit_from_q <= PosWidth'(ring_ahead(tail_sb_q, oldest_sb, range_len));
      emit_last_q <= emit_last;
    end
  end

  // Erase a full log one superblock at a time, oldest first. A cut then
  // leaves the erased superblocks right after Sn and the ones in use
  // contiguous, as the log's own reclaims do.
  assign erase_paced = !log_full || (erase_wait_q == erase_left_q);

  assign erase_sb_o = erase_sb_q;
  assign erase_valid_o = (step_q == MErase) && (erase_left_q != '0) && erase_paced;
  assign erase_fire = erase_valid_o && erase_ready_i;
  assign erase_busy = (step_q == MErase);
  assign erase_done = (step_q == MErase) && (erase_left_q == '0) && (erase_wait_q == '0);

  // Send one request per superblock and count the answers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_sb_q   <= '0;
      erase_left_q <= '0;
      erase_wait_q <= '0;
    end else if (erase_start) begin
      erase_sb_q   <= erase_first;
      erase_left_q <= erase_count;
      erase_wait_q <= erase_count;
    end else begin
      if (erase_fire) begin
        erase_sb_q   <= ring_next(erase_sb_q, mcfg_run.meta_first, mcfg_run.meta_last);
        erase_left_q <= erase_left_q - 1'b1;
      end
      if (erase_done_i) begin
        erase_wait_q <= erase_wait_q - 1'b1;
      end
    end
  end

  logic search_start;
  logic search_done;
  logic dir_start_found;
  axi_ax_t dir_ar;
  logic dir_ar_valid;
  logic dir_ar_ready;
  logic dir_r_valid;
  logic dir_r_ready;

  mw_jrnl_mount_dir u_dir (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .mcfg_i         (mcfg_run),
      .search_start_i (search_start),
      .oldest_label_i (oldest_label),
      .search_done_o  (search_done),
      .start_found_o  (dir_start_found),
      .start_ppa_o    (replay_ctx_o.start_ppa),
      .start_seq_o    (replay_ctx_o.start_seq),
      .start_epoch_o  (replay_ctx_o.start_epoch),
      .dir_req_i      (dir_req_i),
      .dir_req_valid_i(dir_req_valid_i && (step_q inside {MReplay, MLive})),
      .dir_req_ready_o(dir_req_ready_o),
      .dir_rsp_o      (dir_rsp_o),
      .dir_rsp_valid_o(dir_rsp_valid_o),
      .ar_o           (dir_ar),
      .ar_valid_o     (dir_ar_valid),
      .ar_ready_i     (dir_ar_ready),
      .r_i            (axi_rsp_i.r),
      .r_valid_i      (dir_r_valid),
      .r_ready_o      (dir_r_ready)
  );

  // Replay nothing when every item comes from the newest epoch and that epoch has
  // no journal unit. Its durable pointer never moved, so every label is the G of
  // its restart. The start unit may lie in a superblock that this mount erased or
  // on a member that a cut tore.
  assign replay_ctx_o.start_found = dir_start_found && !round_whole;
  assign replay_ctx_o.oldest_label = oldest_label;
  assign replay_ctx_o.newest_epoch = newest_epoch;
  assign replay_ctx_o.write_seq = newest_seq + 1'b1;

  // A zeroed segment needs the journal from sequence 0 once any record is below
  // a label, or the replay would leave it zero
  logic search_lost;
  logic search_end;
  logic search_seen_q;

  assign search_lost = (search_done && load_zeroed && load_late && !dir_start_found) ||
                       ((search_done || search_seen_q) && need_a_ready && need_b_ready && stuck_full);

  // The superblocks from So up to the first one that holds a loaded copy or the
  // start unit of the replay hold nothing that this or a later mount reads, as
  // after a log erase that a power-fail warning dropped. The mount erases them
  // too, so that they count as room for the round after the restart.
  logic [SbWidth:0] copy_ahead;
  logic [SbWidth:0] start_ahead;
  logic [SbWidth:0] newest_ahead;

  assign copy_ahead = ring_ahead(load_copy_sb, oldest_sb, range_len);
  assign start_ahead = ring_ahead(replay_ctx_o.start_ppa.block, oldest_sb, range_len);
  assign newest_ahead = ring_ahead(newest_sb, oldest_sb, range_len);
  assign trim = !log_full && !round_whole && !load_zeroed && load_copy_seen && dir_start_found;

  always_comb begin
    kept_sb = newest_sb;
    if ((copy_ahead <= start_ahead) && (copy_ahead < newest_ahead)) begin
      kept_sb = load_copy_sb;
    end else if ((start_ahead < copy_ahead) && (start_ahead < newest_ahead)) begin
      kept_sb = replay_ctx_o.start_ppa.block;
    end
  end

  // ---------------------------------------------------------------------------
  // Step sequencer
  // ---------------------------------------------------------------------------

  logic settled;
  logic [SettleWidth-1:0] settle_q;

  // Count the settling cycles of the configuration figures
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (step_q == MIdle) begin
      settle_q <= '0;
    end else if (settle_q != SettleWidth'(CfgSettle)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q              <= MIdle;
      fail_q              <= 1'b0;
      done_o              <= 1'b0;
      error_o             <= 1'b0;
      mapc_invalidate_o   <= 1'b0;
      replay_start_o      <= 1'b0;
      restart_o           <= 1'b0;
      restart_seq_o       <= '0;
      restart_epoch_o     <= '0;
      restart_write_seq_o <= '0;
      restart_meta_sb_o   <= '0;
      restart_tail_sb_o   <= '0;
      restart_resume_o    <= '0;
    end else begin
      done_o            <= 1'b0;
      mapc_invalidate_o <= 1'b0;
      replay_start_o    <= 1'b0;
      restart_o         <= 1'b0;

      unique case (step_q)
        MIdle: begin
          if (start_i) begin
            if (ready_i) begin
              done_o  <= 1'b1;
              error_o <= 1'b1;
            end else begin
              error_o           <= 1'b0;
              fail_q            <= 1'b0;
              mapc_invalidate_o <= 1'b1;
              step_q            <= MWait;
            end
          end
        end
        MWait: begin
          if (settled && mcfg_run.jrnl_too_long) begin
            fail_q <= 1'b1;
            step_q <= MFinish;
          end else if (settled && tables_ready_i) begin
            step_q <= MClear;
          end
        end
        MClear: begin
          if (zero_done) begin
            step_q <= MScan;
          end
        end
        MScan: begin
          if (scan_done) begin
            if (!scan_found) begin
              fail_q <= 1'b1;
              step_q <= MFinish;
            end else begin
              step_q <= MJournalClear;
            end
          end
        end
        MJournalClear: begin
          if (zero_done) begin
            step_q <= MList;
          end
        end
        MList: begin
          if (scan_done) begin
            step_q <= MLoad;
          end
        end
        MLoad: begin
          if (load_done) begin
            if (load_error) begin
              fail_q <= 1'b1;
              step_q <= MFinish;
            end else begin
              step_q <= MSearch;
            end
          end
        end
        MSearch: begin
          if (search_lost) begin
            fail_q <= 1'b1;
            step_q <= MFinish;
          end else if (search_end) begin
            step_q <= MErase;
          end
        end
        MErase: begin
          if (erase_done) begin
            replay_start_o <= 1'b1;
            step_q         <= MReplay;
          end
        end
        MReplay: begin
          if (replay_done_i) begin
            fail_q <= 1'b1;
            step_q <= MFinish;
          end else if (replay_end_valid_i) begin
            restart_o <= 1'b1;
            restart_seq_o <= replay_end_i.end_seq;
            restart_epoch_o <= newest_epoch + 1'b1;
            restart_write_seq_o <= ((replay_end_i.write_seq > replay_ctx_o.write_seq) ?
                                    replay_end_i.write_seq : replay_ctx_o.write_seq) +
                                   WriteSeqWidth'(WriteSeqGap);
            restart_meta_sb_o <= erase_first;
            restart_tail_sb_o <= tail_sb_q;
            restart_resume_o <= reuse ? need_b_resume : need_a_resume;
            step_q <= MDecide;
          end
        end
        MDecide: begin
          if (decide_q == DecideWidth'(DecideCycles)) begin
            step_q <= tight ? MHold : MLive;
          end
        end
        MHold: begin
          if (log_room_i) begin
            step_q <= MLive;
          end
        end
        MLive: begin
          if (replay_done_i) begin
            fail_q <= replay_error_i;
            step_q <= MFinish;
          end
        end
        default: begin
          done_o  <= 1'b1;
          error_o <= fail_q;
          step_q  <= MIdle;
        end
      endcase
    end
  end

  assign settled = (settle_q == SettleWidth'(CfgSettle));
  assign zero_start = ((step_q == MWait) && settled && tables_ready_i && !mcfg_run.jrnl_too_long) ||
                      ((step_q == MScan) && scan_done && scan_found);
  assign scan_start = (step_q == MClear) && zero_done;
  assign list_start = (step_q == MJournalClear) && zero_done;
  assign load_start = (step_q == MList) && scan_done;
  assign search_start = (step_q == MLoad) && load_done && !load_error;
  assign erase_start = (step_q == MSearch) && search_end;
  assign replay_live_o = (step_q == MLive);
  assign hold_o = (step_q inside {MDecide, MHold});

  // Count the cycles of the decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q <= '0;
    end else if (step_q != MDecide) begin
      decide_q <= '0;
    end else if (decide_q != DecideWidth'(DecideCycles)) begin
      decide_q <= decide_q + 1'b1;
    end
  end

  // Wait in the search for the need tables, which finish a few cycles after the loads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_seen_q <= 1'b0;
    end else if (step_q != MSearch) begin
      search_seen_q <= 1'b0;
    end else if (search_done) begin
      search_seen_q <= 1'b1;
    end
  end

  assign search_end = (search_done || search_seen_q) && !search_lost && need_a_ready && need_b_ready;
  assign need_emit = restart_o;

  assign busy_o = (step_q != MIdle);

  // ---------------------------------------------------------------------------
  // Die reads: scan, loads, then the replay
  // ---------------------------------------------------------------------------

  always_comb begin
    rd_req_o          = scan_rd;
    rd_valid_o        = 1'b0;
    replay_rd_ready_o = 1'b0;
    unique case (step_q)
      MScan: begin
        rd_valid_o = scan_rd_valid;
      end
      MLoad: begin
        rd_req_o   = load_rd;
        rd_valid_o = load_rd_valid;
      end
      MReplay, MLive: begin
        rd_req_o                        = replay_rd_i;
        rd_req_o.src                    = RdSrcMount;
        rd_req_o.tag[MountTagReplayBit] = 1'b1;
        rd_valid_o                      = replay_rd_valid_i;
        replay_rd_ready_o               = rd_ready_i;
      end
      default: begin
        rd_valid_o = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // m_axi: one engine per step, and during the replay its reads beside the lookups
  // ---------------------------------------------------------------------------

  mw_jrnl_mount_axi u_axi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (step_q inside {MClear, MJournalClear}),
      .scan_i           (step_q inside {MScan, MList}),
      .load_i           (step_q == MLoad),
      .search_i         (step_q == MSearch),
      .replay_i         (step_q inside {MReplay, MLive}),
      .zero_addr_i      (zero_addr),
      .zero_len_i       (zero_len),
      .zero_aw_valid_i  (zero_aw_valid),
      .zero_w_valid_i   (zero_w_valid),
      .zero_w_last_i    (zero_w_last),
      .zero_b_valid_o   (zero_b_valid),
      .scan_req_i       (scan_axi_req),
      .scan_rsp_o       (scan_axi_rsp),
      .load_req_i       (load_axi_req),
      .load_rsp_o       (load_axi_rsp),
      .dir_ar_i         (dir_ar),
      .dir_ar_valid_i   (dir_ar_valid),
      .dir_ar_ready_o   (dir_ar_ready),
      .dir_r_valid_o    (dir_r_valid),
      .dir_r_ready_i    (dir_r_ready),
      .replay_ar_i      (replay_ar_i),
      .replay_ar_valid_i(replay_ar_valid_i),
      .replay_ar_ready_o(replay_ar_ready_o),
      .replay_r_o       (replay_r_o),
      .replay_r_valid_o (replay_r_valid_o),
      .replay_r_ready_i (replay_r_ready_i),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Table, bad-block, mask and write-pointer ports
  // ---------------------------------------------------------------------------

  logic replay_owns;

  assign replay_owns = (step_q inside {MReplay, MLive});

  always_comb begin
    set_o                   = load_set;
    set_valid_o             = (step_q == MLoad) && load_set_valid;
    replay_set_ready_o      = replay_owns && set_ready_i;
    bbt_wr_o                = load_bbt;
    bbt_wr_valid_o          = (step_q == MLoad) && load_bbt_valid;
    replay_bbt_ready_o      = replay_owns && bbt_ready_i;
    mask_req_valid_o        = 1'b0;
    mask_req_sb_o           = replay_mask_req_sb_i;
    replay_mask_req_ready_o = replay_owns && mask_req_ready_i;
    replay_mask_rsp_valid_o = replay_owns && mask_rsp_valid_i;
    wptr_valid_o            = (step_q == MLoad) && load_wptr_valid;
    wptr_part_o             = load_wptr_part;
    wptr_o                  = load_wptr;
    if (replay_owns) begin
      set_o            = replay_set_i;
      set_valid_o      = replay_set_valid_i;
      bbt_wr_o         = replay_bbt_i;
      bbt_wr_valid_o   = replay_bbt_valid_i;
      mask_req_valid_o = replay_mask_req_valid_i;
      mask_req_sb_o    = replay_mask_req_sb_i;
      wptr_valid_o     = replay_wptr_valid_i;
      wptr_part_o      = replay_wptr_part_i;
      wptr_o           = replay_wptr_i;
    end
  end


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MW_ASSERT_HANDSHAKE(a_rd_handshake, rd_valid_o, rd_ready_i, rd_req_o)
  `MW_ASSERT_HANDSHAKE(a_set_handshake, set_valid_o, set_ready_i, set_o)
  `MW_ASSERT_HANDSHAKE(a_dir_handshake, dir_req_valid_i, dir_req_ready_o, dir_req_i)
  `MW_ASSERT(a_one_engine, $onehot0({scan_busy, load_busy, erase_busy}))
  `MW_ASSERT(a_erase_answer_expected, !(erase_done_i && (erase_wait_q == '0)))
  `MW_ASSERT(a_replay_end_once, !(replay_end_valid_i && (step_q != MReplay)))
  `MW_ASSERT(a_no_replay_read_early, !(replay_rd_valid_i && !replay_owns))
  `MW_ASSERT(a_start_idle, !(start_i && busy_o))
  `MW_ASSERT(a_tail_settled, !(replay_end_valid_i && (step_q == MReplay) && (tail_sb_q != tail_sb)))
  `MW_ASSERT(a_emit_settled,
             !(need_emit && ((emit_from_q != emit_from) || (emit_last_q != emit_last))))
  `MW_COVER(c_mount_ok, done_o && !error_o)
  `MW_COVER(c_mount_error, done_o && error_o)
  `MW_COVER(c_zeroed_replay, replay_start_o && load_zeroed && replay_ctx_o.start_found)

endmodule
