[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top acf_gcc_rx_fifo_formal acf_pkg.sv acf_overhead_pkg.sv acf_gcc_rx_fifo.sv acf_track_pick.sv acf_gcc_rx_fifo_chk.sv acf_gcc_rx_fifo_formal.sv
prep -top acf_gcc_rx_fifo_formal
async2sync

[files]
../../rtl/pkg/acf_pkg.sv
../../rtl/common/acf_overhead_pkg.sv
../../rtl/rx/acf_gcc_rx_fifo.sv
../checkers/acf_track_pick.sv
../checkers/acf_gcc_rx_fifo_chk.sv
acf_gcc_rx_fifo_formal.sv
