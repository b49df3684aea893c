+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_fifo.sv
rtl/mw_ram_1r1w.sv
rtl/mw_die_rr.sv
rtl/mw_die_peq.sv
rtl/mw_die_rdq.sv
rtl/mw_die_reads.sv
rtl/mw_die_beats.sv
rtl/mw_die_chan.sv
rtl/mw_die_erase.sv
rtl/mw_die.sv
dv/unit/die/tb_die.sv
