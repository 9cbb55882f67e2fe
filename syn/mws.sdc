# =============================================================================
# mws.sdc
# Timing constraints for both variants
# =============================================================================
# Times are in picoseconds, the unit of the standard-cell libraries.

set clock_period      3000.0
set input_delay_max   900.0
set input_delay_min   50.0
set output_delay_max  900.0
set output_delay_min  0.0

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50.0 [get_clocks clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# The units are laid out with these same figures, so the least output delay
# plus the least input delay must equal the uncertainty: an output then holds
# its value for the 50 ps that the unit it drives takes its inputs to hold.
# The reset is a data input of every flop, so it is timed like any other input.
# Layout times these delays from a register's clock pin once the tree is built
# (port_reference.tcl), with the same figures.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
