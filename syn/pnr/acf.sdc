# Unit constraints

set clock_period 3000

create_clock -name clk -period $clock_period [get_ports clk]

# Leave 20% of the period to each neighbour unit for its flop and the wire
# between the units. The minimum input delay stands for the driving flop's
# clock-to-Q at the fast corner, and outputs are sampled by a flop with no
# hold margin of its own.
set input_max [expr {0.20 * $clock_period}]
set input_min 20
set output_max [expr {0.20 * $clock_period}]
set output_min 0

# Time rst_n like any other input, because it leaves the top's release
# synchronizer on clk, so recovery and removal at the flops are real checks
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
