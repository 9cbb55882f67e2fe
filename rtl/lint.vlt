// =============================================================================
// lint.vlt
// Lint waivers for the shipped builds
// =============================================================================
`verilator_config

// The package also holds opcode, compare and counter constants for the
// testbench and the register header, so the RTL does not read every one.
lint_off -rule UNUSEDPARAM -file "*mws_pkg.sv"

// The verification view is driven for testbench monitors only.
lint_off -rule UNUSEDSIGNAL -file "*mws_trace_if.sv"

// The Malvasia-LSU package also holds register constants for the testbench and
// the register header.
lint_off -rule UNUSEDPARAM -file "*mws_lsu_pkg.sv"
