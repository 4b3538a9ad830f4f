rtl/pkg/acf_pkg.sv
rtl/core/acf_core_pkg.sv
rtl/core/acf_window_mem_pkg.sv
rtl/common/acf_reset_stage.sv
rtl/common/acf_ram_sp.sv
rtl/common/acf_onehot_decode.sv
-f rtl/core/acf_window_mem_modules.f
