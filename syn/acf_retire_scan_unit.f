--unroll-limit=1000000
rtl/pkg/acf_pkg.sv
rtl/core/acf_core_pkg.sv
rtl/core/acf_upd_path_pkg.sv
rtl/core/acf_retire_scan.sv
syn/acf_retire_scan_unit.sv
