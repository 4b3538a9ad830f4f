-f rtl/core/acf_window_mem.f
dv/tb/common/acf_unit_tb_pkg.sv
dv/tb/common/acf_unit_clock.sv
dv/model/acf_model_pkg.sv
dv/model/acf_rx_model_pkg.sv
dv/checkers/acf_window_mem_chk.sv
dv/tb/window_mem/acf_window_mem_bind.sv
dv/checkers/acf_fm_bank_chk.sv
dv/tb/window_mem/acf_fm_bank_bind.sv
dv/tb/window_mem/tb_window_mem.sv
