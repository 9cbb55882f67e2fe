# =============================================================================
# hold_repair.tcl
# Second hold repair with a raised buffer cap
# =============================================================================
# Sourced after the flow's own repair behind the clock tree, for the blocks
# that syn/config.mk names. The flow passes no buffer cap to repair_timing, so
# hold repair stops at the default cap of 20 % of the cells. A block that holds
# nearly every register through a feedback mux needs more, because most of its
# ends take a hold buffer.

if {![info exists ::env(MWS_HOLD_BUFFER_PERCENT)] || $::env(MWS_HOLD_BUFFER_PERCENT) eq ""} {
  error "hold_repair.tcl: MWS_HOLD_BUFFER_PERCENT is not set"
}

estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(MWS_HOLD_BUFFER_PERCENT) -verbose

detailed_placement
check_placement -verbose
