+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_ram_1p.sv
rtl/mw_ram_1r1w.sv
rtl/mw_sync.sv
rtl/mw_fifo.sv
rtl/mw_fifo_ram.sv
rtl/mw_axi_mux_arb.sv
rtl/mw_axi_mux.sv
rtl/mw_axi_slice.sv
rtl/mw_csr_cap.sv
rtl/mw_csr_axil.sv
rtl/mw_csr_regs.sv
rtl/mw_csr_window.sv
rtl/mw_csr_stats.sv
rtl/mw_csr.sv
rtl/mw_cmd_fetch.sv
rtl/mw_cmd_tags.sv
rtl/mw_cmd_decode.sv
rtl/mw_cmd_pick.sv
rtl/mw_cmd_read.sv
rtl/mw_cmd_write.sv
rtl/mw_cmd_flush.sv
rtl/mw_cmd_cq.sv
rtl/mw_cmd.sv
rtl/mw_mapc_mshr.sv
rtl/mw_mapc_wb.sv
rtl/mw_mapc_front.sv
rtl/mw_mapc_set.sv
rtl/mw_mapc_word.sv
rtl/mw_mapc.sv
rtl/mw_upd.sv
rtl/mw_blk_lists.sv
rtl/mw_blk.sv
rtl/mw_wear.sv
rtl/mw_alloc_extent.sv
rtl/mw_alloc_open.sv
rtl/mw_alloc_stream.sv
rtl/mw_alloc_issue.sv
rtl/mw_alloc_drain.sv
rtl/mw_alloc_requeue.sv
rtl/mw_alloc_slots.sv
rtl/mw_alloc_intake.sv
rtl/mw_alloc_stripe.sv
rtl/mw_alloc.sv
rtl/mw_par_wq.sv
rtl/mw_par_recon.sv
rtl/mw_par_rows.sv
rtl/mw_par_snap.sv
rtl/mw_par_axi.sv
rtl/mw_par.sv
rtl/mw_jrnl_fmt.sv
rtl/mw_jrnl_space.sv
rtl/mw_jrnl_pf.sv
rtl/mw_jrnl_wbuf.sv
rtl/mw_jrnl_ckpt_copy.sv
rtl/mw_jrnl_ckpt_walk.sv
rtl/mw_jrnl_ckpt.sv
rtl/mw_jrnl_ring.sv
rtl/mw_jrnl_append.sv
rtl/mw_jrnl_log.sv
rtl/mw_jrnl_mount_scan.sv
rtl/mw_jrnl_mount_zero.sv
rtl/mw_jrnl_mount_load.sv
rtl/mw_jrnl_erase.sv
rtl/mw_jrnl_meta.sv
rtl/mw_jrnl_mount_dir.sv
rtl/mw_jrnl_mount_clear.sv
rtl/mw_jrnl_mount_axi.sv
rtl/mw_jrnl_mount_cfg.sv
rtl/mw_jrnl_mount.sv
rtl/mw_jrnl.sv
rtl/mw_jrnl_replay_close.sv
rtl/mw_jrnl_replay_apply.sv
rtl/mw_jrnl_replay_dir.sv
rtl/mw_jrnl_replay.sv
rtl/mw_die_rr.sv
rtl/mw_die_peq.sv
rtl/mw_die_rdq.sv
rtl/mw_die_reads.sv
rtl/mw_die_beats.sv
rtl/mw_die_chan.sv
rtl/mw_die_erase.sv
rtl/mw_die.sv
rtl/mw_gc_select.sv
rtl/mw_gc_copy.sv
rtl/mw_gc_lost.sv
rtl/mw_gc_erase.sv
rtl/mw_gc_pace.sv
rtl/mw_gc_room.sv
rtl/mw_gc_seq.sv
rtl/mw_gc.sv
rtl/mw_top.sv
