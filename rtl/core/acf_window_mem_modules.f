rtl/core/acf_delay_line.sv
rtl/core/acf_fm_bank.sv
rtl/core/acf_fm_read.sv
rtl/core/acf_flip_map.sv
rtl/core/acf_block_table.sv
rtl/core/acf_out_seq.sv
rtl/core/acf_close_store.sv
rtl/core/acf_out_merge.sv
rtl/core/acf_window_mem.sv
