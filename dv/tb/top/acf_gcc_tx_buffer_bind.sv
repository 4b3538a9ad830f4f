// Transmit GCC buffer checker binding

bind acf_gcc_tx_buffer acf_gcc_tx_buffer_chk #(
    .BYTES(BYTES)
) u_gcc_tx_buffer_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .srst          (srst),
    .s_gcc_tvalid  (s_gcc_tvalid),
    .s_gcc_tdata   (s_gcc_tdata),
    .s_gcc_tready  (s_gcc_tready),
    .frame_snapshot(frame_snapshot),
    .frame_bytes_q1(frame_bytes_q1),
    .frame_count_q1(frame_count_q1),
    .track_pick    (1'b1)
);
