# Unit synthesis for ASAP7

yosys -import

set unit $::env(UNIT)
set out_dir build/syn/$unit
if {[info exists ::env(UNIT_SYN_DIR)]} {
  set out_dir $::env(UNIT_SYN_DIR)
}
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out_dir

# Unpack the slow-corner RVT libraries, since ABC reads only plain Liberty
set libs {}
foreach group {AO INVBUF OA SIMPLE} {
  set packed [lindex [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz] 0]
  set plain $out_dir/[file rootname [file tail $packed]]
  exec gzip -dc $packed > $plain
  lappend libs $plain
}
set seq_lib [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] 0]
lappend libs $seq_lib

set lib_args {}
foreach lib $libs {
  read_liberty -lib $lib
  lappend lib_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# Load the RAM macros as black boxes before elaboration
set slang_args {}
set stat_args $lib_args
if {[info exists ::env(ACF_ASAP7_MACROS)]} {
  read_liberty -lib $lib_dir/fakeram7_256x256.lib
  lappend slang_args -D ACF_ASAP7_MACROS
  lappend stat_args -liberty $lib_dir/fakeram7_256x256.lib
}

# Give the unit the parameters of its instances in the design
if {[info exists ::env(UNIT_PARAMS)]} {
  foreach param $::env(UNIT_PARAMS) {
    lappend slang_args -G $param
  }
}

# Keep the units synthesized on their own as black boxes
if {[info exists ::env(UNIT_BOXES)]} {
  foreach netlist $::env(UNIT_BOXES) {
    # Read only the ports of a box, because the netlists run to hundreds of
    # megabytes and only their ports are needed here
    set stub $out_dir/[file rootname [file tail $netlist]]_ports.v
    exec awk {/^module /{header = 1} header {print; if (/\);$/) header = 0; next} /^  (input|output|inout) /{print} /^endmodule/{print}} $netlist > $stub
    read_verilog -lib $stub
    lappend slang_args --blackboxed-module [string map {_syn.v ""} [file tail $netlist]]
  }
}

# Buffer against the platform driver and load so fanout shows up in the estimate
set constr $out_dir/abc.constr
set fd [open $constr w]
puts $fd "set_driving_cell BUFx2_ASAP7_75t_R"
puts $fd "set_load 3.898"
close $fd

# Elaborate and map
puts "unit_synth: $unit from $::env(UNIT_LIST) into $out_dir"
read_slang -f $::env(UNIT_LIST) --top $unit {*}$slang_args

# Clear the parameters that slang copies onto black-box instances, since the netlists have none
if {[info exists ::env(UNIT_BOXES)]} {
  tee -q -o $out_dir/box_cells.txt dump t:acf_*
  set fd [open $out_dir/box_cells.txt]
  set names {}
  foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+)} [read $fd]] {
    lappend names $name
  }
  close $fd
  foreach name [lsort -unique $names] {
    setparam -unset $name t:acf_*
  }
}

# Leave the mapping to the Liberty run of ABC below, since a generic run first doubles the ABC time
hierarchy -top $unit
synth -top $unit -flatten -nordff -noabc

# Name every flop after the register it holds, before mapping hides it behind an inverter
yosys rename -wire -suffix _reg {t:$_*DFF*}
dfflibmap -liberty $seq_lib {*}$dont_use

# Buffer the box inputs so that ABC buffers the nets that reach them. Without
# this, a net from a port or a box output to the boxes stays on one gate, as the
# core flush did on its way to the syndrome queues and the flip-map banks.
if {[info exists ::env(UNIT_BOXES)] && [llength $::env(UNIT_BOXES)] > 0} {
  set box_names {}
  foreach netlist $::env(UNIT_BOXES) {
    lappend box_names [string map {_syn.v ""} [file tail $netlist]]
  }
  select $unit
  write_json -selected $out_dir/${unit}_boxes_in.json
  select -clear
  exec python3 syn/box_buffers.py \
    $out_dir/${unit}_boxes_in.json $out_dir/${unit}_boxes_out.json $unit {*}$box_names >@ stdout
  delete $unit
  read_json $out_dir/${unit}_boxes_out.json
  hierarchy -top $unit
  file delete $out_dir/${unit}_boxes_in.json $out_dir/${unit}_boxes_out.json
}

# Map with the standard delay script, whose buffering already covers the
# fanout of the inputs and flop outputs
abc -D 3000 -constr $constr {*}$lib_args {*}$dont_use
opt_clean -purge

# Report and write the netlist
tee -o $out_dir/stat.txt stat {*}$stat_args
write_verilog -noattr $out_dir/${unit}_syn.v
puts "unit_synth: wrote $out_dir/${unit}_syn.v"
