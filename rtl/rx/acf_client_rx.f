rtl/pkg/acf_pkg.sv
rtl/rx/acf_rx_gearbox.sv
rtl/rx/acf_client_rx.sv
