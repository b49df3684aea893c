+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_fifo.sv
rtl/mw_jrnl_close.sv
rtl/mw_jrnl_replay.sv
dv/unit/replay/tb_replay.sv
