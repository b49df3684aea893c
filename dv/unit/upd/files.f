+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_fifo.sv
rtl/mw_upd.sv
dv/unit/upd/tb_upd.sv
