--unroll-limit=1000000
rtl/pkg/acf_pkg.sv
rtl/core/acf_core_pkg.sv
rtl/core/acf_window_mem_pkg.sv
rtl/common/acf_onehot_decode.sv
rtl/core/acf_close_store.sv
