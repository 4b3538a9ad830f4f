-f rtl/core/acf_dec_core.f
rtl/rx/acf_syn_gen_pkg.sv
rtl/common/acf_row_xor_tree.sv
rtl/common/acf_col_acc_bank.sv
rtl/rx/acf_syn_gen.sv
dv/model/acf_model_pkg.sv
dv/model/acf_rx_model_pkg.sv
dv/tb/common/acf_unit_tb_pkg.sv
dv/checkers/acf_syn_gen_chk.sv
dv/checkers/acf_dec_lane_chk.sv
dv/tb/syn_gen/acf_syn_gen_bind.sv
dv/tb/dec_lane/acf_dec_lane_bind.sv
dv/checkers/acf_iter_sched_chk.sv
dv/tb/dec_core/acf_iter_sched_bind.sv
dv/checkers/acf_upd_path_chk.sv
dv/checkers/acf_window_mem_chk.sv
dv/tb/window_mem/acf_window_mem_bind.sv
dv/checkers/acf_fm_bank_chk.sv
dv/tb/window_mem/acf_fm_bank_bind.sv
dv/checkers/acf_syn_inv_chk.sv
dv/tb/dec_core/acf_syn_inv_bind.sv
dv/checkers/acf_dec_core_cov.sv
dv/tb/dec_core/acf_dec_core_cov_bind.sv
dv/checkers/acf_syn_queue_chk.sv
dv/tb/dec_core/acf_syn_queue_bind.sv
dv/checkers/acf_accept_chk.sv
dv/tb/dec_core/acf_accept_bind.sv
+incdir+dv/tb/dec_core
dv/tb/dec_core/tb_dec_core.sv
