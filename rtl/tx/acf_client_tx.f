rtl/pkg/acf_pkg.sv
rtl/ctl/acf_ctl_pkg.sv
rtl/tx/acf_chan_fifo.sv
rtl/tx/acf_slot_select.sv
rtl/tx/acf_tx_gearbox.sv
rtl/tx/acf_client_tx.sv
