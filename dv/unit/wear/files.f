+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_ram_1p.sv
rtl/mw_wear.sv
dv/unit/wear/tb_wear.sv
