+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_ram_1p.sv
rtl/mw_ram_1r1w.sv
rtl/mw_sync.sv
rtl/mw_axi_mux.sv
rtl/mw_csr.sv
rtl/mw_cmd.sv
rtl/mw_mapc.sv
rtl/mw_upd.sv
rtl/mw_blk.sv
rtl/mw_wear.sv
rtl/mw_alloc.sv
rtl/mw_par.sv
rtl/mw_jrnl.sv
rtl/mw_die.sv
rtl/mw_top.sv
