// Receive GCC FIFO checker binding

bind acf_gcc_rx_fifo acf_gcc_rx_fifo_chk #(
    .DEPTH(DEPTH)
) u_gcc_rx_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .srst        (srst),
    .write_valid (write_valid),
    .write_data  (write_data),
    .write_drop  (write_drop),
    .m_gcc_tvalid(m_gcc_tvalid),
    .m_gcc_tdata (m_gcc_tdata),
    .m_gcc_tready(m_gcc_tready),
    .fifo_level  (level),
    .track_pick  (1'b1)
);
