# Tile clock and port timing

# Clock of 400 MHz
set clk_period 2500

# A fifth of the period for a neighbour's launch, logic and wire, as the paths between
# units are checked whole in the tile
set input_delay_max 500
set output_delay_max 500

# Fastest flop clock-to-Q at BC, DFFHQNx1 at 5 ps clock slew and 0.72 fF (32.2 ps), rounded down
set neighbour_clock_to_q 30

# Shortest wire to a neighbour, which may place its flop against the shared boundary
set neighbour_wire 0

# Skew between two units on the tile's 600 ps tree, the 16% that wren_ras's tree shows at BC
set tile_skew 100

# Skew between the trees of two tiles, which share no branch, so the skew of each adds
set ring_skew 200

# Define the clock
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Time the ports from a flop of this block's own clock tree
# Every unit sits on the tile's one clock tree, so a neighbouring unit's flop sees about the
# same insertion delay as this block's flops, less the skew of that tree. Counting port
# delays from the ideal edge instead would ask for hold buffers on every input of a unit whose
# own tree is deep (wren_l2s, whose macros spread its flops, has about 600 ps). Before clock
# tree synthesis the reference arrives at 0, as the ideal edge does.
set port_reference [lindex [all_registers -clock_pins] 0]

# Split the hold window of each boundary between its two sides
# The sender holds each output for the clock-to-Q and wire that the receiver counts on, and the
# receiver's own paths cover the skew and its hold time.
set output_delay_min [expr { -($neighbour_clock_to_q + $neighbour_wire) }]
set input_delay_min [expr { $neighbour_clock_to_q + $neighbour_wire - $tile_skew }]
set ring_input_delay_min [expr { $neighbour_clock_to_q + $neighbour_wire - $ring_skew }]

# Constrain every other port
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk_i -reference_pin $port_reference $data_inputs
set_input_delay -min $input_delay_min -clock clk_i -reference_pin $port_reference $data_inputs
set_output_delay -max $output_delay_max -clock clk_i -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i -reference_pin $port_reference [all_outputs]

# Give the ring's inputs the skew of two trees
set ring_inputs [get_ports -quiet {ring_in_i* ring_out_credit_i* up_link_ready_i down_link_ready_i}]
if { [llength $ring_inputs] > 0 } {
  set_input_delay -min $ring_input_delay_min -clock clk_i -reference_pin $port_reference \
    $ring_inputs
}
