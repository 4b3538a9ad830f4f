// Stored syndrome invariant checker binding

// Gather one register of every set memory, highest first
`define ACF_SET_MEMS(register) { \
  u_upd_path.g_mem[6].u_set_mem.register, u_upd_path.g_mem[5].u_set_mem.register, \
  u_upd_path.g_mem[4].u_set_mem.register, u_upd_path.g_mem[3].u_set_mem.register, \
  u_upd_path.g_mem[2].u_set_mem.register, u_upd_path.g_mem[1].u_set_mem.register, \
  u_upd_path.g_mem[0].u_set_mem.register}

bind acf_dec_core acf_syn_inv_chk u_syn_inv_chk (
    .clk(clk),
    .rst_n(upd_rst_n),
    .align_window_pair(align_window_pair),
    .align_window_primer(align_window_primer),
    .ctl_window_fec_bypass(ctl_window_fec_bypass),
    .gen_upd_write(gen_upd_write),
    .sched_core_flush(u_iter_sched.flush_q),
    .sched_upd_slot(sched_upd_slot),
    .lane_out_valid(u_upd_path.lane_out_valid),
    .lane_out_result(u_upd_path.lane_out_result),
    .lane_out_tag(u_upd_path.lane_out_tag),
    .accept_valid(u_upd_path.accept_valid),
    .accept_issue(u_upd_path.accept_issue),
    .accept_flip(u_upd_path.accept_flip),
    .accept_stored(u_upd_path.accept_stored),
    .rank_accept_flip_q2(u_upd_path.u_accept_pipe.rank_accept_flip_q2),
    .accept_own(u_upd_path.accept_own),
    .accept_syn_port(u_upd_path.accept_syn_port),
    .queue_commit(u_upd_path.queue_commit),
    .mem_write(u_upd_path.mem_write),
    .mem_clear(`ACF_SET_MEMS(clear_q)),
    .gen_bank_write(u_upd_path.gen_bank_write),
    .gen_bank_mem(u_upd_path.gen_bank_mem),
    .set_word(`ACF_SET_MEMS(word_data_q)),
    .set_word_valid(`ACF_SET_MEMS(word_valid_q)),
    .window_deframer_word(window_deframer_word),
    .window_deframer_next_word(window_deframer_next_word)
);

`undef ACF_SET_MEMS
