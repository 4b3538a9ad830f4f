rtl/pkg/acf_pkg.sv
rtl/core/acf_core_pkg.sv
rtl/core/acf_window_mem_pkg.sv
rtl/common/acf_ram_sp.sv
rtl/core/acf_fm_bank.sv
