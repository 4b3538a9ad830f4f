# Decoder lane synthesis for ASAP7

yosys -import

set out_dir build/syn_lane
if {[info exists ::env(LANE_SYN_DIR)]} {
  set out_dir $::env(LANE_SYN_DIR)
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

# Buffer against the platform driver and load so fanout shows up in the estimate
set constr $out_dir/abc.constr
set fd [open $constr w]
puts $fd "set_driving_cell BUFx2_ASAP7_75t_R"
puts $fd "set_load 3.898"
close $fd

# Elaborate and map
read_slang -f rtl/core/acf_dec_lane.f --top acf_dec_lane
hierarchy -top acf_dec_lane
synth -top acf_dec_lane -flatten -nordff
dfflibmap -liberty $seq_lib {*}$dont_use
abc -D 3000 -constr $constr {*}$lib_args {*}$dont_use
opt_clean -purge

# Name every cell after the net it drives, so timing reports show the stage
yosys rename -wire

# Report and write the netlist
tee -o $out_dir/stat.txt stat {*}$lib_args
write_verilog -noattr $out_dir/acf_dec_lane_syn.v
