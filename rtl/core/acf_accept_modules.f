rtl/core/acf_accept_group.sv
rtl/core/acf_accept_syn_mux.sv
rtl/core/acf_accept_fm_mux.sv
rtl/core/acf_accept_rank.sv
rtl/core/acf_accept_word_mask.sv
rtl/core/acf_accept_fm_port.sv
rtl/core/acf_accept.sv
rtl/core/acf_accept_pipe.sv
rtl/core/acf_syn_queue.sv
