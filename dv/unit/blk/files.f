+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_ram_1p.sv
rtl/mw_ram_1r1w.sv
rtl/mw_fifo.sv
rtl/mw_blk_lists.sv
rtl/mw_blk.sv
dv/unit/blk/tb_blk.sv
