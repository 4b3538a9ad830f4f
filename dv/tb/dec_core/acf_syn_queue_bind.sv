// Syndrome queue checker binding

bind acf_syn_queue acf_syn_queue_chk u_syn_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_core_flush(flush_q),
    .accept_queue_port(accept_queue_port),
    .queue_occ(queue_occ),
    .queue_commit(queue_commit)
);
