[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top acf_gcc_tx_buffer_formal acf_pkg.sv acf_overhead_pkg.sv acf_gcc_tx_buffer.sv acf_track_pick.sv acf_gcc_tx_buffer_chk.sv acf_gcc_tx_buffer_formal.sv
prep -top acf_gcc_tx_buffer_formal
async2sync

[files]
../../rtl/pkg/acf_pkg.sv
../../rtl/common/acf_overhead_pkg.sv
../../rtl/tx/acf_gcc_tx_buffer.sv
../checkers/acf_track_pick.sv
../checkers/acf_gcc_tx_buffer_chk.sv
acf_gcc_tx_buffer_formal.sv
