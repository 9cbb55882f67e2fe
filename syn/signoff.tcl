# =============================================================================
# signoff.tcl
# Sign-off figures of the finished layout
# =============================================================================
# Sourced after the final report, on the extracted design. The report is read
# by check_layout.py, so its line forms are fixed.

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]

# -----------------------------------------------------------------------------
# Timing by corner
# -----------------------------------------------------------------------------
puts $signoff "section timing"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $signoff [format "timing %s %s worst %s total %s" $corner $check \
      [sta::format_time $worst 2] [sta::format_time $total 2]]
  }

  set paths [file join $::env(REPORTS_DIR) 6_signoff_paths_$corner.rpt]
  report_checks -path_delay max -scenes $corner -group_path_count 5 \
    -fields {slew cap fanout} > $paths
  report_checks -path_delay min -scenes $corner -group_path_count 5 \
    -fields {slew cap fanout} >> $paths
}
puts $signoff [format "violations setup %d hold %d" \
  [sta::endpoint_violation_count max] [sta::endpoint_violation_count min]]

# -----------------------------------------------------------------------------
# Gaps in the constraints
# -----------------------------------------------------------------------------
# A path that no check times has no slack to fail, so each check of the timer
# for such gaps is run on its own and written as 1 where it found one and 0
# where it found none: registers without a clock, endpoints without a timing
# check, combinational loops, derived clocks without a source, ports without a
# minimum or maximum delay and registers with more than one clock. The check
# returns 1 when it finds nothing and warns with a count for each gap, which
# goes to 6_signoff_gaps.rpt.
puts $signoff "section constraints"
set gaps_file [file join $::env(REPORTS_DIR) 6_signoff_gaps.rpt]
close [open $gaps_file w]
foreach check {no_clock unconstrained_endpoints loops generated_clocks
               no_input_delay no_output_delay multiple_clock} {
  set clean [check_setup -verbose -$check >> $gaps_file]
  puts $signoff [format "gap %s %d" $check [expr {$clean ? 0 : 1}]]
}

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is counted as unrouted.
puts $signoff "section nets"
set signal_nets 0
set unrouted_nets {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted_nets [$net getName]
  }
}
puts $signoff [format "nets signal %d unrouted %d" $signal_nets [llength $unrouted_nets]]
# The router's own test also finds a net whose wire leaves one of its pins
# unjoined, which the count above does not.
puts $signoff [format "routed design %d" [expr {[design_is_routed -verbose] ? 1 : 0}]]
foreach name [lrange $unrouted_nets 0 19] {
  puts $signoff "unrouted $name"
}

# -----------------------------------------------------------------------------
# Ports and constraints
# -----------------------------------------------------------------------------
puts $signoff "section ports"
foreach port [[ord::get_db_block] getBTerms] {
  if {[$port getSigType] in {POWER GROUND}} {
    continue
  }
  puts $signoff [format "port %s %s" [string tolower [$port getIoType]] [$port getName]]
}
write_sdc -no_timestamp [file join $::env(REPORTS_DIR) 6_signoff.sdc]

# -----------------------------------------------------------------------------
# Design rules
# -----------------------------------------------------------------------------
# The router leaves its report empty when it ends clean, so the final design is
# checked again here and the count is written as a line of its own.
puts $signoff "section drc"
set drc_file [file join $::env(REPORTS_DIR) 6_drc.rpt]
file delete -force $drc_file
drt::check_drc -output_file $drc_file
if {[file exists $drc_file]} {
  set drc [open $drc_file r]
  set drc_count [regexp -all -line -nocase {^\s*violation type} [read $drc]]
  close $drc
  puts $signoff "drc violations $drc_count"
} else {
  puts $signoff "drc no report"
}

puts $signoff "section end"
close $signoff
