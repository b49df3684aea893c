+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_ram_1p.sv
rtl/mw_ram_1r1w.sv
rtl/mw_fifo.sv
rtl/mw_gc_share.sv
rtl/mw_gc_select.sv
rtl/mw_gc_copy.sv
rtl/mw_gc_lost.sv
rtl/mw_gc_erase.sv
rtl/mw_gc_pace.sv
rtl/mw_gc_room.sv
rtl/mw_gc_seq.sv
rtl/mw_gc.sv
dv/unit/gc/tb_gc.sv
