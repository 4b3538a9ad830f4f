// Client channel FIFO checker binding

bind acf_chan_fifo acf_chan_fifo_chk #(
    .WIDTH(WIDTH)
) u_chan_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_clear(fifo_clear),
    .fifo_push(fifo_push),
    .fifo_wdata(fifo_wdata),
    .fifo_pop(fifo_pop),
    .fifo_rdata(fifo_rdata),
    .fifo_count(fifo_count)
);
