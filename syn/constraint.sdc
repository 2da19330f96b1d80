# Tile clock and port timing

set clk_period 2500
set input_delay_max 500
set output_delay_max 500
set output_delay_min 50

# Count the neighbour's clock tree in the minimum input delay
# Port delays count from the ideal clock edge, but after clock tree synthesis
# the flops of a block see 70 to 250 ps of insertion delay. The minimum input
# delay stands for a neighbouring flop behind a tree like this one plus its
# clock-to-Q, so hold at the inputs is checked as it would be in the tile.
set input_delay_min 200

# Define the clock
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Constrain every other port
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk_i $data_inputs
set_input_delay -min $input_delay_min -clock clk_i $data_inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]
