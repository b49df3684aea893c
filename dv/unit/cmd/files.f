+incdir+rtl
rtl/mw_pkg.sv
rtl/mw_ram_1r1w.sv
rtl/mw_fifo.sv
rtl/mw_cmd_pick.sv
rtl/mw_cmd_fetch.sv
rtl/mw_cmd_decode.sv
rtl/mw_cmd_tags.sv
rtl/mw_cmd_read.sv
rtl/mw_cmd_write.sv
rtl/mw_cmd_flush.sv
rtl/mw_cmd_cq.sv
rtl/mw_cmd.sv
dv/unit/cmd/tb_cmd.sv
