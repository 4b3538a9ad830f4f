-f rtl/core/acf_window_mem.f
dv/tb/common/acf_unit_tb_pkg.sv
dv/checkers/acf_window_mem_chk.sv
dv/tb/window_mem/acf_window_mem_bind.sv
dv/tb/window_mem/tb_window_mem.sv
