rtl/pkg/acf_pkg.sv
rtl/core/acf_core_pkg.sv
dv/model/acf_model_pkg.sv
dv/model/acf_rx_model_pkg.sv
dv/tb/rx_model/tb_rx_model.sv
