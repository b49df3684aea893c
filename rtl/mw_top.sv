// Mealworm-FTL top level

module mw_top
  import mw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Registers
    input  axil_req_t s_axil_req_i,
    output axil_rsp_t s_axil_rsp_o,

    // DRAM, 128-bit
    output axi_req_t m_axi_req_o,
    input  axi_rsp_t m_axi_rsp_i,

    // DRAM, 256-bit parity master
    output par_req_t m_axi_par_req_o,
    input  par_rsp_t m_axi_par_rsp_i,

    // Die-operation ports, one per channel
    output die_req_t   [MaxChannels-1:0] die_req_o,
    output logic       [MaxChannels-1:0] die_req_valid_o,
    input  logic       [MaxChannels-1:0] die_req_ready_i,
    output die_unit_t  [MaxChannels-1:0] die_unit_o,
    output logic       [MaxChannels-1:0] die_unit_valid_o,
    input  logic       [MaxChannels-1:0] die_unit_ready_i,
    input  die_rsp_t   [MaxChannels-1:0] die_rsp_i,
    input  logic       [MaxChannels-1:0] die_rsp_valid_i,
    output logic       [MaxChannels-1:0] die_rsp_ready_o,
    input  die_runit_t [MaxChannels-1:0] die_runit_i,
    input  logic       [MaxChannels-1:0] die_runit_valid_i,
    output logic       [MaxChannels-1:0] die_runit_ready_o,

    // Power and interrupt
    input  logic pwr_fail_i,
    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Shared nets
  // ---------------------------------------------------------------------------

  cfg_t                                                 cfg;
  doorbell_t                                            doorbell;
  logic                                                 pwr_fail;

  logic                                                 format_start;
  logic                                                 mount_start;
  logic                                                 format_done;
  logic                                                 mount_done;
  logic                                                 mount_error;
  logic                                                 state_ready;

  logic            [  RingIdxWidth-1:0]                 sq_head;
  logic            [  RingIdxWidth-1:0]                 cq_tail;
  logic                                                 cq_event;
  logic            [               1:0][    LbaWidth:0] part_wptr;
  logic            [               1:0][     SbWidth:0] free_count;
  logic            [        NumIrq-1:0]                 irq_event;
  stat_evt_t                                            stat_evt;
  mapc_stat_t                                           mapc_stat;

  // m_axi clients
  axi_req_t        [ NumAxiClients-1:0]                 axi_client_req;
  axi_rsp_t        [ NumAxiClients-1:0]                 axi_client_rsp;
  axi_req_t                                             axi_mux_req;
  axi_rsp_t                                             axi_mux_rsp;

  // map cache clients
  mapc_req_t       [NumMapcClients-1:0]                 mapc_req;
  logic            [NumMapcClients-1:0]                 mapc_req_valid;
  logic            [NumMapcClients-1:0]                 mapc_req_ready;
  mapc_rsp_t       [NumMapcClients-1:0]                 mapc_rsp;
  logic            [NumMapcClients-1:0]                 mapc_rsp_valid;
  logic                                                 mapc_invalidate;

  // host reads
  rd_req_t                                              host_rd;
  logic                                                 host_rd_valid;
  logic                                                 host_rd_ready;
  rd_done_t                                             rd_done;
  logic                                                 rd_done_valid;

  // host writes
  wr_unit_t                                             wr_unit;
  logic                                                 wr_unit_valid;
  logic                                                 wr_unit_ready;
  unit_done_t                                           alloc_done;
  logic                                                 alloc_done_valid;

  // map updates
  upd_req_t        [ NumUpdSources-1:0]                 upd_req;
  logic            [ NumUpdSources-1:0]                 upd_req_valid;
  logic            [ NumUpdSources-1:0]                 upd_req_ready;
  upd_done_t                                            upd_done;
  logic                                                 upd_done_valid;
  logic                                                 upd_stop;

  // valid counts
  cnt_upd_t                                             cnt_upd;
  logic                                                 cnt_upd_valid;
  logic                                                 cnt_upd_ready;

  // superblock state changes
  sb_set_t         [ NumSetSources-1:0]                 sb_set;
  logic            [ NumSetSources-1:0]                 sb_set_valid;
  logic            [ NumSetSources-1:0]                 sb_set_ready;

  logic                                                 free_req_valid;
  logic                                                 free_req_part;
  logic                                                 free_req_ready;
  logic                                                 free_rsp_valid;
  logic            [       SbWidth-1:0]                 free_rsp_sb;
  logic                                                 free_rsp_empty;

  logic                                                 victim_req_valid;
  logic                                                 victim_req_part;
  logic                                                 scan_req_valid;
  logic            [       SbWidth-1:0]                 scan_req_start;

  logic                                                 victim_req_ready;
  logic                                                 victim_rsp_valid;
  logic            [       SbWidth-1:0]                 victim_rsp_sb;
  logic                                                 victim_rsp_empty;
  logic                                                 scan_req_ready;
  sb_scan_t                                             scan;
  logic                                                 scan_valid;
  logic                                                 zero_valid;
  logic            [       SbWidth-1:0]                 zero_sb;
  logic            [ WriteSeqWidth-1:0]                 write_seq;

  logic                                                 info_req_valid;
  logic            [       SbWidth-1:0]                 info_req_sb;
  logic                                                 info_rsp_valid;
  sb_entry_t                                            info_rsp;
  logic                                                 csr_info_req_valid;
  logic            [       SbWidth-1:0]                 csr_info_req_sb;
  logic                                                 csr_info_rsp_valid;
  logic                                                 gc_info_req_valid;
  logic            [       SbWidth-1:0]                 gc_info_req_sb;
  logic                                                 gc_info_req_ready;
  logic                                                 gc_info_rsp_valid;

  // garbage collection
  rd_req_t                                              gc_rd;
  logic                                                 gc_rd_valid;
  logic                                                 gc_rd_ready;
  logic            [       NumTags-1:0]                 rd_busy;
  erase_req_t                                           gc_erase;
  logic                                                 gc_erase_valid;
  logic                                                 gc_erase_ready;
  erase_done_t                                          gc_erase_done;
  logic                                                 gc_erase_done_valid;
  bbt_wr_t                                              gc_bbt_wr;
  logic                                                 gc_bbt_wr_valid;
  logic                                                 gc_bbt_ready;
  gc_unit_t                                             gc_unit;
  logic                                                 gc_unit_valid;
  logic                                                 gc_unit_ready;
  gc_unit_done_t                                        gc_done;
  logic                                                 gc_done_valid;
  pace_evt_t                                            pace_evt;
  logic            [               1:0]                 pace_hold;
  // GC erases are counted at the die scheduler's erase port, not from gc_stat
  /* verilator lint_off UNUSEDSIGNAL */
  gc_stat_t                                             gc_stat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 jrnl_info_req_valid;
  logic            [       SbWidth-1:0]                 jrnl_info_req_sb;
  logic                                                 jrnl_info_req_ready;
  logic                                                 jrnl_info_rsp_valid;
  logic                                                 upd_hold;
  logic                                                 upd_idle;
  logic            [NumJrnlSources-1:0]                 event_owed;
  logic                                                 gc_event_owed;
  logic                                                 alloc_event_owed;
  logic                                                 replay_event_owed;
  logic                                                 meta_block_valid;
  logic            [       SbWidth-1:0]                 meta_block;
  logic                                                 meta_pad_hold;

  // member masks
  logic            [  NumMaskPorts-1:0]                 mask_req_valid;
  logic            [  NumMaskPorts-1:0][   SbWidth-1:0] mask_req_sb;
  logic            [  NumMaskPorts-1:0]                 mask_req_ready;
  logic            [  NumMaskPorts-1:0]                 mask_rsp_valid;
  logic            [  NumMaskPorts-1:0][MaxMembers-1:0] mask_rsp;
  bbt_wr_t                                              bbt_wr;
  logic                                                 retire_valid;
  logic                                                 retire_ready;
  logic            [    BlockWidth-1:0]                 retire_block;
  logic            [    MaxMembers-1:0]                 retire_members;
  logic                                                 bbt_wr_valid;
  logic                                                 bbt_ready;
  bbt_wr_t                                              csr_bbt_wr;
  logic                                                 csr_bbt_wr_valid;
  logic                                                 csr_bbt_ready;
  bbt_wr_t                                              jrnl_bbt_wr;
  logic                                                 jrnl_bbt_wr_valid;


  // programs and erases
  prog_req_t                                            prog;
  logic                                                 prog_valid;
  logic                                                 prog_ready;
  prog_done_t                                           prog_done;
  logic                                                 prog_done_valid;
  slot_rd_t                                             slot_rd;
  logic                                                 slot_rd_valid;
  die_unit_t                                            slot_rd_data;

  erase_req_t                                           erase_req;
  logic                                                 erase_valid;
  logic                                                 erase_ready;
  erase_done_t                                          erase_done;
  logic                                                 erase_done_valid;
  erase_req_t                                           meta_erase;
  logic                                                 meta_erase_valid;
  logic                                                 meta_erase_ready;
  erase_done_t                                          meta_erase_done;
  logic                                                 meta_erase_done_valid;

  // parity
  par_src_t                                             par_src;
  logic                                                 par_src_valid;
  logic                                                 par_src_ready;
  logic                                                 par_src_done_valid;
  logic            [ ProgSlotWidth-1:0]                 par_src_done_slot;
  par_close_t                                           par_close;
  logic                                                 par_close_valid;
  logic                                                 par_close_ready;
  par_close_done_t                                      par_close_done;
  rd_req_t                                              rebuild_rd;
  logic                                                 rebuild_rd_valid;
  logic                                                 rebuild_rd_ready;
  logic                                                 rebuild_member_valid;
  logic                                                 rebuild_fail_valid;
  logic                                                 rebuild_fail_ready;
  rd_done_t                                             rebuilt;
  logic                                                 rebuilt_valid;
  logic                                                 par_close_done_valid;

  // mount
  rd_req_t                                              mount_rd;
  logic                                                 mount_rd_valid;
  logic                                                 mount_rd_ready;
  logic                                                 wptr_raise;
  logic                                                 wptr_raise_part;
  logic            [        LbaWidth:0]                 wptr_raise_value;
  logic                                                 seq_load_valid;
  logic            [ WriteSeqWidth-1:0]                 seq_load;
  logic                                                 meta_restart_valid;
  logic            [       SbWidth-1:0]                 meta_restart_sb;
  logic                                                 replay_start;
  mount_ctx_t                                           replay_ctx;
  logic                                                 replay_end_valid;
  mount_end_t                                           replay_end;
  logic                                                 replay_live;
  logic                                                 replay_done;
  logic                                                 replay_error;
  dir_req_t                                             dir_req;
  logic                                                 dir_req_valid;
  logic                                                 dir_req_ready;
  dir_rsp_t                                             dir_rsp;
  logic                                                 dir_rsp_valid;
  rd_req_t                                              replay_rd;
  logic                                                 replay_rd_valid;
  logic                                                 replay_rd_ready;
  axi_ax_t                                              replay_ar;
  logic                                                 replay_ar_valid;
  logic                                                 replay_ar_ready;
  axi_r_t                                               replay_r;
  logic                                                 replay_r_valid;
  logic                                                 replay_r_ready;
  sb_set_t                                              replay_set;
  logic                                                 replay_set_valid;
  logic                                                 replay_set_ready;
  bbt_wr_t                                              replay_bbt;
  logic                                                 replay_bbt_valid;
  logic                                                 replay_bbt_ready;
  logic                                                 replay_mask_req_valid;
  logic            [       SbWidth-1:0]                 replay_mask_req_sb;
  logic                                                 replay_mask_req_ready;
  logic                                                 replay_mask_rsp_valid;
  logic                                                 replay_wptr_valid;
  logic                                                 replay_scan_req_valid;
  logic            [       SbWidth-1:0]                 replay_scan_req_start;
  logic                                                 replay_scan_req_ready;
  logic                                                 replay_scan_valid;
  logic                                                 gc_scan_req_valid;
  logic            [       SbWidth-1:0]                 gc_scan_req_start;
  logic                                                 gc_scan_req_ready;
  logic                                                 gc_scan_valid;
  logic                                                 scan_to_replay_q;
  jrec_t                                                replay_jrec;
  logic                                                 replay_jrec_valid;
  logic                                                 replay_jrec_ready;
  jrec_t                                                alloc_jrec;
  logic                                                 alloc_jrec_valid;
  logic                                                 alloc_jrec_ready;
  logic            [               1:0]                 replay_collect;
  logic            [               1:0][     SbWidth:0] usable_count;
  logic                                                 replay_wptr_part;
  logic            [        LbaWidth:0]                 replay_wptr;

  // journal
  jrec_t           [NumJrnlSources-1:0]                 jrec;
  logic            [NumJrnlSources-1:0]                 jrec_valid;
  logic            [NumJrnlSources-1:0]                 jrec_ready;
  logic            [  JrnlSeqWidth-1:0]                 jrnl_head;
  logic            [  JrnlSeqWidth-1:0]                 jrnl_durable;
  logic                                                 flush_req;
  meta_wr_t                                             jrnl_meta_wr;
  logic                                                 jrnl_meta_wr_valid;
  logic                                                 jrnl_meta_wr_ready;
  meta_wr_t                                             meta_wr;
  logic                                                 meta_wr_valid;
  logic                                                 meta_wr_ready;
  meta_done_t                                           meta_done;
  logic                                                 meta_done_valid;

  // GC space rules
  gc_part_status_t                                      gc_status;
  gc_room_t                                             gc_room;

  // ---------------------------------------------------------------------------
  // Power-fail synchronizer
  // ---------------------------------------------------------------------------

  mw_sync u_pwr_fail_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pwr_fail_i),
      .q_o   (pwr_fail)
  );

  // Power-fail flush
  logic                             pf_active;
  logic                             space_grant;
  logic                             spare_valid;
  logic      [         SbWidth-1:0] spare_sb;
  logic      [      MaxMembers-1:0] spare_mask;
  logic                             meta_ahead_valid;
  logic      [         SbWidth-1:0] meta_ahead_sb;
  die_req_t                         pf_req;
  logic      [         ChWidth-1:0] pf_req_ch;
  logic                             pf_req_valid;
  logic                             pf_req_ready;
  logic      [ProgUnitIdxWidth-1:0] pf_unit_index;
  die_unit_t                        pf_unit;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  mw_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_req_i    (s_axil_req_i),
      .s_axil_rsp_o    (s_axil_rsp_o),
      .cfg_o           (cfg),
      .doorbell_o      (doorbell),
      .format_start_o  (format_start),
      .mount_start_o   (mount_start),
      .format_done_i   (format_done),
      .mount_done_i    (mount_done),
      .mount_error_i   (mount_error),
      .state_ready_i   (state_ready),
      .pwr_fail_i      (pwr_fail),
      .sq_head_i       (sq_head),
      .cq_tail_i       (cq_tail),
      .jrnl_head_i     (jrnl_head),
      .jrnl_durable_i  (jrnl_durable),
      .part_wptr_i     (part_wptr),
      .free_count_i    (free_count),
      .usable_count_i  (usable_count),
      .irq_event_i     (irq_event),
      .stat_evt_i      (stat_evt),
      .info_req_valid_o(csr_info_req_valid),
      .info_req_sb_o   (csr_info_req_sb),
      .info_rsp_valid_i(csr_info_rsp_valid),
      .info_rsp_i      (info_rsp),
      .mask_req_valid_o(mask_req_valid[MaskPortCsr]),
      .mask_req_sb_o   (mask_req_sb[MaskPortCsr]),
      .mask_req_ready_i(mask_req_ready[MaskPortCsr]),
      .mask_rsp_valid_i(mask_rsp_valid[MaskPortCsr]),
      .mask_rsp_i      (mask_rsp[MaskPortCsr]),
      .bbt_wr_o        (csr_bbt_wr),
      .bbt_wr_valid_o  (csr_bbt_wr_valid),
      .bbt_ready_i     (csr_bbt_ready),
      .irq_o           (irq_o)
  );

  assign irq_event[IrqCompletion] = cq_event;
  assign irq_event[IrqFormatDone] = format_done;
  assign irq_event[IrqMountDone]  = mount_done;
  assign irq_event[IrqError]      = mount_done & mount_error;
  assign irq_event[IrqPowerFail]  = 1'b0;
  assign irq_event[IrqNoSpace]    = alloc_done_valid & (alloc_done.status == StNoSpace);
  assign irq_event[IrqStatLimit]  = 1'b0;
  assign irq_event[IrqSpaceLow]   = 1'b0;

  // ---------------------------------------------------------------------------
  // Command front end
  // ---------------------------------------------------------------------------

  mw_cmd u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .state_ready_i     (state_ready),
      .pwr_fail_i        (pf_active),
      .doorbell_i        (doorbell),
      .sq_head_o         (sq_head),
      .cq_tail_o         (cq_tail),
      .cq_event_o        (cq_event),
      .part_wptr_o       (part_wptr),
      .wptr_raise_i      (wptr_raise),
      .wptr_raise_part_i (wptr_raise_part),
      .wptr_raise_value_i(wptr_raise_value),
      .axi_req_o         (axi_client_req[AxiClientCmd]),
      .axi_rsp_i         (axi_client_rsp[AxiClientCmd]),
      .lookup_req_o      (mapc_req[MapcClientLookup]),
      .lookup_valid_o    (mapc_req_valid[MapcClientLookup]),
      .lookup_ready_i    (mapc_req_ready[MapcClientLookup]),
      .lookup_rsp_i      (mapc_rsp[MapcClientLookup]),
      .lookup_rsp_valid_i(mapc_rsp_valid[MapcClientLookup]),
      .rd_req_o          (host_rd),
      .rd_req_valid_o    (host_rd_valid),
      .rd_req_ready_i    (host_rd_ready),
      .rd_done_i         (rd_done),
      .rd_done_valid_i   (rd_done_valid),
      .wr_unit_o         (wr_unit),
      .wr_unit_valid_o   (wr_unit_valid),
      .wr_unit_ready_i   (wr_unit_ready),
      .alloc_done_i      (alloc_done),
      .alloc_done_valid_i(alloc_done_valid),
      .trim_req_o        (upd_req[UpdSrcCmd]),
      .trim_req_valid_o  (upd_req_valid[UpdSrcCmd]),
      .trim_req_ready_i  (upd_req_ready[UpdSrcCmd]),
      .upd_done_i        (upd_done),
      .upd_done_valid_i  (upd_done_valid),
      .flush_req_o       (flush_req),
      .jrnl_head_i       (jrnl_head),
      .jrnl_durable_i    (jrnl_durable),
      .rd_busy_o         (rd_busy)
  );

  // ---------------------------------------------------------------------------
  // Map cache and update pipeline
  // ---------------------------------------------------------------------------

  mw_mapc u_mapc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .invalidate_i(mapc_invalidate),
      .req_i       (mapc_req),
      .req_valid_i (mapc_req_valid),
      .req_ready_o (mapc_req_ready),
      .rsp_o       (mapc_rsp),
      .rsp_valid_o (mapc_rsp_valid),
      .axi_req_o   (axi_client_req[AxiClientMapc]),
      .axi_rsp_i   (axi_client_rsp[AxiClientMapc]),
      .stat_o      (mapc_stat)
  );

  mw_upd u_upd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .stop_i          (upd_stop),
      .hold_i          (upd_hold),
      .idle_o          (upd_idle),
      .req_i           (upd_req),
      .req_valid_i     (upd_req_valid),
      .req_ready_o     (upd_req_ready),
      .done_o          (upd_done),
      .done_valid_o    (upd_done_valid),
      .mapc_req_o      (mapc_req[MapcClientUpd]),
      .mapc_valid_o    (mapc_req_valid[MapcClientUpd]),
      .mapc_ready_i    (mapc_req_ready[MapcClientUpd]),
      .mapc_rsp_i      (mapc_rsp[MapcClientUpd]),
      .mapc_rsp_valid_i(mapc_rsp_valid[MapcClientUpd]),
      .cnt_o           (cnt_upd),
      .cnt_valid_o     (cnt_upd_valid),
      .cnt_ready_i     (cnt_upd_ready),
      .jrec_o          (jrec[JrnlSrcUpd]),
      .jrec_valid_o    (jrec_valid[JrnlSrcUpd]),
      .jrec_ready_i    (jrec_ready[JrnlSrcUpd]),
      .space_grant_i   (space_grant)
  );

  assign upd_stop = pf_active;

  // ---------------------------------------------------------------------------
  // Superblock table and bad-block table
  // ---------------------------------------------------------------------------

  mw_blk u_blk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .cnt_i             (cnt_upd),
      .cnt_valid_i       (cnt_upd_valid),
      .cnt_ready_o       (cnt_upd_ready),
      .set_i             (sb_set),
      .set_valid_i       (sb_set_valid),
      .set_ready_o       (sb_set_ready),
      .free_req_valid_i  (free_req_valid),
      .free_req_part_i   (free_req_part),
      .free_req_ready_o  (free_req_ready),
      .free_rsp_valid_o  (free_rsp_valid),
      .free_rsp_sb_o     (free_rsp_sb),
      .free_rsp_empty_o  (free_rsp_empty),
      .free_count_o      (free_count),
      .usable_count_o    (usable_count),
      .victim_req_valid_i(victim_req_valid),
      .victim_req_part_i (victim_req_part),
      .victim_req_ready_o(victim_req_ready),
      .victim_rsp_valid_o(victim_rsp_valid),
      .victim_rsp_sb_o   (victim_rsp_sb),
      .victim_rsp_empty_o(victim_rsp_empty),
      .scan_req_valid_i  (scan_req_valid),
      .scan_req_start_i  (scan_req_start),
      .scan_req_ready_o  (scan_req_ready),
      .scan_o            (scan),
      .scan_valid_o      (scan_valid),
      .zero_valid_o      (zero_valid),
      .zero_sb_o         (zero_sb),
      .info_req_valid_i  (info_req_valid),
      .info_req_sb_i     (info_req_sb),
      .info_rsp_valid_o  (info_rsp_valid),
      .info_rsp_o        (info_rsp)
  );

  mw_wear u_wear (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .bbt_wr_i        (bbt_wr),
      .bbt_wr_valid_i  (bbt_wr_valid),
      .retire_valid_i  (retire_valid),
      .retire_block_i  (retire_block),
      .retire_members_i(retire_members),
      .retire_ready_o  (retire_ready),
      .ready_o         (bbt_ready),
      .mask_req_valid_i(mask_req_valid),
      .mask_req_sb_i   (mask_req_sb),
      .mask_req_ready_o(mask_req_ready),
      .mask_rsp_valid_o(mask_rsp_valid),
      .mask_rsp_o      (mask_rsp)
  );

  // ---------------------------------------------------------------------------
  // Garbage collection
  // ---------------------------------------------------------------------------

  mw_gc u_gc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .state_ready_i     (state_ready),
      .pwr_fail_i        (pf_active),
      .mount_collect_i   (replay_collect),
      .free_count_i      (free_count),
      .write_seq_i       (write_seq),
      .gc_room_i         (gc_room),
      .part_status_o     (gc_status),
      .victim_req_valid_o(victim_req_valid),
      .victim_req_part_o (victim_req_part),
      .victim_req_ready_i(victim_req_ready),
      .victim_rsp_valid_i(victim_rsp_valid),
      .victim_rsp_sb_i   (victim_rsp_sb),
      .victim_rsp_empty_i(victim_rsp_empty),
      .scan_req_valid_o  (gc_scan_req_valid),
      .scan_req_start_o  (gc_scan_req_start),
      .scan_req_ready_i  (gc_scan_req_ready),
      .scan_i            (scan),
      .scan_valid_i      (gc_scan_valid),
      .zero_valid_i      (zero_valid),
      .zero_sb_i         (zero_sb),
      .info_req_valid_o  (gc_info_req_valid),
      .info_req_sb_o     (gc_info_req_sb),
      .info_req_ready_i  (gc_info_req_ready),
      .info_rsp_valid_i  (gc_info_rsp_valid),
      .info_rsp_i        (info_rsp),
      .set_o             (sb_set[SetSrcGc]),
      .set_valid_o       (sb_set_valid[SetSrcGc]),
      .set_ready_i       (sb_set_ready[SetSrcGc]),
      .event_owed_o      (gc_event_owed),
      .mask_req_valid_o  (mask_req_valid[MaskPortGc]),
      .mask_req_sb_o     (mask_req_sb[MaskPortGc]),
      .mask_req_ready_i  (mask_req_ready[MaskPortGc]),
      .mask_rsp_valid_i  (mask_rsp_valid[MaskPortGc]),
      .mask_rsp_i        (mask_rsp[MaskPortGc]),
      .bbt_wr_o          (gc_bbt_wr),
      .bbt_wr_valid_o    (gc_bbt_wr_valid),
      .bbt_ready_i       (gc_bbt_ready),
      .mapc_req_o        (mapc_req[MapcClientGc]),
      .mapc_valid_o      (mapc_req_valid[MapcClientGc]),
      .mapc_ready_i      (mapc_req_ready[MapcClientGc]),
      .mapc_rsp_i        (mapc_rsp[MapcClientGc]),
      .mapc_rsp_valid_i  (mapc_rsp_valid[MapcClientGc]),
      .rd_req_o          (gc_rd),
      .rd_req_valid_o    (gc_rd_valid),
      .rd_req_ready_i    (gc_rd_ready),
      .rd_done_i         (rd_done),
      .rd_done_valid_i   (rd_done_valid),
      .rd_busy_i         (rd_busy),
      .erase_o           (gc_erase),
      .erase_valid_o     (gc_erase_valid),
      .erase_ready_i     (gc_erase_ready),
      .erase_done_i      (gc_erase_done),
      .erase_done_valid_i(gc_erase_done_valid),
      .jrec_o            (jrec[JrnlSrcGc]),
      .jrec_valid_o      (jrec_valid[JrnlSrcGc]),
      .jrec_ready_i      (jrec_ready[JrnlSrcGc]),
      .jrnl_head_i       (jrnl_head),
      .jrnl_durable_i    (jrnl_durable),
      .upd_req_o         (upd_req[UpdSrcGc]),
      .upd_req_valid_o   (upd_req_valid[UpdSrcGc]),
      .upd_req_ready_i   (upd_req_ready[UpdSrcGc]),
      .upd_done_i        (upd_done),
      .upd_done_valid_i  (upd_done_valid),
      .gc_unit_o         (gc_unit),
      .gc_unit_valid_o   (gc_unit_valid),
      .gc_unit_ready_i   (gc_unit_ready),
      .gc_done_i         (gc_done),
      .gc_done_valid_i   (gc_done_valid),
      .pace_evt_i        (pace_evt),
      .pace_hold_o       (pace_hold),
      .stat_o            (gc_stat)
  );

  // Share the superblock window between the register block, the checkpoint and GC, in
  // that order. The register block's request is a pulse, so it is kept until the table is free.
  localparam logic [1:0] InfoCsr = 2'd0;
  localparam logic [1:0] InfoJrnl = 2'd1;
  localparam logic [1:0] InfoGc = 2'd2;

  logic               info_busy_q;
  logic [        1:0] info_owner_q;
  logic               csr_info_pend_q;
  logic [SbWidth-1:0] csr_info_sb_q;
  logic               csr_info_go;
  logic               jrnl_info_go;

  assign csr_info_go = !info_busy_q && (csr_info_pend_q || csr_info_req_valid);
  assign jrnl_info_req_ready = !info_busy_q && !csr_info_go;
  assign jrnl_info_go = jrnl_info_req_valid && jrnl_info_req_ready;
  assign gc_info_req_ready = !info_busy_q && !csr_info_go && !jrnl_info_req_valid;
  assign info_req_valid = csr_info_go || jrnl_info_go || (gc_info_req_valid && gc_info_req_ready);
  assign info_req_sb = csr_info_go ? (csr_info_pend_q ? csr_info_sb_q : csr_info_req_sb) :
                       jrnl_info_go ? jrnl_info_req_sb : gc_info_req_sb;
  assign csr_info_rsp_valid = info_rsp_valid && (info_owner_q == InfoCsr);
  assign jrnl_info_rsp_valid = info_rsp_valid && (info_owner_q == InfoJrnl);
  assign gc_info_rsp_valid = info_rsp_valid && (info_owner_q == InfoGc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_busy_q     <= 1'b0;
      info_owner_q    <= InfoCsr;
      csr_info_pend_q <= 1'b0;
      csr_info_sb_q   <= '0;
    end else begin
      if (info_req_valid) begin
        info_busy_q  <= 1'b1;
        info_owner_q <= csr_info_go ? InfoCsr : (jrnl_info_go ? InfoJrnl : InfoGc);
      end else if (info_rsp_valid) begin
        info_busy_q <= 1'b0;
      end
      if (csr_info_req_valid && !csr_info_go) begin
        csr_info_pend_q <= 1'b1;
        csr_info_sb_q   <= csr_info_req_sb;
      end else if (csr_info_go) begin
        csr_info_pend_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation and parity
  // ---------------------------------------------------------------------------

  mw_alloc u_alloc (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg),
      .pwr_fail_i            (pf_active),
      .wr_unit_i             (wr_unit),
      .wr_unit_valid_i       (wr_unit_valid),
      .wr_unit_ready_o       (wr_unit_ready),
      .done_o                (alloc_done),
      .done_valid_o          (alloc_done_valid),
      .meta_wr_i             (meta_wr),
      .meta_wr_valid_i       (meta_wr_valid),
      .meta_wr_ready_o       (meta_wr_ready),
      .meta_done_o           (meta_done),
      .meta_done_valid_o     (meta_done_valid),
      .gc_unit_i             (gc_unit),
      .gc_unit_valid_i       (gc_unit_valid),
      .gc_unit_ready_o       (gc_unit_ready),
      .gc_done_o             (gc_done),
      .gc_done_valid_o       (gc_done_valid),
      .pace_evt_o            (pace_evt),
      .pace_hold_i           (pace_hold),
      .gc_status_i           (gc_status),
      .mount_collect_i       (replay_collect),
      .gc_room_o             (gc_room),
      .free_req_valid_o      (free_req_valid),
      .free_req_part_o       (free_req_part),
      .free_req_ready_i      (free_req_ready),
      .free_rsp_valid_i      (free_rsp_valid),
      .free_rsp_sb_i         (free_rsp_sb),
      .free_rsp_empty_i      (free_rsp_empty),
      .free_count_i          (free_count),
      .set_o                 (sb_set[SetSrcAlloc]),
      .set_valid_o           (sb_set_valid[SetSrcAlloc]),
      .set_ready_i           (sb_set_ready[SetSrcAlloc]),
      .retire_valid_o        (retire_valid),
      .retire_block_o        (retire_block),
      .retire_members_o      (retire_members),
      .retire_ready_i        (retire_ready),
      .mask_req_valid_o      (mask_req_valid[MaskPortAlloc]),
      .mask_req_sb_o         (mask_req_sb[MaskPortAlloc]),
      .mask_req_ready_i      (mask_req_ready[MaskPortAlloc]),
      .mask_rsp_valid_i      (mask_rsp_valid[MaskPortAlloc]),
      .mask_rsp_i            (mask_rsp[MaskPortAlloc]),
      .jrec_o                (alloc_jrec),
      .jrec_valid_o          (alloc_jrec_valid),
      .jrec_ready_i          (alloc_jrec_ready),
      .jrnl_head_i           (jrnl_head),
      .jrnl_durable_i        (jrnl_durable),
      .event_owed_o          (alloc_event_owed),
      .meta_block_valid_i    (meta_block_valid),
      .meta_block_i          (meta_block),
      .meta_pad_hold_i       (meta_pad_hold),
      .meta_restart_valid_i  (meta_restart_valid),
      .meta_restart_sb_i     (meta_restart_sb),
      .seq_load_valid_i      (seq_load_valid),
      .seq_load_i            (seq_load),
      .prog_o                (prog),
      .prog_valid_o          (prog_valid),
      .prog_ready_i          (prog_ready),
      .prog_done_i           (prog_done),
      .prog_done_valid_i     (prog_done_valid),
      .slot_rd_i             (slot_rd),
      .slot_rd_valid_i       (slot_rd_valid),
      .slot_rd_data_o        (slot_rd_data),
      .par_src_o             (par_src),
      .par_src_valid_o       (par_src_valid),
      .par_src_ready_i       (par_src_ready),
      .par_src_done_valid_i  (par_src_done_valid),
      .par_src_done_slot_i   (par_src_done_slot),
      .par_close_o           (par_close),
      .par_close_valid_o     (par_close_valid),
      .par_close_ready_i     (par_close_ready),
      .par_close_done_i      (par_close_done),
      .par_close_done_valid_i(par_close_done_valid),
      .upd_req_o             (upd_req[UpdSrcAlloc]),
      .upd_req_valid_o       (upd_req_valid[UpdSrcAlloc]),
      .upd_req_ready_i       (upd_req_ready[UpdSrcAlloc]),
      .upd_done_i            (upd_done),
      .upd_done_valid_i      (upd_done_valid),
      .write_seq_o           (write_seq),
      .spare_valid_o         (spare_valid),
      .spare_sb_o            (spare_sb),
      .spare_mask_o          (spare_mask),
      .meta_ahead_valid_o    (meta_ahead_valid),
      .meta_ahead_sb_o       (meta_ahead_sb)
  );

  mw_par u_par (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .src_i              (par_src),
      .src_valid_i        (par_src_valid),
      .src_ready_o        (par_src_ready),
      .src_done_valid_o   (par_src_done_valid),
      .src_done_slot_o    (par_src_done_slot),
      .close_i            (par_close),
      .close_valid_i      (par_close_valid),
      .close_ready_o      (par_close_ready),
      .close_done_o       (par_close_done),
      .close_done_valid_o (par_close_done_valid),
      .fail_i             (rd_done),
      .fail_valid_i       (rebuild_fail_valid),
      .fail_ready_o       (rebuild_fail_ready),
      .mask_req_valid_o   (mask_req_valid[MaskPortPar]),
      .mask_req_sb_o      (mask_req_sb[MaskPortPar]),
      .mask_req_ready_i   (mask_req_ready[MaskPortPar]),
      .mask_rsp_valid_i   (mask_rsp_valid[MaskPortPar]),
      .mask_rsp_i         (mask_rsp[MaskPortPar]),
      .rd_req_o           (rebuild_rd),
      .rd_req_valid_o     (rebuild_rd_valid),
      .rd_req_ready_i     (rebuild_rd_ready),
      .member_done_i      (rd_done),
      .member_done_valid_i(rebuild_member_valid),
      .rebuilt_o          (rebuilt),
      .rebuilt_valid_o    (rebuilt_valid),
      .axi_req_o          (m_axi_par_req_o),
      .axi_rsp_i          (m_axi_par_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Journal, format
  // ---------------------------------------------------------------------------

  mw_jrnl u_jrnl (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_i                  (cfg),
      .pwr_fail_i             (pwr_fail),
      .format_start_i         (format_start),
      .mount_start_i          (mount_start),
      .format_done_o          (format_done),
      .mount_done_o           (mount_done),
      .mount_error_o          (mount_error),
      .state_ready_o          (state_ready),
      .jrec_i                 (jrec),
      .jrec_valid_i           (jrec_valid),
      .jrec_ready_o           (jrec_ready),
      .head_o                 (jrnl_head),
      .durable_o              (jrnl_durable),
      .flush_i                (flush_req),
      .space_grant_o          (space_grant),
      .upd_hold_o             (upd_hold),
      .upd_idle_i             (upd_idle),
      .event_owed_i           (event_owed),
      .info_req_valid_o       (jrnl_info_req_valid),
      .info_req_sb_o          (jrnl_info_req_sb),
      .info_req_ready_i       (jrnl_info_req_ready),
      .info_rsp_valid_i       (jrnl_info_rsp_valid),
      .info_rsp_i             (info_rsp),
      .part_wptr_i            (part_wptr),
      .meta_block_valid_o     (meta_block_valid),
      .meta_block_o           (meta_block),
      .meta_pad_hold_o        (meta_pad_hold),
      .meta_wr_o              (jrnl_meta_wr),
      .meta_wr_valid_o        (jrnl_meta_wr_valid),
      .meta_wr_ready_i        (jrnl_meta_wr_ready),
      .meta_done_i            (meta_done),
      .meta_done_valid_i      (meta_done_valid),
      .axi_req_o              (axi_client_req[AxiClientJrnl]),
      .axi_rsp_i              (axi_client_rsp[AxiClientJrnl]),
      .mapc_invalidate_o      (mapc_invalidate),
      .mapc_req_o             (mapc_req[MapcClientJrnl]),
      .mapc_valid_o           (mapc_req_valid[MapcClientJrnl]),
      .mapc_ready_i           (mapc_req_ready[MapcClientJrnl]),
      .mapc_rsp_i             (mapc_rsp[MapcClientJrnl]),
      .mapc_rsp_valid_i       (mapc_rsp_valid[MapcClientJrnl]),
      .set_o                  (sb_set[SetSrcJrnl]),
      .set_valid_o            (sb_set_valid[SetSrcJrnl]),
      .set_ready_i            (sb_set_ready[SetSrcJrnl]),
      .mask_req_valid_o       (mask_req_valid[MaskPortJrnl]),
      .mask_req_sb_o          (mask_req_sb[MaskPortJrnl]),
      .mask_req_ready_i       (mask_req_ready[MaskPortJrnl]),
      .mask_rsp_valid_i       (mask_rsp_valid[MaskPortJrnl]),
      .mask_rsp_i             (mask_rsp[MaskPortJrnl]),
      .erase_o                (meta_erase),
      .erase_valid_o          (meta_erase_valid),
      .erase_ready_i          (meta_erase_ready),
      .erase_done_i           (meta_erase_done),
      .erase_done_valid_i     (meta_erase_done_valid),
      .bbt_wr_o               (jrnl_bbt_wr),
      .bbt_wr_valid_o         (jrnl_bbt_wr_valid),
      .bbt_ready_i            (bbt_ready),
      .spare_valid_i          (spare_valid),
      .spare_sb_i             (spare_sb),
      .spare_mask_i           (spare_mask),
      .meta_ahead_valid_i     (meta_ahead_valid),
      .meta_ahead_sb_i        (meta_ahead_sb),
      .write_seq_i            (write_seq),
      .pf_active_o            (pf_active),
      .pf_req_o               (pf_req),
      .pf_req_ch_o            (pf_req_ch),
      .pf_req_valid_o         (pf_req_valid),
      .pf_req_ready_i         (pf_req_ready),
      .pf_unit_index_i        (pf_unit_index),
      .pf_unit_o              (pf_unit),
      .tables_ready_i         (bbt_ready),
      .mount_rd_o             (mount_rd),
      .mount_rd_valid_o       (mount_rd_valid),
      .mount_rd_ready_i       (mount_rd_ready),
      .rd_done_i              (rd_done),
      .rd_done_valid_i        (rd_done_valid),
      .mount_axi_req_o        (axi_client_req[AxiClientMount]),
      .mount_axi_rsp_i        (axi_client_rsp[AxiClientMount]),
      .wptr_valid_o           (wptr_raise),
      .wptr_part_o            (wptr_raise_part),
      .wptr_o                 (wptr_raise_value),
      .seq_load_valid_o       (seq_load_valid),
      .seq_load_o             (seq_load),
      .meta_restart_valid_o   (meta_restart_valid),
      .meta_restart_sb_o      (meta_restart_sb),
      .replay_start_o         (replay_start),
      .replay_ctx_o           (replay_ctx),
      .replay_end_valid_i     (replay_end_valid),
      .replay_end_i           (replay_end),
      .replay_live_o          (replay_live),
      .replay_done_i          (replay_done),
      .replay_error_i         (replay_error),
      .dir_req_i              (dir_req),
      .dir_req_valid_i        (dir_req_valid),
      .dir_req_ready_o        (dir_req_ready),
      .dir_rsp_o              (dir_rsp),
      .dir_rsp_valid_o        (dir_rsp_valid),
      .replay_rd_i            (replay_rd),
      .replay_rd_valid_i      (replay_rd_valid),
      .replay_rd_ready_o      (replay_rd_ready),
      .replay_ar_i            (replay_ar),
      .replay_ar_valid_i      (replay_ar_valid),
      .replay_ar_ready_o      (replay_ar_ready),
      .replay_r_o             (replay_r),
      .replay_r_valid_o       (replay_r_valid),
      .replay_r_ready_i       (replay_r_ready),
      .replay_set_i           (replay_set),
      .replay_set_valid_i     (replay_set_valid),
      .replay_set_ready_o     (replay_set_ready),
      .replay_bbt_i           (replay_bbt),
      .replay_bbt_valid_i     (replay_bbt_valid),
      .replay_bbt_ready_o     (replay_bbt_ready),
      .replay_mask_req_valid_i(replay_mask_req_valid),
      .replay_mask_req_sb_i   (replay_mask_req_sb),
      .replay_mask_req_ready_o(replay_mask_req_ready),
      .replay_mask_rsp_valid_o(replay_mask_rsp_valid),
      .replay_wptr_valid_i    (replay_wptr_valid),
      .replay_wptr_part_i     (replay_wptr_part),
      .replay_wptr_i          (replay_wptr)
  );

  // Register the metadata writes between the journal and the allocator. The checkpoint
  // picks its copy from the mount step, and the allocator's intake closes a superblock
  // from that unit in the same cycle, so the two units' logic would share one path.
  // The slice refuses new writes once the power-fail flush starts, because the
  // allocator takes none from then on.
  logic       meta_slice_empty;
  logic       meta_slice_full;
  logic [1:0] unused_meta_slice_count;

  assign jrnl_meta_wr_ready = !meta_slice_full && !pf_active;
  assign meta_wr_valid = !meta_slice_empty;

  mw_fifo #(
      .T           (meta_wr_t),
      .Depth       (2),
      .HeadRegister(1'b1)
  ) u_meta_slice (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (jrnl_meta_wr_valid && jrnl_meta_wr_ready),
      .data_i (jrnl_meta_wr),
      .pop_i  (meta_wr_valid && meta_wr_ready),
      .data_o (meta_wr),
      .empty_o(meta_slice_empty),
      .full_o (meta_slice_full),
      .count_o(unused_meta_slice_count)
  );

  // ---------------------------------------------------------------------------
  // Journal replay of a mount
  // ---------------------------------------------------------------------------

  mw_jrnl_replay u_replay (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .start_i         (replay_start),
      .ctx_i           (replay_ctx),
      .end_valid_o     (replay_end_valid),
      .end_o           (replay_end),
      .live_i          (replay_live),
      .done_o          (replay_done),
      .error_o         (replay_error),
      .dir_req_o       (dir_req),
      .dir_req_valid_o (dir_req_valid),
      .dir_req_ready_i (dir_req_ready),
      .dir_rsp_i       (dir_rsp),
      .dir_rsp_valid_i (dir_rsp_valid),
      .rd_req_o        (replay_rd),
      .rd_req_valid_o  (replay_rd_valid),
      .rd_req_ready_i  (replay_rd_ready),
      .rd_done_i       (rd_done),
      .rd_done_valid_i (rd_done_valid),
      .ar_o            (replay_ar),
      .ar_valid_o      (replay_ar_valid),
      .ar_ready_i      (replay_ar_ready),
      .r_i             (replay_r),
      .r_valid_i       (replay_r_valid),
      .r_ready_o       (replay_r_ready),
      .upd_req_o       (upd_req[UpdSrcJrnl]),
      .upd_valid_o     (upd_req_valid[UpdSrcJrnl]),
      .upd_ready_i     (upd_req_ready[UpdSrcJrnl]),
      .upd_done_i      (upd_done),
      .upd_done_valid_i(upd_done_valid),
      .upd_idle_i      (upd_idle),
      .set_o           (replay_set),
      .set_valid_o     (replay_set_valid),
      .set_ready_i     (replay_set_ready),
      .bbt_wr_o        (replay_bbt),
      .bbt_wr_valid_o  (replay_bbt_valid),
      .bbt_ready_i     (replay_bbt_ready),
      .mask_req_valid_o(replay_mask_req_valid),
      .mask_req_sb_o   (replay_mask_req_sb),
      .mask_req_ready_i(replay_mask_req_ready),
      .mask_rsp_valid_i(replay_mask_rsp_valid),
      .mask_rsp_i      (mask_rsp[MaskPortJrnl]),
      .wptr_valid_o    (replay_wptr_valid),
      .wptr_part_o     (replay_wptr_part),
      .wptr_o          (replay_wptr),
      .scan_req_valid_o(replay_scan_req_valid),
      .scan_req_start_o(replay_scan_req_start),
      .scan_req_ready_i(replay_scan_req_ready),
      .scan_i          (scan),
      .scan_valid_i    (replay_scan_valid),
      .jrec_o          (replay_jrec),
      .jrec_valid_o    (replay_jrec_valid),
      .jrec_ready_i    (replay_jrec_ready),
      .event_owed_o    (replay_event_owed),
      .collect_o       (replay_collect),
      .zero_valid_i    (zero_valid),
      .zero_sb_i       (zero_sb)
  );

  // Table scans: the mount's close scans before GC may run, so the two never overlap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_to_replay_q <= 1'b0;
    end else if (scan_req_valid && scan_req_ready) begin
      scan_to_replay_q <= replay_scan_req_valid;
    end
  end

  assign scan_req_valid = gc_scan_req_valid || replay_scan_req_valid;
  assign scan_req_start = replay_scan_req_valid ? replay_scan_req_start : gc_scan_req_start;
  assign gc_scan_req_ready = scan_req_ready && !replay_scan_req_valid;
  assign replay_scan_req_ready = scan_req_ready;
  assign gc_scan_valid = scan_valid && !scan_to_replay_q;
  assign replay_scan_valid = scan_valid && scan_to_replay_q;

  // Superblock close records of the mount share the allocator's journal source, which is
  // quiet until the block is ready
  assign jrec[JrnlSrcAlloc] = alloc_jrec_valid ? alloc_jrec : replay_jrec;
  assign jrec_valid[JrnlSrcAlloc] = alloc_jrec_valid || replay_jrec_valid;
  assign alloc_jrec_ready = jrec_ready[JrnlSrcAlloc];
  assign replay_jrec_ready = jrec_ready[JrnlSrcAlloc] && !alloc_jrec_valid;

  // Superblock table writes owed for event records already appended
  assign event_owed[JrnlSrcUpd] = 1'b0;
  assign event_owed[JrnlSrcAlloc] = alloc_event_owed || replay_event_owed;
  assign event_owed[JrnlSrcGc] = gc_event_owed;

  // Bad-block writes: format's grown bad blocks, then GC erase failures, then the load window
  always_comb begin
    if (jrnl_bbt_wr_valid) begin
      bbt_wr = jrnl_bbt_wr;
    end else if (gc_bbt_wr_valid) begin
      bbt_wr = gc_bbt_wr;
    end else begin
      bbt_wr = csr_bbt_wr;
    end
  end

  assign bbt_wr_valid  = jrnl_bbt_wr_valid || gc_bbt_wr_valid || csr_bbt_wr_valid;
  assign gc_bbt_ready  = bbt_ready && !jrnl_bbt_wr_valid;
  assign csr_bbt_ready = bbt_ready && !jrnl_bbt_wr_valid && !gc_bbt_wr_valid;




  // ---------------------------------------------------------------------------
  // Die scheduling
  // ---------------------------------------------------------------------------

  // Share the GC read port with mount reads. GC runs during a mount to collect
  // unfinished rows, so a GC read already offered keeps the port until it is taken.
  rd_req_t slow_rd;
  logic    slow_rd_valid;
  logic    slow_rd_ready;
  logic    mount_pick;
  logic    gc_held_q;

  assign mount_pick     = mount_rd_valid && !gc_held_q;
  assign slow_rd        = mount_pick ? mount_rd : gc_rd;
  assign slow_rd_valid  = mount_pick || gc_rd_valid;
  assign gc_rd_ready    = slow_rd_ready && !mount_pick;
  assign mount_rd_ready = slow_rd_ready && mount_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_held_q <= 1'b0;
    end else begin
      gc_held_q <= gc_rd_valid && !mount_pick && !slow_rd_ready;
    end
  end

  mw_die_erase u_erase_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .meta_i            (meta_erase),
      .meta_valid_i      (meta_erase_valid),
      .meta_ready_o      (meta_erase_ready),
      .meta_done_o       (meta_erase_done),
      .meta_done_valid_o (meta_erase_done_valid),
      .gc_i              (gc_erase),
      .gc_valid_i        (gc_erase_valid),
      .gc_ready_o        (gc_erase_ready),
      .gc_done_o         (gc_erase_done),
      .gc_done_valid_o   (gc_erase_done_valid),
      .erase_o           (erase_req),
      .erase_valid_o     (erase_valid),
      .erase_ready_i     (erase_ready),
      .erase_done_i      (erase_done),
      .erase_done_valid_i(erase_done_valid)
  );

  mw_die u_die (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .pwr_fail_i        (pf_active),
      .rd_req_i          (host_rd),
      .rd_req_valid_i    (host_rd_valid),
      .rd_req_ready_o    (host_rd_ready),
      .rd_done_o         (rd_done),
      .rd_done_valid_o   (rd_done_valid),
      .gc_rd_req_i       (slow_rd),
      .gc_rd_req_valid_i (slow_rd_valid),
      .gc_rd_req_ready_o (slow_rd_ready),
      .par_rd_req_i      (rebuild_rd),
      .par_rd_req_valid_i(rebuild_rd_valid),
      .par_rd_req_ready_o(rebuild_rd_ready),
      .par_done_valid_o  (rebuild_member_valid),
      .fail_valid_o      (rebuild_fail_valid),
      .fail_ready_i      (rebuild_fail_ready),
      .rebuilt_i         (rebuilt),
      .rebuilt_valid_i   (rebuilt_valid),
      .prog_i            (prog),
      .prog_valid_i      (prog_valid),
      .prog_ready_o      (prog_ready),
      .prog_done_o       (prog_done),
      .prog_done_valid_o (prog_done_valid),
      .slot_rd_o         (slot_rd),
      .slot_rd_valid_o   (slot_rd_valid),
      .slot_rd_data_i    (slot_rd_data),
      .erase_i           (erase_req),
      .erase_valid_i     (erase_valid),
      .erase_ready_o     (erase_ready),
      .erase_done_o      (erase_done),
      .erase_done_valid_o(erase_done_valid),
      .pf_req_i          (pf_req),
      .pf_ch_i           (pf_req_ch),
      .pf_valid_i        (pf_req_valid),
      .pf_ready_o        (pf_req_ready),
      .pf_index_o        (pf_unit_index),
      .pf_unit_i         (pf_unit),
      .die_req_o         (die_req_o),
      .die_req_valid_o   (die_req_valid_o),
      .die_req_ready_i   (die_req_ready_i),
      .die_unit_o        (die_unit_o),
      .die_unit_valid_o  (die_unit_valid_o),
      .die_unit_ready_i  (die_unit_ready_i),
      .die_rsp_i         (die_rsp_i),
      .die_rsp_valid_i   (die_rsp_valid_i),
      .die_rsp_ready_o   (die_rsp_ready_o),
      .die_runit_i       (die_runit_i),
      .die_runit_valid_i (die_runit_valid_i),
      .die_runit_ready_o (die_runit_ready_o)
  );

  // ---------------------------------------------------------------------------
  // Statistics events
  // ---------------------------------------------------------------------------

  always_comb begin
    stat_evt            = '0;
    stat_evt.host_read  = rd_done_valid && (rd_done.src == RdSrcHost);
    stat_evt.host_write = upd_done_valid && (upd_done.op == UpdHost);
    if (upd_req_valid[UpdSrcCmd] && upd_req_ready[UpdSrcCmd]
        && (upd_req[UpdSrcCmd].op == UpdTrim)) begin
      stat_evt.host_trim = upd_req[UpdSrcCmd].count;
    end
    stat_evt.mapc = mapc_stat;
    stat_evt.jrnl_prog = meta_wr_valid && meta_wr_ready && (meta_wr.oob.kind == OobJournal);
    stat_evt.ckpt_prog = meta_wr_valid && meta_wr_ready && (meta_wr.oob.kind >= OobCkptMap)
                         && (meta_wr.oob.kind <= OobCkptBbt);
    stat_evt.erase = erase_done_valid;
    stat_evt.erase_failed = erase_done_valid && (erase_done.status != DieOk);
    stat_evt.prog_failed = prog_done_valid && (prog_done.status == DieProgFail);
    for (int c = 0; c < MaxChannels; c++) begin
      stat_evt.retry[c] = die_req_valid_o[c] && die_req_ready_i[c] && (die_req_o[c].op == DieRead)
                          && (die_req_o[c].retry != '0);
      stat_evt.retry_level[c] = die_req_o[c].retry;
    end

    // GC counts come from mw_gc, and reconstructions from mw_par
    stat_evt.host_waiting = pace_evt.host_waiting;
    stat_evt.gc_victim = gc_stat.victim;
    stat_evt.gc_relocated = gc_stat.relocated;
    stat_evt.gc_cas_failed = gc_stat.cas_failed;
    stat_evt.lost = gc_stat.lost;
    stat_evt.gc_set_aside = gc_stat.set_aside;
    stat_evt.recon = rebuilt_valid && !rebuilt.err;
  end

  // ---------------------------------------------------------------------------
  // m_axi arbitration
  // ---------------------------------------------------------------------------

  mw_axi_mux #(
      .NumClients(NumAxiClients)
  ) u_axi_mux (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .client_req_i(axi_client_req),
      .client_rsp_o(axi_client_rsp),
      .axi_req_o   (axi_mux_req),
      .axi_rsp_i   (axi_mux_rsp)
  );

  // Register every m_axi channel at the port
  mw_axi_slice u_axi_slice (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .in_req_i (axi_mux_req),
      .in_rsp_o (axi_mux_rsp),
      .out_req_o(m_axi_req_o),
      .out_rsp_i(m_axi_rsp_i)
  );

endmodule
