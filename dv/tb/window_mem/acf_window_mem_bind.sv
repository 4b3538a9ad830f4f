// Window memory checker binding

bind acf_window_mem acf_window_mem_chk u_acf_window_mem_chk (
    .clk                      (clk),
    .rst_n                    (seq_rst_n),
    .sched_core_flush         (u_out_seq.flush_q),
    .sched_window_close       (sched_window_close),
    .sched_window_clear_early (sched_window_clear_early),
    .upd_window_fm_port       (upd_window_fm_port),
    .window_upd_fm_state      (window_upd_fm_state),
    .window_deframer_word     (window_deframer_word),
    .window_deframer_next_word(window_deframer_next_word),
    .read_q                   (merge_read_q),
    .upd_window_cs_port       (upd_window_cs_port),
    .window_upd_cs_free       (window_upd_cs_free),
    .store_flips_q1           (store_flips_q1),
    .map_inflight             (map_inflight),
    .map_ram_en               (map_ram_en),
    .map_ram_we               (map_ram_we),
    .map_ram_addr             (map_ram_addr),
    .map_tag_q1               (map_tag_q1),
    .map_forward_q1           (map_forward_q1),
    .map_ram_word             (map_ram_word),
    .delay_buffer_valid       (delay_buffer_valid),
    .delay_buffer_load        (delay_buffer_load)
);
