// Iteration scheduler checker binding

bind acf_iter_sched acf_iter_sched_chk u_acf_iter_sched_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rx_srst           (rx_srst),
    .rx_srst_next      (rx_srst_next),
    .gen_upd_write     (gen_upd_write),
    .gen_sched_write_next(gen_sched_write_next),
    .ctl_core_w        (ctl_core_w),
    .w_next            (w_next),
    .sched_core_flush  (flush_q),
    .sched_upd_forming (forming_q),
    .sched_upd_slot    (sched_upd_slot),
    .sched_upd_retire  (sched_upd_retire),
    .sched_window_close(sched_window_close),
    .sched_window_clear_early(sched_window_clear_early),
    .core_ctl_w_in_use (core_ctl_w_in_use)
);
