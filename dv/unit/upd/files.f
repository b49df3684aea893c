+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_upd_fifo.sv
rtl/mw_upd.sv
dv/unit/upd/tb_upd.sv
