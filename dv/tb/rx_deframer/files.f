-f rtl/rx/acf_rx_deframer.f
rtl/core/acf_core_pkg.sv
dv/tb/common/acf_unit_tb_pkg.sv
dv/checkers/acf_rx_deframer_chk.sv
dv/checkers/acf_track_pick.sv
dv/checkers/acf_gcc_rx_fifo_chk.sv
dv/tb/rx_deframer/acf_gcc_rx_fifo_bind.sv
dv/model/acf_model_pkg.sv
dv/model/acf_rx_model_pkg.sv
dv/tb/rx_deframer/tb_rx_deframer.sv
