--unroll-limit=1000000
rtl/pkg/acf_pkg.sv
rtl/core/acf_core_pkg.sv
rtl/core/acf_upd_path_pkg.sv
-f rtl/core/acf_accept_modules.f
syn/acf_accept_unit.sv
