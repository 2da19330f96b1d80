# Paths between the units of the tile

# A unit is an instance of the top whose module was kept through synthesis. The top's own
# cells and the small modules flattened into it count as the tile. A path through a unit
# enters it from another unit or the tile and leaves it again, so it crosses at least two
# unit boundaries, and it must have unit_margin of slack.
set unit_margin 200.0

# Name the unit of a pin
proc pin_unit { pin_name } {
  global unit_names
  set cell [string range $pin_name 0 [expr { [string last "/" $pin_name] - 1 }]]
  set instance [lindex [split [lindex [split $cell "/"] 0] "."] 0]
  if { [dict exists $unit_names $instance] } {
    return $instance
  }
  return "tile"
}

# Describe a path by its slack, levels and the units it passes
proc unit_path { path_end } {
  set start [get_property $path_end startpoint]
  set start_name [get_full_name $start]
  set names {}
  set levels 0
  foreach pin [[$path_end path] pins] {
    set name [get_full_name $pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] == "output" } {
      incr levels
    }
    set names [linsert $names 0 $name]
    if { $name == $start_name } {
      break
    }
  }
  if { ![get_property $start is_port] } {
    incr levels -1
  }
  set units {}
  foreach name $names {
    set unit [pin_unit $name]
    if { $unit != [lindex $units end] } {
      lappend units $unit
    }
  }
  return [list [$path_end slack] $units [format "slack_ps %s levels %d units %s from %s to %s" \
    [sta::format_time [$path_end slack] 1] $levels [join $units ">"] $start_name \
    [get_full_name [get_property $path_end endpoint]]]]
}

# Collect the units from the cells inside kept modules
set unit_names [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if { [string first "/" $name] >= 0 } {
    dict set unit_names [lindex [split [lindex [split $name "/"] 0] "."] 0] 1
  }
}
set units [lsort [dict keys $unit_names]]
if { [llength $units] < 2 } {
  error "units: found [llength $units] units in $::env(DESIGN_NAME)"
}

# Leave out the clock nets, which every path passes on its way to the launching flop
set clock_nets [dict create]
foreach clock [get_clocks *] {
  foreach source [get_property $clock sources] {
    foreach net [get_nets -quiet [get_full_name $source]] {
      dict set clock_nets [get_full_name $net] 1
    }
  }
}
if { [dict size $clock_nets] == 0 } {
  error "units: no clock net found"
}

# Find the pins where a net enters a unit, by the unit that drives the net
puts "sta: finding the nets between [llength $units] units: [join $units { }]"
set entries [dict create]
set exits [dict create]
foreach net [get_nets *] {
  if { [dict exists $clock_nets [get_full_name $net]] } {
    continue
  }
  set driver ""
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if { [get_property $pin direction] == "output" } {
      set driver [pin_unit [get_full_name $pin]]
    } else {
      lappend loads $pin
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if { [get_property $port direction] == "input" } {
      set driver "tile"
    }
  }
  if { $driver == "" } {
    continue
  }
  foreach pin $loads {
    set unit [pin_unit [get_full_name $pin]]
    if { $unit != $driver } {
      dict lappend entries $unit $pin
      dict lappend exits $driver $pin
    }
  }
}
puts "sta: [llength [concat {*}[dict values $entries]]] pins where a net enters another unit"

set units_file $::env(SYN_REPORT_DIR)/units.rpt
set report [open $units_file w]
set registers [all_registers]

# Report the worst paths into each unit, by start and end unit
puts "sta: writing $units_file"
puts $report "Worst register to register path between units, by start and end unit"
set pairs [dict create]
foreach unit [concat $units tile] {
  if { ![dict exists $entries $unit] } {
    continue
  }
  foreach path_end [find_timing_paths -corner WC -path_delay max -from $registers \
    -to $registers -through [dict get $entries $unit] -group_path_count 50 \
    -endpoint_path_count 1] {
    lassign [unit_path $path_end] slack path_units line
    set pair "[lindex $path_units 0]>[lindex $path_units end]"
    if { ![dict exists $pairs $pair] || $slack < [lindex [dict get $pairs $pair] 0] } {
      dict set pairs $pair [list $slack $line]
    }
  }
}
set cross_line "none"
foreach pair [lsort -real -index 1 [lmap {pair value} $pairs { list $pair [lindex $value 0] }]] {
  set line [lindex [dict get $pairs [lindex $pair 0]] 1]
  if { $cross_line == "none" } {
    set cross_line $line
  }
  puts $report "[lindex $pair 0] $line"
}

# Report the worst path through each unit and count the endpoints below the margin
puts $report ""
puts $report "Worst register to register path through each unit"
set through_worst ""
set through_line "none"
set failing 0
foreach unit $units {
  if { ![dict exists $entries $unit] || ![dict exists $exits $unit] } {
    puts $report "$unit no path"
    continue
  }
  set through_in [dict get $entries $unit]
  set through_out [dict get $exits $unit]
  set path_ends [find_timing_paths -corner WC -path_delay max -from $registers -to $registers \
    -through $through_in -through $through_out -group_path_count 1 -endpoint_path_count 1]
  if { [llength $path_ends] == 0 } {
    puts $report "$unit no path"
    continue
  }
  lassign [unit_path [lindex $path_ends 0]] slack path_units line
  set short [llength [find_timing_paths -corner WC -path_delay max -from $registers \
    -to $registers -through $through_in -through $through_out -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max $unit_margin]]
  incr failing $short
  puts $report "$unit endpoints_below_margin $short $line"
  if { $through_worst == "" || $slack < $through_worst } {
    set through_worst $slack
    set through_line $line
  }
}
close $report

# Add the worst paths and the verdict to the summary
set summary [open $summary_file a]
puts $summary "between_units $cross_line"
puts $summary "through_unit $through_line"
if { $through_worst == "" } {
  puts $summary "unit_check FAIL no path through a unit was found"
} elseif { $failing > 0 } {
  puts $summary "unit_check FAIL $failing endpoints below $unit_margin ps on paths through a unit"
} else {
  puts $summary "unit_check PASS every path through a unit has $unit_margin ps or more"
}
close $summary
