# Top timing over the interface logic models of the units

set top $::env(UNIT)
set out_dir $::env(UNIT_SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

suppress_msg 1212

# Load the libraries, the unit models and the top netlist
foreach lib [glob $out_dir/asap7sc7p5t_*.lib] {
  read_liberty $lib
}
read_liberty [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] 0]
read_liberty $lib_dir/fakeram7_256x256.lib
set logic_models 0
set timing_models 0
foreach list $::env(UNIT_MODELS) {
  set fd [open $list]
  set model [string trim [read $fd]]
  close $fd
  if {[file extension $model] eq ".lib"} {
    read_liberty $model
    incr timing_models
  } else {
    read_verilog $model
    incr logic_models
  }
}
read_verilog $out_dir/${top}_syn.v
link_design $top
puts "top_sta: linked $top over $logic_models interface logic models and $timing_models timing models"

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

# Leave the asynchronous reset pins untimed until the reset net is buffered in layout
set sta_recovery_removal_checks_enabled 0

# Summarize, then list the worst endpoints and the worst paths
puts [format "top_sta: %s over unit models, %d cells, %d flops, %d macros, worst slack %.0f ps, tns %.0f ps, %d failing endpoints" \
  $top \
  [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]] \
  [llength [get_cells -hierarchical -filter "ref_name =~ *DFF*" *]] \
  [llength [get_cells -hierarchical -filter "ref_name =~ fakeram*" *]] \
  [sta::worst_slack -max] [sta::total_negative_slack -max] \
  [sta::endpoint_violation_count max]]
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -format full -fields {fanout}
