[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top acf_chan_fifo_formal acf_pkg.sv acf_chan_fifo.sv acf_chan_fifo_chk.sv acf_chan_fifo_formal.sv
prep -top acf_chan_fifo_formal
async2sync

[files]
../../rtl/pkg/acf_pkg.sv
../../rtl/tx/acf_chan_fifo.sv
../checkers/acf_chan_fifo_chk.sv
acf_chan_fifo_formal.sv
