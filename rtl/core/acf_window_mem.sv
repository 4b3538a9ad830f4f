// Window memory

module acf_window_mem
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  line_word_t                                           align_window_pair,
    input  logic                                                 align_window_primer,
    input  logic                                                 ctl_window_fec_bypass,
    input  logic                                                 sched_core_flush_early,
    input  close_event_t                                         sched_window_close,
    input  set_event_t                                           sched_window_clear_early,
    input  fm_port_t        [      FM_BANKS-1:0][FM_NEW_MAX-1:0] upd_window_fm_port,
    input  scan_result_t                                         upd_window_scan,
    output fm_queue_state_t [      FM_BANKS-1:0]                 window_upd_fm_state,
    input  cs_port_t        [      CS_DEPTH-1:0]                 upd_window_cs_port,
    output logic            [    CS_COUNT_W-1:0]                 window_upd_cs_free,
    output logic            [    CW_PER_SET-1:0]                 window_upd_cs_rows,
    output set_event_t                                           window_upd_cs_set,
    output rx_word_t                                             window_deframer_word,
    output rx_word_t                                             window_deframer_next_word,
    output logic            [  CORR_COUNT_W-1:0]                 window_ctl_corr_ones,
    output logic            [  CORR_COUNT_W-1:0]                 window_ctl_corr_zeros,
    output logic                                                 window_ctl_adjusting,
    output logic                                                 core_ctl_uncorr_valid,
    output logic            [UNCORR_COUNT_W-1:0]                 core_ctl_uncorr_count
);

  out_read_t seq_read_early;
  logic [FM_ROWS-1:0] seq_row_read;
  logic [FM_ROWS-1:0][FM_ADDR_W-1:0] seq_row_addr;
  out_read_t store_read_q;
  out_read_t merge_read_q;
  logic seq_rst_n;
  logic table_rst_n;
  logic delay_rst_n;
  logic map_rst_n;
  logic merge_rst_n;
  logic seq_start;
  logic [SET_SEL_W-1:0] seq_start_slot;
  logic [BLOCK_SLOTS-1:0] table_due;
  logic [BLOCK_SLOTS-1:0][GAIN_W-1:0] table_waited;
  logic [SET_SEL_W-1:0] merge_table_slot;
  block_info_t table_read_info;
  logic [DL_ENTRY_W-1:0] delay_read_data;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0] map_tag_q1;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_forward_q1;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_ram_word;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] store_flips_q1;
  logic store_rst_n;
  logic store_flush_q;
  logic merge_flush_q;

  // These show the buffer and bank state to the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DL_BANKS-1:0] delay_buffer_valid;
  logic [DL_BANKS-1:0] delay_buffer_load;
  logic [FM_BANKS-1:0] map_inflight;
  logic [FM_BANKS-1:0] map_ram_en;
  logic [FM_BANKS-1:0] map_ram_we;
  logic [FM_BANKS-1:0][FM_ADDR_W-1:0] map_ram_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Release each subunit through its own stage
  acf_reset_stage u_seq_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(seq_rst_n)
  );

  acf_reset_stage u_table_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(table_rst_n)
  );

  acf_reset_stage u_delay_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(delay_rst_n)
  );

  acf_reset_stage u_map_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(map_rst_n)
  );

  acf_reset_stage u_store_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(store_rst_n)
  );

  acf_reset_stage u_merge_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(merge_rst_n)
  );

  // Output schedule
  acf_out_seq u_out_seq (
      .clk               (clk),
      .rst_n             (seq_rst_n),
      .seq_flush_early   (sched_core_flush_early),
      .sched_window_close(sched_window_close),
      .table_due         (table_due),
      .table_waited      (table_waited),
      .seq_start         (seq_start),
      .seq_start_slot    (seq_start_slot),
      .seq_read_early    (seq_read_early),
      .seq_row_read      (seq_row_read),
      .seq_row_addr      (seq_row_addr)
  );

  // Due blocks, flags and counts
  acf_block_table u_block_table (
      .clk               (clk),
      .rst_n             (table_rst_n),
      .table_flush_early (sched_core_flush_early),
      .sched_window_close(sched_window_close),
      .upd_window_scan   (upd_window_scan),
      .table_start       (seq_start),
      .table_start_slot  (seq_start_slot),
      .table_read_slot   (merge_table_slot),
      .table_due         (table_due),
      .table_waited      (table_waited),
      .table_read_info   (table_read_info)
  );

  // Raw row pairs
  acf_delay_line u_delay_line (
      .clk                   (clk),
      .rst_n                 (delay_rst_n),
      .delay_flush_early     (sched_core_flush_early),
      .align_window_pair     (align_window_pair),
      .align_window_primer   (align_window_primer),
      .delay_read_early      (seq_read_early.dl_read),
      .delay_read_entry_early(seq_read_early.dl_entry),
      .delay_read_data       (delay_read_data),
      .delay_buffer_valid    (delay_buffer_valid),
      .delay_buffer_load     (delay_buffer_load)
  );

  // Flip-map queues, RAMs and tags
  acf_flip_map u_flip_map (
      .clk                     (clk),
      .rst_n                   (map_rst_n),
      .map_flush_early         (sched_core_flush_early),
      .upd_window_fm_port      (upd_window_fm_port),
      .sched_window_clear_early(sched_window_clear_early),
      .map_read_early          (seq_read_early),
      .map_row_read            (seq_row_read),
      .map_row_addr            (seq_row_addr),
      .window_upd_fm_state     (window_upd_fm_state),
      .map_tag_q1              (map_tag_q1),
      .map_forward_q1          (map_forward_q1),
      .map_ram_word            (map_ram_word),
      .map_inflight            (map_inflight),
      .map_ram_en              (map_ram_en),
      .map_ram_we              (map_ram_we),
      .map_ram_addr            (map_ram_addr)
  );

  // Register the flush and the read for the closing store and the output merge, each on its
  // own reset. The reads load in every cycle, so an idle cycle clears them.
  always_ff @(posedge clk or negedge store_rst_n) begin
    if (!store_rst_n) begin
      store_flush_q <= 1'b0;
      store_read_q  <= '0;
    end else begin
      store_flush_q <= sched_core_flush_early;
      store_read_q  <= seq_read_early;
    end
  end

  always_ff @(posedge clk or negedge merge_rst_n) begin
    if (!merge_rst_n) begin
      merge_flush_q <= 1'b0;
      merge_read_q  <= '0;
    end else begin
      merge_flush_q <= sched_core_flush_early;
      merge_read_q  <= seq_read_early;
    end
  end

  // Closing flips kept apart from the flip map
  acf_close_store u_close_store (
      .clk               (clk),
      .rst_n             (store_rst_n),
      .store_flush       (store_flush_q),
      .sched_window_close(sched_window_close),
      .upd_window_cs_port(upd_window_cs_port),
      .store_read        (store_read_q),
      .window_upd_cs_free(window_upd_cs_free),
      .window_upd_cs_rows(window_upd_cs_rows),
      .window_upd_cs_set (window_upd_cs_set),
      .store_flips_q1    (store_flips_q1)
  );

  // Corrected output
  acf_out_merge u_out_merge (
      .clk                      (clk),
      .rst_n                    (merge_rst_n),
      .merge_flush              (merge_flush_q),
      .merge_read               (merge_read_q),
      .ctl_window_fec_bypass    (ctl_window_fec_bypass),
      .delay_read_data          (delay_read_data),
      .map_tag_q1               (map_tag_q1),
      .map_forward_q1           (map_forward_q1),
      .map_ram_word             (map_ram_word),
      .store_flips_q1           (store_flips_q1),
      .merge_table_slot         (merge_table_slot),
      .table_read_info          (table_read_info),
      .window_deframer_word     (window_deframer_word),
      .window_deframer_next_word(window_deframer_next_word),
      .window_ctl_corr_ones     (window_ctl_corr_ones),
      .window_ctl_corr_zeros    (window_ctl_corr_zeros),
      .window_ctl_adjusting     (window_ctl_adjusting),
      .core_ctl_uncorr_valid    (core_ctl_uncorr_valid),
      .core_ctl_uncorr_count    (core_ctl_uncorr_count)
  );

endmodule
