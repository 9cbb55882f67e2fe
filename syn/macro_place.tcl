# =============================================================================
# macro_place.tcl
# RAM macros in arrays by bank
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
foreach name {RF_MACRO_COUNT RF_CHANNEL_WIDTH RF_ROW_GAP} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "macro_place.tcl: $name is not set"
  }
}
set expected_count $::env(RF_MACRO_COUNT)
set channel_width  $::env(RF_CHANNEL_WIDTH)
set row_gap        $::env(RF_ROW_GAP)

# Bank, row group and column of a macro from its instance name. The shared
# memory of Malvasia-LSU names no column, so a missing one counts as column 0.
set name_pattern {g_bank\[(\d+)\].*g_group\[(\d+)\].*g_column\[(\d+)\]\.u_macro$}
if {[info exists ::env(MACRO_NAME_PATTERN)] && $::env(MACRO_NAME_PATTERN) ne ""} {
  set name_pattern $::env(MACRO_NAME_PATTERN)
}

set block [ord::get_db_block]
set dbu   [[ord::get_db_tech] getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Macros by bank, row group and column
# -----------------------------------------------------------------------------
set banks   {}
set groups  {}
set columns {}
set count   0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  incr count
  set name [string map {\\ {}} [$inst getName]]
  set column ""
  if {![regexp $name_pattern $name -> bank group column]} {
    error "macro_place.tcl: macro $name does not match $name_pattern"
  }
  if {$column eq ""} {
    set column 0
  }
  set key "$bank,$group,$column"
  if {[info exists macro($key)]} {
    error "macro_place.tcl: two macros at bank $bank, group $group, column $column"
  }
  set macro($key) $inst
  if {[info exists macro_master] && $master ne $macro_master} {
    error "macro_place.tcl: macro $name is a [$master getName]"
  }
  set macro_master $master
  foreach {list value} [list banks $bank groups $group columns $column] {
    if {[lsearch -exact [set $list] $value] < 0} {
      lappend $list $value
    }
  }
}

if {$count != $expected_count} {
  error "macro_place.tcl: found $count macros, expected $expected_count"
}

set macro_width  [$macro_master getWidth]
set macro_height [$macro_master getHeight]
set num_banks    [llength $banks]
set num_groups   [llength $groups]
set num_columns  [llength $columns]
if {$num_banks * $num_groups * $num_columns != $count} {
  error "macro_place.tcl: $count macros do not fill $num_banks banks of\
         $num_groups by $num_columns"
}
for {set bank 0} {$bank < $num_banks} {incr bank} {
  for {set group 0} {$group < $num_groups} {incr group} {
    for {set column 0} {$column < $num_columns} {incr column} {
      if {![info exists macro($bank,$group,$column)]} {
        error "macro_place.tcl: no macro at bank $bank, group $group, column $column"
      }
    }
  }
}

# -----------------------------------------------------------------------------
# Array size
# -----------------------------------------------------------------------------
proc to_dbu {microns} {
  return [expr {round($microns * $::dbu)}]
}

set stack_pitch [expr {$macro_width + [to_dbu $channel_width]}]
set row_pitch   [expr {$macro_height + [to_dbu $row_gap]}]

# The last channel is kept, for the pins of the rightmost stacks.
proc array_size {bank_columns} {
  global num_banks num_groups num_columns stack_pitch row_pitch
  set width  [expr {$bank_columns * $num_columns * $stack_pitch}]
  set rows   [expr {($num_banks / $bank_columns) * $num_groups}]
  set height [expr {$rows * $row_pitch - [to_dbu $::row_gap]}]
  return [list $width $height]
}

# Bank columns that divide the banks evenly, the squarest array wins
set bank_columns 1
set best_ratio   ""
for {set candidate 1} {$candidate <= $num_banks} {incr candidate} {
  if {$num_banks % $candidate != 0} {
    continue
  }
  lassign [array_size $candidate] width height
  set ratio [expr {abs(log(double($width) / $height))}]
  if {$best_ratio eq "" || $ratio < $best_ratio} {
    set best_ratio   $ratio
    set bank_columns $candidate
  }
}
lassign [array_size $bank_columns] array_width array_height

set core [$block getCoreArea]
set core_width  [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]
if {$array_width > $core_width || $array_height > $core_height} {
  error [format "macro_place.tcl: array of %.2f x %.2f um does not fit the core of %.2f x %.2f um" \
           [expr {double($array_width) / $dbu}] [expr {double($array_height) / $dbu}] \
           [expr {double($core_width) / $dbu}] [expr {double($core_height) / $dbu}]]
}
set origin_x [expr {[$core xMin] + ($core_width - $array_width) / 2}]
set origin_y [expr {[$core yMin] + ($core_height - $array_height) / 2}]

