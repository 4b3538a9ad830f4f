# Unit timing at the slow corner

set unit $::env(UNIT)
set out_dir build/syn/$unit
if {[info exists ::env(UNIT_SYN_DIR)]} {
  set out_dir $::env(UNIT_SYN_DIR)
}
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

source [file join [file dirname [info script]] sta_setup.tcl]

# Silence the warning about timing groups on output pins in the ASAP7 libraries
suppress_msg 1212

# Load the libraries unpacked by unit_synth.tcl and the netlist
read_asap7_libraries $out_dir $lib_dir [info exists ::env(ACF_ASAP7_MACROS)]
if {[info exists ::env(UNIT_BOXES)]} {
  foreach netlist $::env(UNIT_BOXES) {
    read_verilog $netlist
  }
}
read_verilog $out_dir/${unit}_syn.v
link_design $unit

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

# Leave the asynchronous reset untimed until it is buffered in layout
set sta_recovery_removal_checks_enabled 0

# Summarize, then list the worst endpoints and the worst path
puts [format "unit_sta: %s, %d cells, %d flops, %d macros, worst slack %.0f ps, tns %.0f ps" \
  $unit \
  [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]] \
  [llength [get_cells -hierarchical -filter "ref_name =~ *DFF*" *]] \
  [llength [get_cells -hierarchical -filter "ref_name =~ fakeram*" *]] \
  [sta::worst_slack -max] [sta::total_negative_slack -max]]
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -format full -fields {fanout}

# Group the worst endpoints by register, when asked
if {[info exists ::env(UNIT_STA_GROUPS)]} {
  set worst [dict create]
  set path_ends [find_timing_paths -path_delay max -group_path_count $::env(UNIT_STA_GROUPS) \
    -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $path_ends {
    set name [regsub -all {\[[0-9]+\]} [get_full_name [$path_end pin]] {}]
    set name [regsub {_reg(_[0-9_]+)?/[A-Z]+$} $name {}]
    set name [regsub {/[A-Z]+$} $name {}]
    set slack [sta::time_sta_ui [$path_end slack]]
    if {![dict exists $worst $name]} {
      dict set worst $name [list $slack 1]
    } else {
      lassign [dict get $worst $name] first count
      dict set worst $name [list $first [expr {$count + 1}]]
    }
  }
  set units [dict create]
  foreach {name entry} $worst {
    set instance [lindex [split $name /] 0]
    if {[string first / $name] >= 0 && ![dict exists $units $instance]} {
      dict set units $instance [lindex $entry 0]
    }
  }
  foreach {instance slack} $units {
    puts [format "unit_sta: instance %-60s %8.0f ps" $instance $slack]
  }
  puts [format "unit_sta: worst endpoint groups among the %d worst endpoints" [llength $path_ends]]
  set shown 0
  foreach {name entry} $worst {
    if {$shown == 10} {
      break
    }
    lassign $entry slack count
    puts [format "unit_sta: group %-80s %8.0f ps %5d endpoints" $name $slack $count]
    incr shown
  }
}
