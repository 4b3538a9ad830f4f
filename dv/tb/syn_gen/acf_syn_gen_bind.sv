// Syndrome generator checker binding

bind acf_syn_gen acf_syn_gen_chk u_acf_syn_gen_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rx_srst              (rx_srst),
    .align_gen_pair       (align_gen_pair),
    .align_gen_primer     (align_gen_primer),
    .gen_upd_write        (gen_upd_write),
    .gen_sched_write_next (gen_sched_write_next),
    .gen_sched_block_start(gen_sched_block_start)
);
