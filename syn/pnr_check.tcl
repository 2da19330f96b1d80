# Routed design checks

source $::env(SCRIPTS_DIR)/load.tcl

# Load the routed design
puts "pnr: loading the routed $::env(DESIGN_NAME)"
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

set report_dir $::env(PNR_REPORT_DIR)
set summary_file $report_dir/summary.txt
set timing_file $report_dir/timing.rpt

# Extract parasitics from the routed wires
puts "pnr: extracting parasitics"
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $report_dir/$::env(DESIGN_NAME).spef
read_spef $report_dir/$::env(DESIGN_NAME).spef

set block [ord::get_db_block]
set summary [open $summary_file w]
puts $summary "design $::env(DESIGN_NAME)"

# Count the nets with pins but no wire
puts "pnr: counting unrouted nets"
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } {
      puts "pnr: unrouted net [$net getName]"
    }
  }
}
puts $summary "nets $nets"
puts $summary "unrouted_nets $unrouted"

# Count the cells, leaving out fill, tap and decap cells
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
    incr cells
  } elseif { [$master isCore] && ![$master isFiller] && [$master getType] != "CORE_WELLTAP"
    && ![string match DECAP* [$master getName]] && ![string match TAPCELL* [$master getName]] } {
    incr cells
  }
}
puts $summary "cells $cells"
puts $summary "macros $macros"

# Area and utilization of the core
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
set design_area_um2 [sta::format_area [rsz::design_area] 1]
puts $summary [format "core_um2 %.1f" $core_area]
puts $summary [format "area_um2 %.1f" $design_area_um2]
puts $summary [format "utilization_pct %.1f" [expr { 100.0 * $design_area_um2 / $core_area }]]

# Worst setup and hold slack at each corner
puts "pnr: timing at the corners"
set report [open $timing_file w]
close $report
foreach corner {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set worst ""
    foreach path_end [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1] {
      set slack [$path_end slack]
      if { $worst == "" || $slack < $worst } {
        set worst $slack
      }
    }
    if { $worst == "" } {
      puts "pnr: no $kind path at $corner"
      continue
    }
    puts $summary "${kind}_[string tolower $corner]_ps [sta::format_time $worst 1]"
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -fields {fanout cap slew} -digits 1 >> $timing_file
    report_checks -corner $corner -path_delay $delay -group_path_count 20 -endpoint_path_count 1 \
      -format end >> $timing_file
  }
}

# Range of the clock tree's insertion delay at each corner
# The port skew budget rests on the spread of a unit's own tree, so each run reports it.
puts "pnr: clock insertion delay at the corners"
foreach corner {WC BC} {
  set earliest ""
  set latest ""
  foreach path_end [find_timing_paths -corner $corner -path_delay min -to [all_registers -data_pins] \
    -group_path_count 1000000 -endpoint_path_count 1] {
    set latency [$path_end target_clk_delay]
    if { $earliest == "" || $latency < $earliest } {
      set earliest $latency
    }
    if { $latest == "" || $latency > $latest } {
      set latest $latency
    }
  }
  if { $earliest == "" } {
    puts "pnr: no register at $corner"
    continue
  }
  puts $summary "clock_min_[string tolower $corner]_ps [sta::format_time $earliest 1]"
  puts $summary "clock_max_[string tolower $corner]_ps [sta::format_time $latest 1]"
}
close $summary
puts "pnr: summary in $summary_file"
puts [exec cat $summary_file]
