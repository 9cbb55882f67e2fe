// =============================================================================
// tb.vlt
// Lint waivers for the testbench
// =============================================================================

`verilator_config

// Testbench processes update their own bookkeeping with blocking assignments
// and drive the block with non-blocking ones.
lint_off -rule BLKSEQ -file "*dv/tb/*"

// The top module is named tb to match the simulator command line.
lint_off -rule DECLFILENAME -file "*dv/tb/tb_top.sv" -match "*MODULE name: 'tb'*"

// The random source class lives in the testbench package.
lint_off -rule DECLFILENAME -file "*dv/tb/mws_tb_pkg.sv" -match "*CLASS name: 'mws_tb_rng'*"

// Warp, register and slot numbers are kept as int in the pool shadow, as the
// model passes them, so only their low bits index the arrays.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/mws_tb_pool_check.sv" -match "*Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/mws_tb_collector_check.sv" -match "*Bits of *"