puts [format "Macro array: %d banks of %d x %d macros, %d bank columns, %.2f x %.2f um" \
        $num_banks $num_groups $num_columns $bank_columns \
        [expr {double($array_width) / $dbu}] [expr {double($array_height) / $dbu}]]

# -----------------------------------------------------------------------------
# Track alignment
# -----------------------------------------------------------------------------
# The signal pins are 24 nm wide at the macro edge, and the supply rails of
# the macro on M4 start 24 nm inside them, so a via dropped onto a pin breaks
# the spacing to a rail. The nearest M5 track is put 24 nm outside the pin
# edge, where a via misses the pin, so the router reaches every pin on M4 from
# the channel. The nearest M3 track is put 9 nm outside the edge, because with
# an M3 track just inside it the router drew M4 into the macro obstruction.
# Pin centres sit on M4 tracks.
proc track_grid {layer_name direction} {
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set grid  [[ord::get_db_block] findTrackGrid $layer]
  if {$direction eq "x"} {
    set coordinates [$grid getGridX]
  } else {
    set coordinates [$grid getGridY]
  }
  if {[llength $coordinates] < 2} {
    error "macro_place.tcl: no $direction tracks on $layer_name"
  }
  lassign $coordinates first second
  return [list $first [expr {$second - $first}]]
}

proc snap_up {value origin step} {
  set offset [expr {($value - $origin) % $step}]
  if {$offset == 0} {
    return $value
  }
  return [expr {$value + $step - $offset}]
}

lassign [track_grid M5 x] m5_origin m5_step
lassign [track_grid M3 x] m3_origin m3_step
lassign [track_grid M4 y] pin_origin pin_step

# First pin edge (the right edge of a mirrored macro) at or right of x that
# fits both grids
proc pin_edge {x} {
  global m5_origin m5_step m3_origin m3_step
  set m5_offset [to_dbu 0.024]
  set m3_offset [to_dbu 0.009]
  for {set edge $x} {$edge < $x + $m5_step * $m3_step} {incr edge} {
    if {($edge + $m5_offset - $m5_origin) % $m5_step == 0 &&
        ($edge + $m3_offset - $m3_origin) % $m3_step == 0} {
      return $edge
    }
  }
  error "macro_place.tcl: no pin edge fits the M3 and M5 tracks near $x"
}

set pin_centre ""
foreach mterm [$macro_master getMTerms] {
  if {[$mterm getSigType] ne "SIGNAL"} {
    continue
  }
  foreach mpin [$mterm getMPins] {
    foreach box [$mpin getGeometry] {
      if {[[$box getTechLayer] getName] ne "M4" || [$box xMin] != 0} {
        error "macro_place.tcl: pin [$mterm getName] is not on M4 at the left edge"
      }
      set centre [expr {([$box yMin] + [$box yMax]) / 2}]
      if {$pin_centre eq ""} {
        set pin_centre $centre
      } elseif {($centre - $pin_centre) % $pin_step != 0} {
        error "macro_place.tcl: pin [$mterm getName] is off the M4 track pitch"
      }
    }
  }
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# Each macro column of a bank is a stack of its row groups, mirrored (MY) so
# that its pins face the channel on its right, where the column's write data,
# mask copies and read select are placed. Bank 0 sits at the bottom left and
# banks fill each row of banks first.
for {set bank 0} {$bank < $num_banks} {incr bank} {
  set bank_column [expr {$bank % $bank_columns}]
  set bank_row    [expr {$bank / $bank_columns}]
  for {set column 0} {$column < $num_columns} {incr column} {
    set stack [expr {$bank_column * $num_columns + $column}]
    set edge [pin_edge [expr {$origin_x + $stack * $stack_pitch + $macro_width}]]
    set x    [expr {$edge - $macro_width}]
    for {set group 0} {$group < $num_groups} {incr group} {
      set row [expr {$bank_row * $num_groups + $group}]
      set y [expr {$origin_y + $row * $row_pitch}]
      set y [expr {[snap_up [expr {$y + $pin_centre}] $pin_origin $pin_step] - $pin_centre}]
      set inst $macro($bank,$group,$column)
      place_macro -macro_name [$inst getName] \
        -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
        -orientation MY -exact
    }
  }
}
