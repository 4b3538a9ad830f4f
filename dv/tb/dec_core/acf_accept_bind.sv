// Acceptance checker binding

bind acf_upd_path acf_accept_chk u_accept_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lane_group_valid  (u_accept_pipe.u_accept_group.lane_group_valid),
    .lane_out_result   (lane_out_result),
    .lane_group_issue  (pipe_issue_q[LANE_OUT]),
    .slot_column_kind  (column_kind_q),
    .slot_decoded      (decoded_q),
    .slot_backward     (backward_q),
    .cross_backward    (cross_group_backward),
    .cross_forward     (cross_group_forward),
    .accept_valid      (accept_valid),
    .accept_flip       (accept_flip),
    .accept_deferred   (accept_deferred),
    .accept_stored     (accept_stored),
    .accept_syn_port   (accept_syn_port),
    .upd_window_fm_port(upd_window_fm_port),
    .syn_queue_occ     (syn_queue_occ),
    .window_upd_fm_state(window_upd_fm_state)
);
