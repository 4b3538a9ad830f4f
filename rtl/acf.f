rtl/pkg/acf_pkg.sv
rtl/common/acf_overhead_pkg.sv
rtl/ctl/acf_ctl_pkg.sv
rtl/tx/acf_stc_encoder_pkg.sv
rtl/rx/acf_frame_aligner_pkg.sv
rtl/rx/acf_syn_gen_pkg.sv
rtl/core/acf_gf_pkg.sv
rtl/core/acf_core_pkg.sv
rtl/core/acf_upd_path_pkg.sv
rtl/core/acf_window_mem_pkg.sv
rtl/common/acf_reset_sync.sv
rtl/common/acf_reset_stage.sv
rtl/common/acf_ram_sp.sv
rtl/common/acf_scrambler.sv
rtl/common/acf_col_acc_bank.sv
rtl/common/acf_row_xor_tree.sv
rtl/common/acf_onehot_decode.sv
rtl/ctl/acf_apb_regs.sv
rtl/ctl/acf_shadow.sv
rtl/ctl/acf_mode_seq.sv
rtl/ctl/acf_counter.sv
rtl/ctl/acf_counters.sv
rtl/ctl/acf_pre_fec.sv
rtl/ctl/acf_irq.sv
rtl/ctl/acf_rx_mon.sv
rtl/ctl/acf_bei_sum.sv
rtl/ctl/acf_ctl.sv
rtl/tx/acf_chan_fifo.sv
rtl/tx/acf_slot_select.sv
rtl/tx/acf_tx_gearbox.sv
rtl/tx/acf_client_tx.sv
rtl/tx/acf_gcc_tx_buffer.sv
rtl/tx/acf_tx_framer.sv
rtl/tx/acf_stc_encoder.sv
rtl/line/acf_line_stage.sv
rtl/rx/acf_marker_search.sv
rtl/rx/acf_align_fsm.sv
rtl/rx/acf_frame_aligner.sv
rtl/rx/acf_syn_gen.sv
rtl/rx/acf_gcc_rx_fifo.sv
rtl/rx/acf_chan_track.sv
rtl/rx/acf_rx_deframer.sv
rtl/rx/acf_rx_gearbox.sv
rtl/rx/acf_client_rx.sv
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
rtl/acf_top.sv
