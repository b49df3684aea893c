+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_fifo.sv
rtl/mw_axi_mux_arb.sv
rtl/mw_axi_mux.sv
rtl/mw_axi_slice.sv
dv/unit/axi_mux/tb_axi_mux.sv
