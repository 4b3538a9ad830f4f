--unroll-limit=1000000
rtl/pkg/acf_pkg.sv
rtl/core/acf_core_pkg.sv
rtl/core/acf_upd_path_pkg.sv
rtl/core/acf_gen_buffer.sv
rtl/core/acf_set_write.sv
rtl/core/acf_set_mem.sv
syn/acf_set_write_unit.sv
