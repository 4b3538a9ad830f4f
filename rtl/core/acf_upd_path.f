-f rtl/core/acf_dec_lane.f
rtl/core/acf_core_pkg.sv
rtl/core/acf_upd_path_pkg.sv
rtl/core/acf_set_mem.sv
rtl/core/acf_lane_read_mux.sv
rtl/core/acf_gen_buffer.sv
-f rtl/core/acf_accept_modules.f
rtl/core/acf_set_write.sv
rtl/core/acf_retire_scan.sv
rtl/core/acf_upd_path.sv
