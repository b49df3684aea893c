+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_jrnl_log.sv
dv/unit/jrnl_log/tb_jrnl_log.sv
