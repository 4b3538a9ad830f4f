# Top timing over the interface logic models of the units

set top $::env(UNIT)
set out_dir $::env(UNIT_SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

source [file join [file dirname [info script]] sta_setup.tcl]

suppress_msg 1212

# Load the libraries, the unit models and the top netlist
read_asap7_libraries $out_dir $lib_dir 1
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

constrain_ports

# Summarize, then list the worst endpoints and the worst paths
puts [format "top_sta: %s over unit models, %d cells, %d flops, %d macros, worst slack %.0f ps, tns %.0f ps, %d failing endpoints" \
  $top {*}[design_counts] [sta::worst_slack -max] [sta::total_negative_slack -max] \
  [sta::endpoint_violation_count max]]
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -format full -fields {fanout}
