// Iteration scheduler checker binding

bind acf_iter_sched acf_iter_sched_chk u_acf_iter_sched_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rx_srst           (rx_srst),
    .gen_upd_write     (gen_upd_write),
    .ctl_core_w        (ctl_core_w),
    .sched_core_flush  (sched_core_flush),
    .sched_upd_forming (sched_upd_forming),
    .sched_upd_slot    (sched_upd_slot),
    .sched_upd_retire  (sched_upd_retire),
    .sched_window_close(sched_window_close),
    .sched_window_clear(sched_window_clear),
    .core_ctl_w_in_use (core_ctl_w_in_use)
);
