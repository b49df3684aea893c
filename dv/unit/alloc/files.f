+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_ram_1r1w.sv
rtl/mw_alloc_extent.sv
rtl/mw_alloc_open.sv
rtl/mw_alloc_issue.sv
rtl/mw_alloc_drain.sv
rtl/mw_alloc_stream.sv
rtl/mw_fifo.sv
rtl/mw_alloc_requeue.sv
rtl/mw_alloc_slots.sv
rtl/mw_alloc_intake.sv
rtl/mw_alloc_stripe.sv
rtl/mw_alloc.sv
dv/unit/alloc/tb_alloc.sv
