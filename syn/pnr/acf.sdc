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

# Pick a flop of the unit to stand for the neighbours' flops
set io_reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match fakeram* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set io_reference $pin
    break
  }
}

# Count the port delays from the clock at that flop, because every input
# (rst_n included) leaves a flop of a neighbour unit and every output enters
# one, on the same balanced clock tree. Counted from the clock port, the
# unit's own insertion delay shows up as hold violations at every input
# register that the chip never has. With an ideal clock, before clock tree
# synthesis, both references are the same.
set reference_args {}
if {$io_reference ne ""} {
  set reference_args [list -reference_pin $io_reference]
}
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max {*}$reference_args $data_inputs
set_input_delay -clock clk -min $input_min {*}$reference_args $data_inputs
set_output_delay -clock clk -max $output_max {*}$reference_args [all_outputs]
set_output_delay -clock clk -min $output_min {*}$reference_args [all_outputs]
