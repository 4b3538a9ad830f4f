rtl/pkg/acf_pkg.sv
rtl/tx/acf_stc_encoder_pkg.sv
rtl/common/acf_row_xor_tree.sv
rtl/common/acf_col_acc_bank.sv
rtl/tx/acf_stc_encoder.sv
