// Decoding core cover point binding

bind acf_dec_core acf_dec_core_cov u_dec_core_cov (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .rx_srst                  (rx_srst),
    .align_window_pair        (align_window_pair),
    .align_window_primer      (align_window_primer),
    .sched_core_flush         (sched_core_flush),
    .sched_upd_slot           (sched_upd_slot),
    .sched_window_close       (sched_window_close),
    .core_ctl_w_in_use        (core_ctl_w_in_use),
    .core_ctl_deferred        (core_ctl_deferred),
    .core_ctl_uncorr_valid    (core_ctl_uncorr_valid),
    .core_ctl_uncorr_count    (core_ctl_uncorr_count),
    .window_deframer_word     (window_deframer_word),
    .window_deframer_next_word(window_deframer_next_word),
    .lane_out_valid           (u_upd_path.lane_out_valid),
    .lane_out_result          (u_upd_path.lane_out_result),
    .accept_valid             (u_upd_path.accept_valid),
    .accept_flip              (u_upd_path.accept_flip),
    .accept_deferred          (u_upd_path.accept_deferred),
    .group_rank_flip_q1       (u_upd_path.group_rank_flip_q1),
    .rank_accept_flip_q2      (u_upd_path.rank_accept_flip_q2),
    .syn_queue_occ            (u_upd_path.syn_queue_occ),
    .accept_syn_port          (u_upd_path.accept_syn_port),
    .window_upd_fm_state      (u_upd_path.window_upd_fm_state),
    .queue_commit             (u_upd_path.queue_commit)
);
