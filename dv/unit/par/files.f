+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_ram_1r1w.sv
rtl/mw_fifo.sv
rtl/mw_par_wq.sv
rtl/mw_par_recon.sv
rtl/mw_par_rows.sv
rtl/mw_par_snap.sv
rtl/mw_par_axi.sv
rtl/mw_par.sv
dv/unit/par/tb_par.sv
