# =============================================================================
# synth.tcl
# gatesyn script: one block at the slow corner
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
set opt(top)      ""
set opt(files)    ""
set opt(sdc)      ""
set opt(out)      ""
set opt(threads)  1
set opt(reset)    ""
set opt(effort)   medium
set opt(goal)     balanced
set opt(lib)      {}
set opt(dont_use) {}
set opt(stages)   ""
set opt(keep)     {}

foreach {name value} $argv {
    set key [string trimleft $name -]
    if {![info exists opt($key)]} {
        error "unknown argument $name"
    }
    if {$key in {lib dont_use keep}} {
        lappend opt($key) $value
    } else {
        set opt($key) $value
    }
}

foreach key {top files sdc out} {
    if {$opt($key) eq ""} {
        error "missing -$key"
    }
}
if {[llength $opt(lib)] == 0} {
    error "missing -lib"
}

file mkdir $opt(out)

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
# Nested lists count from the current folder, as the simulator and lint read them.
proc list_sources {path} {
    set sources {}
    set channel [open $path r]
    set words {}
    foreach line [split [read $channel] \n] {
        regsub {(//|#).*$} $line {} line
        lappend words {*}$line
    }
    close $channel

    for {set i 0} {$i < [llength $words]} {incr i} {
        set word [lindex $words $i]
        if {$word eq "-f"} {
            incr i
            lappend sources {*}[list_sources [lindex $words $i]]
        } else {
            lappend sources $word
        }
    }
    return $sources
}

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------
# The first library sets the time unit, so the macro library must come last.
foreach lib $opt(lib) {
    read_liberty $lib
}
if {[llength $opt(dont_use)] > 0} {
    set_dont_use $opt(dont_use)
}

set_thread_count $opt(threads)
set_design_rules -same_polarity

if {$opt(reset) ne ""} {
    set_reset_inputs $opt(reset)
}

# Units named by -keep stay modules of the netlist, each built where it stands
# with the times of the whole design and the ports of its text, so that each
# can be laid out and proved on its own.
if {[llength $opt(keep)] > 0} {
    set_keep_hierarchy -in_place $opt(keep)
}

read_rtl -top $opt(top) {*}[list_sources $opt(files)]
read_sdc $opt(sdc)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The stages guide the equivalence check and leave the netlist as it is.
set stage_args {}
if {$opt(stages) ne ""} {
    set stage_args [list -stages $opt(stages)]
}
synthesize -effort $opt(effort) -goal $opt(goal) {*}$stage_args

write_netlist $opt(out)/$opt(top).v
report_cell_usage             > $opt(out)/cells.txt
report_results                > $opt(out)/results.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_check_types            > $opt(out)/design_rules.txt

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------
set macros {}
set flops  {}
foreach cell [all_registers -cells] {
    if {[get_property $cell is_macro]} {
        lappend macros $cell
    } else {
        lappend flops $cell
    }
}

set flop_clocks [get_pins -of_objects $flops -filter "name==CLK"]
set flop_data   [get_pins -of_objects $flops -filter "direction==input && name!=CLK"]
set inputs      [all_inputs -no_clocks]
set outputs     [all_outputs]

set groups {}
lappend groups reg2reg   [list -from $flop_clocks -to $flop_data]
lappend groups in2reg    [list -from $inputs -to $flop_data]
lappend groups reg2out   [list -from $flop_clocks -to $outputs]
lappend groups in2out    [list -from $inputs -to $outputs]
# The register file macros read on rclk, the shared-memory macros on clk.
if {[llength $macros] > 0} {
    set macro_reads [get_pins -of_objects $macros -filter "name==rclk || name==clk"]
    set macro_pins  [get_pins -of_objects $macros \
                         -filter "direction==input && name!=rclk && name!=wclk && name!=clk"]
    lappend groups to_macro   [list -to $macro_pins]
    lappend groups macro2reg  [list -from $macro_reads -to $flop_data]
    lappend groups macro2out  [list -from $macro_reads -to $outputs]
}

proc read_text {file} {
    set channel [open $file r]
    set text [read $channel]
    close $channel
    return $text
}

proc worst_of {file} {
    if {[regexp {slack ([-0-9.]+)} [read_text $file] -> slack]} {
        return $slack
    }
    return none
}

proc count_ends {file} {
    return [regexp -all -line {^Endpoint } [read_text $file]]
}

set summary [open $opt(out)/groups.txt w]
puts $summary [format "%-10s %12s %8s" group worst_slack failing]
foreach {name selection} $groups {
    report_checks {*}$selection -path_count 1 > $opt(out)/path_$name.txt
    report_checks {*}$selection -path_count 100000 -slack_max 0 -format end > $opt(out)/ends_$name.txt
    set slack [worst_of $opt(out)/path_$name.txt]
    set count [count_ends $opt(out)/ends_$name.txt]
    puts $summary [format "%-10s %12s %8d" $name $slack $count]
}
close $summary

# -----------------------------------------------------------------------------
# Ends by unit
# -----------------------------------------------------------------------------
# Ends are sorted by the instance below the core, so u_core.u_dispatch.x[3]
# counts for u_dispatch, with either separator of the kept modules. The units
# of Malvasia-LSU sit right below its top (u_tracker.x[3]). Macro pins count
# for their unit.
proc unit_of {name} {
    set parts [split $name ./]
    if {[lindex $parts 0] eq "u_core" && [llength $parts] > 2} {
        return [lindex $parts 1]
    }
    if {[llength $parts] > 1} {
        return [lindex $parts 0]
    }
    return port
}

set ends [concat $flop_data $outputs]
if {[llength $macros] > 0} {
    lappend ends {*}$macro_pins
}

array set counted {}
array set failing {}
array set worst {}
array set unit_ends {}
foreach pin $ends {
    set slack [get_property $pin slack_max]
    set unit [unit_of [get_full_name $pin]]
    incr counted($unit)
    lappend unit_ends($unit) $pin
    if {![info exists failing($unit)]} {
        set failing($unit) 0
    }
    if {$slack eq "" || $slack eq "INF"} {
        continue
    }
    if {$slack < 0} {
        incr failing($unit)
    }
    if {![info exists worst($unit)] || $slack < $worst($unit)} {
        set worst($unit) $slack
    }
}

set summary [open $opt(out)/units.txt w]
puts $summary [format "%-18s %8s %8s %12s" unit ends failing worst_slack]
foreach unit [lsort [array names counted]] {
    set slack [expr {[info exists worst($unit)] ? [format %.1f $worst($unit)] : "none"}]
    puts $summary [format "%-18s %8d %8d %12s" $unit $counted($unit) $failing($unit) $slack]
}
close $summary

# Worst path into each failing unit
foreach unit [array names failing] {
    if {$failing($unit) == 0} {
        continue
    }
    report_checks -to $unit_ends($unit) -path_count 1 > $opt(out)/unit_$unit.txt
    report_checks -to $unit_ends($unit) -path_count 100000 -slack_max 0 -format end >> $opt(out)/unit_$unit.txt
}
