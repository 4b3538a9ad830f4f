rtl/pkg/acf_pkg.sv
rtl/rx/acf_syn_gen_pkg.sv
rtl/common/acf_row_xor_tree.sv
rtl/common/acf_col_acc_bank.sv
rtl/rx/acf_syn_gen.sv
