// Decoder lane checker binding

bind acf_dec_lane acf_dec_lane_chk #(
    .TAG_W(TAG_W)
) u_acf_dec_lane_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lane_in_valid  (lane_in_valid),
    .lane_in_syn    (lane_in_syn),
    .lane_in_tag    (lane_in_tag),
    .lane_out_valid (lane_out_valid),
    .lane_out_result(lane_out_result),
    .lane_out_tag   (lane_out_tag),
    .lane_out_syn   (lane_out_syn)
);
