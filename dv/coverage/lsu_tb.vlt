// =============================================================================
// lsu_tb.vlt
// Coverage build settings of the LSU testbench
// =============================================================================

`verilator_config

// Testbench code is left out of the line and branch points, which keeps the
// build smaller. The cover monitor keeps its cover points.
coverage_off -file "*dv/lsu/tb/lsu_tb.sv"
coverage_off -file "*dv/lsu/tb/mws_lsu_tb_axi.sv"
coverage_off -file "*dv/lsu/tb/mws_lsu_tb_core.sv"
coverage_off -file "*dv/lsu/tb/mws_lsu_tb_pkg.sv"
coverage_off -file "*dv/lsu/tb/mws_lsu_tb_apb_bus.sv"
coverage_off -file "*dv/lsu/tb/mws_lsu_dpi_pkg.sv"

// Testbench processes keep their bookkeeping in blocking assignments.
lint_off -rule BLKSEQ -file "*dv/lsu/tb/*"
