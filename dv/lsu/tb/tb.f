dv/lsu/tb/mws_lsu_dpi_pkg.sv
dv/lsu/tb/mws_lsu_tb_pkg.sv
dv/lsu/tb/mws_lsu_tb_apb_bus.sv
dv/lsu/tb/mws_lsu_tb_core.sv
dv/lsu/tb/mws_lsu_tb_axi.sv
dv/lsu/tb/mws_lsu_tb_cover.sv
dv/lsu/tb/lsu_tb.sv
