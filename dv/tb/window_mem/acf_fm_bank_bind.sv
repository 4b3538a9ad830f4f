// Flip-map bank checker binding

bind acf_fm_bank acf_fm_bank_chk u_fm_bank_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bank_flush      (flush_q),
    .bank_port       (bank_port),
    .bank_clear      (clear_q),
    .bank_clear_slot (clear_slot_q),
    .bank_out_read   (bank_out_read),
    .bank_out_addr   (bank_out_addr),
    .bank_state      (bank_state),
    .bank_out_tag    (bank_out_tag),
    .bank_out_forward(bank_out_forward),
    .bank_ram_rdata  (bank_ram_rdata),
    .bank_inflight   (bank_inflight),
    .bank_ram_en     (bank_ram_en),
    .bank_ram_we     (bank_ram_we),
    .bank_ram_addr   (bank_ram_addr),
    .watch_addr      ('0)
);
