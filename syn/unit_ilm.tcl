# Interface logic model of a unit netlist

yosys -import

set unit $::env(UNIT)
set out_dir $::env(UNIT_SYN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Load the cells as black boxes with their pin directions
foreach lib [glob $out_dir/asap7sc7p5t_*.lib] {
  read_liberty -lib $lib
}
set seq_lib [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] 0]
read_liberty -lib $seq_lib
read_liberty -lib $lib_dir/fakeram7_256x256.lib

# Read the unit with its boxes and flatten them in
if {[info exists ::env(UNIT_BOXES)]} {
  foreach netlist $::env(UNIT_BOXES) {
    read_verilog $netlist
  }
}
read_verilog $out_dir/${unit}_syn.v
hierarchy -top $unit
flatten
hierarchy -top $unit
splitnets
yosys cd $unit
log "unit_ilm: $unit read and flattened"

# Name the flops and macros that end the cones
set flops {}
set fd [open $seq_lib]
foreach {line name} [regexp -all -inline -line {^\s*cell\s*\(\s*(DFF\w+)\s*\)} [read $fd]] {
  lappend flops $name
}
close $fd
if {[llength $flops] == 0} {
  error "unit_ilm: no flop cells found in $seq_lib"
}
set flops [join $flops ,]
set ram fakeram7_256x256

# Follow inputs forward to the first flops, and outputs back to the last flops and their clock pins
select -set inputs i:* w:clk %d
select -set input_side @inputs %co*:-$flops\[Q,QN\]:-$ram\[rd_out\]
select -set output_side o:* %ci*:-$flops\[D,RESETN,SETN\]:-$ram\[we_in,ce_in,addr_in,wd_in\]
select -set cones @input_side @output_side %u

# Keep every other load of an output-side net so its driver sees the real load
select -set side_loads @output_side w:* %i w:clk %d %co1 c:* %i
select -set keep @cones @side_loads %u x:* %u

# Report the sizes, then drop the rest
proc count_cells {args} {
  global out_dir
  tee -q -o $out_dir/ilm_count.txt select -count {*}$args c:* %i
  set fd [open $out_dir/ilm_count.txt]
  set text [read $fd]
  close $fd
  if {![regexp {(\d+) objects} $text -> number]} {
    error "unit_ilm: cannot read the count from $text"
  }
  return $number
}
set total [count_cells *]
set total_flops [count_cells t:DFF* t:$ram %u]
set input_cells [count_cells @input_side]
set output_cells [count_cells @output_side]
set side_cells [count_cells @side_loads @cones %d]
set kept [count_cells @keep]
set kept_flops [count_cells @keep t:DFF* t:$ram %u %i]
log [format "unit_ilm: %s, %d cells, %d flops and macros, %d on input paths, %d on output paths, %d side loads, %d kept with %d flops and macros" \
  $unit $total $total_flops $input_cells $output_cells $side_cells $kept $kept_flops]
select -set drop * @keep %d
delete @drop
yosys cd
write_verilog -noattr $out_dir/${unit}_ilm.v
log "unit_ilm: wrote $out_dir/${unit}_ilm.v"
