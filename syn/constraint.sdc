# Tile clock and port timing

set clk_period 2500
set input_delay_max 500
set input_delay_min 200
set output_delay_max 500
set output_delay_min 50

# Define the clock
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Time the ports from a flop of this block's own clock tree
# Every unit sits on the tile's one clock tree, so a neighbouring unit's flop sees about the
# same insertion delay as this block's flops. Counting port delays from the ideal edge instead
# would ask for hold buffers on every input of a unit whose own tree is deep (wren_l2s, whose
# macros spread its flops, has about 600 ps) and would leave output hold unchecked. Before
# clock tree synthesis the reference arrives at 0, as the ideal edge does.
set port_reference [lindex [all_registers -clock_pins] 0]

# Constrain every other port
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk_i -reference_pin $port_reference $data_inputs
set_input_delay -min $input_delay_min -clock clk_i -reference_pin $port_reference $data_inputs
set_output_delay -max $output_delay_max -clock clk_i -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i -reference_pin $port_reference [all_outputs]
