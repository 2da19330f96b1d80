# Hold repair budget

# Allow hold repair up to one buffer per cell of the design
# The negative minimum input delays need several hold buffers on each path from an input,
# and the flow's default budget of 20% of the cells stopped the repair of wren_ras at
# -56.5 ps of hold slack.
set ::hold_buffer_percent 100

# Pass the budget to every timing repair of the step
if { [info procs repair_timing_helper_flow] == "" } {
  rename repair_timing_helper repair_timing_helper_flow
  proc repair_timing_helper { args } {
    repair_timing_helper_flow -max_buffer_percent $::hold_buffer_percent {*}$args
  }
}
