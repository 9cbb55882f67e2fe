dv/tb/mws_dpi_pkg.sv
dv/tb/mws_tb_pkg.sv
dv/tb/mws_tb_apb_bus.sv
dv/tb/mws_tb_dispatcher.sv
dv/tb/mws_tb_done_sink.sv
dv/tb/mws_tb_icache.sv
dv/tb/mws_tb_alu.sv
dv/tb/mws_tb_sfu.sv
dv/tb/mws_tb_lsu.sv
dv/tb/mws_tb_trace_monitor.sv
dv/tb/mws_tb_port_monitor.sv
dv/tb/mws_tb_fault_service.sv
dv/tb/mws_tb_protocol_check.sv
dv/tb/mws_tb_invariant_check.sv
dv/tb/mws_tb_pool_check.sv
dv/tb/mws_tb_collector_check.sv
dv/tb/mws_tb_perf.sv
dv/tb/mws_tb_meet_monitor.sv
dv/tb/mws_tb_order_monitor.sv
dv/tb/mws_tb_status_monitor.sv
dv/tb/tb_top.sv
