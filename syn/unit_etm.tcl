# Extracted timing model of a unit netlist

set unit $::env(UNIT)
set out_dir $::env(UNIT_SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

source [file join [file dirname [info script]] sta_setup.tcl]

suppress_msg 1212

# Load the libraries unpacked by unit_synth.tcl, the boxes and the netlist
read_asap7_libraries $out_dir $lib_dir 1
if {[info exists ::env(UNIT_BOXES)]} {
  foreach netlist $::env(UNIT_BOXES) {
    read_verilog $netlist
  }
}
read_verilog $out_dir/${unit}_syn.v
link_design $unit
puts "unit_etm: $unit linked"

# Constrain the clock as in the unit's own timing, reset pins untimed
create_clock -name clk -period 3000 [get_ports clk]
set sta_recovery_removal_checks_enabled 0

# Write the port timing as one Liberty cell named after the unit
write_timing_model -library_name ${unit}_etm -cell_name $unit $out_dir/${unit}_etm.lib
puts "unit_etm: wrote $out_dir/${unit}_etm.lib"
