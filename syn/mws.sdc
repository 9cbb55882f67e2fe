# =============================================================================
# mws.sdc
# Timing constraints for both variants
# =============================================================================
# Times are in picoseconds, the unit of the standard-cell libraries.

set clock_period      3000.0
set input_delay_max   900.0
set input_delay_min   50.0
set output_delay_max  900.0
set output_delay_min  50.0

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50.0 [get_clocks clk]

# Port delays count from a virtual clock of the same period. The system drives
# and samples the block from registers on a tree balanced to the registers of
# the block, so after clock tree synthesis the layout flow gives this clock the
# latency of the block's own registers at each corner. Against the ideal clock
# at the port, the 50 ps hold budget would be lost to the tree's latency.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 50.0 [get_clocks clk_io]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# The reset is a data input of every flop, so it is timed like any other input.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk_io $data_inputs
set_input_delay  -min $input_delay_min  -clock clk_io $data_inputs
set_output_delay -max $output_delay_max -clock clk_io [all_outputs]
set_output_delay -min $output_delay_min -clock clk_io [all_outputs]
