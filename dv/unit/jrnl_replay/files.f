+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_fifo.sv
rtl/mw_ram_1r1w.sv
rtl/mw_fifo_ram.sv
rtl/mw_jrnl_replay_close.sv
rtl/mw_jrnl_replay_apply.sv
rtl/mw_jrnl_replay_dir.sv
rtl/mw_jrnl_replay.sv
dv/unit/jrnl_replay/tb_jrnl_replay.sv
