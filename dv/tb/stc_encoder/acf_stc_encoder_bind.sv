// Staircase encoder checker binding

bind acf_stc_encoder acf_stc_encoder_chk u_acf_stc_encoder_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .tx_srst            (tx_srst),
    .framer_encoder_info(framer_encoder_info),
    .encoder_line_word  (encoder_line_word)
);
