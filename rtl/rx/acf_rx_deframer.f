rtl/pkg/acf_pkg.sv
rtl/common/acf_overhead_pkg.sv
rtl/common/acf_scrambler.sv
rtl/rx/acf_gcc_rx_fifo.sv
rtl/rx/acf_chan_track.sv
rtl/rx/acf_rx_deframer.sv
