# Post-synthesis timing at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl

# Load the synthesized netlist
puts "sta: loading $::env(DESIGN_NAME) with the WC and BC libraries"
load_design 1_synth.odb 1_synth.sdc

# Skip recovery and removal checks, because the reset nets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Split the paths by kind
group_path -name input -from [all_inputs]
group_path -name output -to [all_outputs]

# Count the cells on a path, launching register excluded
proc path_levels { path_end } {
  set levels 0
  foreach pin [[$path_end path] pins] {
    if { ![get_property $pin is_port] && [get_property $pin direction] == "output" } {
      incr levels
    }
  }
  if { ![get_property [get_property $path_end startpoint] is_port] } {
    incr levels -1
  }
  return $levels
}

set report_file $::env(SYN_REPORT_DIR)/timing.rpt
set summary_file $::env(SYN_REPORT_DIR)/summary.txt

# Write the worst paths
puts "sta: writing $report_file"
report_checks -corner WC -path_delay max -group_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_file
report_checks -corner WC -path_delay max -group_path_count 40 -endpoint_path_count 1 \
  -format end >> $report_file
report_checks -corner BC -path_delay min -group_path_count 1 -digits 1 >> $report_file

# Summarize the design
set summary [open $summary_file w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "cells [llength [get_cells *]]"
set macros [llength [get_cells -filter is_memory==1]]
puts $summary "flops [expr { [llength [all_registers -edge_triggered]] - $macros }]"
puts $summary "macros $macros"
puts $summary "area_um2 [sta::format_area [rsz::design_area] 1]"
puts $summary "tns_ps [sta::format_time [sta::total_negative_slack_cmd max] 1]"

# Describe the worst path of each group
set worst ""
foreach group {clk_i input output} {
  foreach path_end [find_timing_paths -corner WC -path_delay max -group_path_count 1 \
    -path_group $group] {
    set slack [$path_end slack]
    if { $worst == "" || $slack < $worst } {
      set worst $slack
    }
    puts $summary [format "%s slack_ps %s levels %d from %s to %s" $group \
      [sta::format_time $slack 1] [path_levels $path_end] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}
puts $summary "wns_wc_ps [sta::format_time $worst 1]"
close $summary

# Check the paths between the tile's units
if { $::env(DESIGN_NAME) == "wren_tile" } {
  source [file join [file dirname [info script]] units.tcl]
}
puts "sta: summary"
puts [exec cat $summary_file]
