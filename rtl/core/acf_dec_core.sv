// Receive decoding core

module acf_dec_core
  import acf_pkg::*;
  import acf_core_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            rx_srst,
    input  logic                            rx_srst_next,
    input  line_word_t                      align_window_pair,
    input  logic                            align_window_primer,
    input  gen_write_t                      gen_upd_write,
    input  logic                            gen_sched_write_next,
    input  logic       [           W_W-1:0] ctl_core_w,
    input  logic       [           W_W-1:0] ctl_core_w_loaded,
    input  logic                            deframer_core_frame_start,
    input  logic                            align_core_in_frame,
    input  logic                            ctl_window_fec_bypass,
    output rx_word_t                        window_deframer_word,
    output rx_word_t                        window_deframer_next_word,
    output logic       [  CORR_COUNT_W-1:0] window_ctl_corr_ones,
    output logic       [  CORR_COUNT_W-1:0] window_ctl_corr_zeros,
    output logic                            window_ctl_adjusting,
    output logic                            core_ctl_uncorr_valid,
    output logic       [UNCORR_COUNT_W-1:0] core_ctl_uncorr_count,
    output logic       [    DEFERRED_W-1:0] core_ctl_deferred,
    output logic       [           W_W-1:0] core_ctl_w_in_use
);

  logic                                              sched_core_flush_early;
  logic            [  SET_SEL_W-1:0]                 sched_upd_forming_early;
  slot_state_t                                       sched_upd_slot;
  logic                                              sched_upd_issue_valid_early;
  logic            [ISSUE_IDX_W-1:0]                 sched_upd_issue_index_early;
  set_event_t                                        sched_upd_retire;
  logic            [   SET_MEMS-1:0]                 sched_upd_clear_early;
  close_event_t                                      sched_window_close;
  set_event_t                                        sched_window_clear_early;
  scan_result_t                                      upd_window_scan;
  fm_port_t        [   FM_BANKS-1:0][FM_NEW_MAX-1:0] upd_window_fm_port;
  fm_queue_state_t [   FM_BANKS-1:0]                 window_upd_fm_state;
  cs_port_t        [   CS_DEPTH-1:0]                 upd_window_cs_port;
  logic            [ CS_COUNT_W-1:0]                 window_upd_cs_free;
  logic            [ CW_PER_SET-1:0]                 window_upd_cs_rows;
  set_event_t                                        window_upd_cs_set;
  logic                                              sched_rst_n;
  logic                                              upd_rst_n;

  // Release each subunit through its own stage
  acf_reset_stage u_sched_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sched_rst_n)
  );

  acf_reset_stage u_upd_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(upd_rst_n)
  );

  // Epochs, slots and window bookkeeping
  acf_iter_sched u_iter_sched (
      .clk                        (clk),
      .rst_n                      (sched_rst_n),
      .rx_srst                    (rx_srst),
      .rx_srst_next               (rx_srst_next),
      .gen_upd_write              (gen_upd_write),
      .gen_sched_write_next       (gen_sched_write_next),
      .ctl_core_w                 (ctl_core_w),
      .ctl_core_w_loaded          (ctl_core_w_loaded),
      .deframer_core_frame_start  (deframer_core_frame_start),
      .align_core_in_frame        (align_core_in_frame),
      .sched_core_flush_early     (sched_core_flush_early),
      .sched_upd_forming_early    (sched_upd_forming_early),
      .sched_upd_slot             (sched_upd_slot),
      .sched_upd_issue_valid_early(sched_upd_issue_valid_early),
      .sched_upd_issue_index_early(sched_upd_issue_index_early),
      .sched_upd_retire           (sched_upd_retire),
      .sched_upd_clear_early      (sched_upd_clear_early),
      .sched_window_close         (sched_window_close),
      .sched_window_clear_early   (sched_window_clear_early),
      .core_ctl_w_in_use          (core_ctl_w_in_use)
  );

  // Set memories, lanes and syndrome queues
  acf_upd_path u_upd_path (
      .clk                        (clk),
      .rst_n                      (upd_rst_n),
      .gen_upd_write              (gen_upd_write),
      .sched_core_flush_early     (sched_core_flush_early),
      .sched_upd_forming_early    (sched_upd_forming_early),
      .sched_upd_slot             (sched_upd_slot),
      .sched_upd_issue_valid_early(sched_upd_issue_valid_early),
      .sched_upd_issue_index_early(sched_upd_issue_index_early),
      .sched_upd_retire           (sched_upd_retire),
      .sched_upd_clear_early      (sched_upd_clear_early),
      .window_upd_fm_state        (window_upd_fm_state),
      .upd_window_fm_port         (upd_window_fm_port),
      .window_upd_cs_free         (window_upd_cs_free),
      .upd_window_cs_port         (upd_window_cs_port),
      .window_upd_cs_rows         (window_upd_cs_rows),
      .window_upd_cs_set          (window_upd_cs_set),
      .upd_window_scan            (upd_window_scan),
      .core_ctl_deferred          (core_ctl_deferred)
  );

  // Delay line, flip map and output, released by stages of their own
  acf_window_mem u_window_mem (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .align_window_pair        (align_window_pair),
      .align_window_primer      (align_window_primer),
      .ctl_window_fec_bypass    (ctl_window_fec_bypass),
      .sched_core_flush_early   (sched_core_flush_early),
      .sched_window_close       (sched_window_close),
      .sched_window_clear_early (sched_window_clear_early),
      .upd_window_fm_port       (upd_window_fm_port),
      .upd_window_scan          (upd_window_scan),
      .window_upd_fm_state      (window_upd_fm_state),
      .upd_window_cs_port       (upd_window_cs_port),
      .window_upd_cs_free       (window_upd_cs_free),
      .window_upd_cs_rows       (window_upd_cs_rows),
      .window_upd_cs_set        (window_upd_cs_set),
      .window_deframer_word     (window_deframer_word),
      .window_deframer_next_word(window_deframer_next_word),
      .window_ctl_corr_ones     (window_ctl_corr_ones),
      .window_ctl_corr_zeros    (window_ctl_corr_zeros),
      .window_ctl_adjusting     (window_ctl_adjusting),
      .core_ctl_uncorr_valid    (core_ctl_uncorr_valid),
      .core_ctl_uncorr_count    (core_ctl_uncorr_count)
  );

endmodule
