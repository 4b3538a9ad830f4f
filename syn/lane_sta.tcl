# Decoder lane timing at the slow corner

set out_dir build/syn_lane
if {[info exists ::env(LANE_SYN_DIR)]} {
  set out_dir $::env(LANE_SYN_DIR)
}

# Load the libraries unpacked by lane_synth.tcl and the netlist
foreach lib [glob $out_dir/asap7sc7p5t_*.lib] {
  read_liberty $lib
}
read_liberty [lindex [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] 0]
read_verilog $out_dir/acf_dec_lane_syn.v
link_design acf_dec_lane

# Constrain at 333.33 MHz, times in picoseconds
create_clock -name clk -period 3000 [get_ports clk]
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]

# Report the worst path into every stage, finding flops by the net they drive
set stage_flops {
  1 {*_q1*}
  2 {*_q2*}
  3 {*_q3*}
  4 {*_q4*}
  5 {*_q5* g_log*}
  6 {*_q6*}
  7 {lane_out_result*}
}
foreach {stage patterns} $stage_flops {
  set flops [get_cells -quiet $patterns -filter "ref_name =~ DFF*"]
  if {[llength $flops] == 0} {
    puts "stage $stage: no flops found"
    continue
  }
  set path [find_timing_paths -to [get_pins -of_objects $flops -filter "direction == input"] -path_delay max]
  puts [format "stage %d: %d flops, worst slack %.0f ps" $stage [llength $flops] [get_property $path slack]]
}

report_checks -path_delay max -format full
report_worst_slack -max
report_tns
