# Unit constraints

set clock_period 3000

create_clock -name clk -period $clock_period [get_ports clk]

# Leave 20% of the period to each neighbour unit for its flop and the wire
# between the units. The minimum input delay stands for the driving flop's
# clock-to-Q at the fast corner, and outputs are sampled by a flop with no
# hold margin of its own.
set edge_budget [expr {0.20 * $clock_period}]
set input_max $edge_budget
set input_min 20
set output_max $edge_budget
set output_min 0

# Take a raised input budget when one is given, to show that a port path that
# does not fit it fails the layout
if {[info exists ::env(ACF_INPUT_MAX)]} {
  set input_max $::env(ACF_INPUT_MAX)
}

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

# The 20% on each side holds where gates lie in one unit only along a path
# between units. Signals decided a cycle ahead (*_early) leave the gates of the
# unit that forms them by the last 20% of the cycle and are registered at
# once, so they arrive one wire allowance later. The registers that feed the
# scheduler's gates from other units must leave one wire allowance before the
# end of the first 20%.
source [file join [file dirname $::env(SDC_FILE)] links.tcl]
set late_inputs [get_ports -quiet -filter "direction == input" *_early*]
if {[llength $late_inputs] > 0} {
  set_input_delay -clock clk -max [expr {$clock_period - $edge_budget + $::link_wire}] \
    {*}$reference_args $late_inputs
}
set registered_outputs [get_ports -quiet -filter "direction == output" {
  ctl_rx_srst ctl_rx_srst_next ctl_core_w ctl_core_w_loaded align_ctl_in_frame
  deframer_ctl_frame_start gen_sched_write_next gen_upd_write*
}]
if {[llength $registered_outputs] > 0} {
  set_output_delay -clock clk -max [expr {$clock_period - $edge_budget + $::link_wire}] \
    {*}$reference_args $registered_outputs
}

# Share the cycle along the signals between units with gates on both sides.
# A shift, when one is given, takes that much time from the unit at each of
# these ports, to show that a link path that does not fit fails the layout.
set link_shift 0
if {[info exists ::env(ACF_LINK_SHIFT)]} {
  set link_shift $::env(ACF_LINK_SHIFT)
}
foreach entry [unit_link_ports $::env(DESIGN_NAME)] {
  lassign $entry direction port time
  set objects [link_port_objects $direction $port]
  if {$direction eq "output"} {
    set_output_delay -clock clk -max [expr {$clock_period - $time + $link_shift}] \
      {*}$reference_args $objects
  } else {
    set_input_delay -clock clk -max [expr {$time + $link_shift}] {*}$reference_args $objects
  }
}
