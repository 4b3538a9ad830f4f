-f rtl/acf.f
+incdir+dv/tb/top
dv/checkers/acf_client_tx_chk.sv
dv/checkers/acf_client_rx_chk.sv
dv/checkers/acf_ctl_chk.sv
dv/checkers/acf_frame_aligner_chk.sv
dv/checkers/acf_rx_deframer_chk.sv
dv/checkers/acf_tx_framer_chk.sv
dv/checkers/acf_chan_fifo_chk.sv
dv/tb/top/acf_chan_fifo_bind.sv
dv/model/acf_model_pkg.sv
dv/model/acf_rx_model_pkg.sv
dv/tb/top/acf_tb_if.sv
dv/tb/top/acf_tb_pkg.sv
dv/tb/top/acf_tb_rx_pkg.sv
dv/tb/top/acf_tb_top_pkg.sv
dv/tb/top/acf_tb_reset_pkg.sv
dv/tb/top/acf_tb_top_tests_pkg.sv
dv/tb/top/tb_top.sv
dv/tb/ctl/acf_regs_dpi.c
