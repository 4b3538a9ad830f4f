rtl/pkg/acf_pkg.sv
rtl/core/acf_gf_pkg.sv
rtl/core/acf_core_pkg.sv
rtl/core/acf_upd_path_pkg.sv
rtl/core/acf_window_mem_pkg.sv
rtl/common/acf_reset_stage.sv
rtl/common/acf_ram_sp.sv
rtl/core/acf_gf_inv_rom.sv
rtl/core/acf_gf_log_rom.sv
rtl/core/acf_cubic_root_rom.sv
rtl/core/acf_dec_lane.sv
rtl/core/acf_iter_sched.sv
rtl/core/acf_set_mem.sv
rtl/core/acf_lane_read_mux.sv
rtl/core/acf_gen_buffer.sv
rtl/core/acf_accept_group.sv
rtl/core/acf_accept_syn_mux.sv
rtl/core/acf_accept_fm_mux.sv
rtl/core/acf_accept_rank.sv
rtl/core/acf_accept_word_mask.sv
rtl/core/acf_accept_fm_port.sv
rtl/core/acf_accept.sv
rtl/core/acf_accept_pipe.sv
rtl/core/acf_syn_queue.sv
rtl/core/acf_set_write.sv
rtl/core/acf_retire_scan.sv
rtl/core/acf_upd_path.sv
rtl/core/acf_delay_line.sv
rtl/core/acf_fm_bank.sv
rtl/core/acf_fm_read.sv
rtl/core/acf_flip_map.sv
rtl/core/acf_block_table.sv
rtl/core/acf_out_seq.sv
rtl/core/acf_close_store.sv
rtl/core/acf_out_merge.sv
rtl/core/acf_window_mem.sv
rtl/core/acf_dec_core.sv
