+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_fifo.sv
rtl/mw_ram_1r1w.sv
rtl/mw_fifo_ram.sv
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
rtl/mw_jrnl_mount.sv
rtl/mw_jrnl.sv
dv/unit/jrnl/tb_jrnl.sv
