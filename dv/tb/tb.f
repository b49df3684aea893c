+incdir+dv/tb
+incdir+dv/tests
dv/tb/tb_pkg.sv
dv/tb/tb_host_if.sv
dv/tb/tb_host_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_channel.sv
dv/tb/tb_top.sv
dv/model/mw_mem.c
dv/model/mw_model.c
dv/model/mw_sbt.c
dv/model/mw_fault.c
