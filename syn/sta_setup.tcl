# Timing setup of the synthesis runs

# Load the libraries unpacked by unit_synth.tcl, the sequential cells and the RAM macro
proc read_asap7_libraries {out_dir lib_dir with_macros} {
  foreach lib [glob $out_dir/asap7sc7p5t_*.lib] {
    read_liberty $lib
  }
  read_liberty [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] 0]
  if {$with_macros} {
    read_liberty $lib_dir/fakeram7_256x256.lib
  }
}

# Constrain at 333.33 MHz, times in picoseconds
proc constrain_ports {} {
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
  set ::sta_recovery_removal_checks_enabled 0
}

# Count the leaf cells, flops and RAM macros of the linked design
proc design_counts {} {
  return [list \
    [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]] \
    [llength [get_cells -hierarchical -filter "ref_name =~ *DFF*" *]] \
    [llength [get_cells -hierarchical -filter "ref_name =~ fakeram*" *]]]
}
