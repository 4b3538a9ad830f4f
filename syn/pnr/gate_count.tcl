# Gate count of one layout unit

yosys -import

set unit $::env(UNIT)
set out_dir $::env(UNIT_COUNT_DIR)
file mkdir $out_dir

# Read the RTL and any layout wrapper of the unit, as the flow configuration does
set files [split [exec grep -v {^-} rtl/acf.f] "\n"]
if {[file exists syn/$unit.sv]} {
  lappend files syn/$unit.sv
}

# Give the unit its layout parameters, which come as name and value pairs
set params {}
if {[info exists ::env(UNIT_PARAMS)]} {
  set params $::env(UNIT_PARAMS)
}
set slang_args [list --top $unit --unroll-limit=2000000 -D ACF_ASAP7_MACROS]
foreach {name value} $params {
  lappend slang_args -G $name=$value
}

# Keep the RAM macro as a box
read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x256.lib

puts "gate_count: $unit with parameters \"$params\""
read_slang {*}$files {*}$slang_args
synth -top $unit -flatten
tee -q -o $out_dir/stat.txt stat

# Report the generic cells and the port bits, which become the pins
set fd [open $out_dir/stat.txt]
set text [read $fd]
close $fd
if {![regexp -line {^\s+([0-9]+)\s+cells$} $text -> cells]
    || ![regexp -line {^\s+([0-9]+)\s+port bits$} $text -> pins]} {
  puts "gate_count: no cell or port count in $out_dir/stat.txt"
  exit 1
}
puts "gate_count: $unit has $cells cells and $pins pins"
