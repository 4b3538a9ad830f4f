rtl/pkg/acf_pkg.sv
rtl/rx/acf_syn_gen_pkg.sv
rtl/rx/acf_syn_row.sv
rtl/rx/acf_syn_col_bank.sv
rtl/rx/acf_syn_gen.sv
