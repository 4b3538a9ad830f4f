rtl/pkg/acf_pkg.sv
rtl/common/acf_overhead_pkg.sv
rtl/common/acf_scrambler.sv
rtl/tx/acf_gcc_tx_buffer.sv
rtl/tx/acf_tx_framer.sv
