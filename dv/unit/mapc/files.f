+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_ram_1p.sv
rtl/mw_ram_1r1w.sv
rtl/mw_fifo.sv
rtl/mw_mapc_wb.sv
rtl/mw_mapc_mshr.sv
rtl/mw_mapc_front.sv
rtl/mw_mapc_set.sv
rtl/mw_mapc_word.sv
rtl/mw_mapc.sv
dv/unit/mapc/tb_mapc.sv
