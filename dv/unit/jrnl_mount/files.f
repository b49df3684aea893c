+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_fifo.sv
rtl/mw_ram_1r1w.sv
rtl/mw_fifo_ram.sv
rtl/mw_jrnl_mount_scan.sv
rtl/mw_jrnl_mount_zero.sv
rtl/mw_jrnl_mount_load.sv
rtl/mw_jrnl_erase.sv
rtl/mw_jrnl_mount_dir.sv
rtl/mw_jrnl_mount_clear.sv
rtl/mw_jrnl_mount_axi.sv
rtl/mw_jrnl_mount_cfg.sv
rtl/mw_jrnl_mount.sv
dv/unit/jrnl_mount/tb_jrnl_mount.sv
