rtl/pkg/acf_pkg.sv
rtl/core/acf_gf_pkg.sv
rtl/core/acf_gf_inv_rom.sv
rtl/core/acf_gf_log_rom.sv
rtl/core/acf_cubic_root_rom.sv
rtl/core/acf_dec_lane.sv
