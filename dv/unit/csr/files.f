+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_csr_cap.sv
rtl/mw_csr_axil.sv
rtl/mw_csr_regs.sv
rtl/mw_csr_window.sv
rtl/mw_csr_stats.sv
rtl/mw_csr.sv
dv/unit/csr/tb_csr.sv
