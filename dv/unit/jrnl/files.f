+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_jrnl_fmt.sv
rtl/mw_jrnl_space.sv
rtl/mw_jrnl_pf.sv
rtl/mw_jrnl.sv
dv/unit/jrnl/tb_jrnl.sv
