// Top-level receive timing checker binding

bind acf_top acf_rx_timing_chk u_rx_timing_chk (
    .clk                      (clk),
    .rst_n                    (gen_rst_n),
    .rx_srst                  (ctl_rx_srst),
    .gen_upd_write            (gen_upd_write),
    .ctl_core_w               (ctl_core_w),
    .ctl_client_loopback      (ctl_client_loopback),
    .sched_upd_slot           (u_dec_core.sched_upd_slot),
    .issue_valid              (u_dec_core.u_upd_path.issue_valid),
    .issue_index              (u_dec_core.u_upd_path.issue_index),
    .accept_valid             (u_dec_core.u_upd_path.accept_valid),
    .accept_issue             (u_dec_core.u_upd_path.accept_issue),
    .syn_queue_occ            (u_dec_core.u_upd_path.syn_queue_occ),
    .window_deframer_word     (window_deframer_word),
    .window_deframer_next_word(window_deframer_next_word),
    .m_client_tvalid          (m_client_tvalid)
);
