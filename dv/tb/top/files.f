-f rtl/acf.f
+incdir+dv/tb/top
dv/model/acf_model_pkg.sv
dv/model/acf_rx_model_pkg.sv
dv/checkers/acf_client_tx_chk.sv
dv/checkers/acf_client_rx_chk.sv
dv/checkers/acf_ctl_chk.sv
dv/checkers/acf_frame_aligner_chk.sv
dv/checkers/acf_rx_deframer_chk.sv
dv/checkers/acf_track_pick.sv
dv/checkers/acf_gcc_rx_fifo_chk.sv
dv/tb/rx_deframer/acf_gcc_rx_fifo_bind.sv
dv/checkers/acf_tx_framer_chk.sv
dv/checkers/acf_gcc_tx_buffer_chk.sv
dv/tb/top/acf_gcc_tx_buffer_bind.sv
dv/checkers/acf_chan_fifo_chk.sv
dv/tb/top/acf_chan_fifo_bind.sv
dv/checkers/acf_syn_gen_chk.sv
dv/tb/syn_gen/acf_syn_gen_bind.sv
dv/checkers/acf_dec_lane_chk.sv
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
dv/checkers/acf_rx_timing_chk.sv
dv/tb/top/acf_top_binds.sv
dv/checkers/acf_syn_queue_chk.sv
dv/tb/dec_core/acf_syn_queue_bind.sv
dv/tb/top/acf_tb_if.sv
dv/tb/top/acf_tb_pkg.sv
dv/tb/top/acf_tb_rx_pkg.sv
dv/tb/top/acf_tb_top_pkg.sv
dv/tb/top/acf_tb_gcl_pkg.sv
dv/tb/top/acf_tb_mon_pkg.sv
dv/tb/top/acf_tb_reset_pkg.sv
dv/tb/top/acf_tb_srst_pkg.sv
dv/tb/top/acf_tb_sweep_pkg.sv
dv/tb/top/acf_tb_top_tests_pkg.sv
dv/tb/top/tb_top.sv
dv/tb/ctl/acf_regs_dpi.c
