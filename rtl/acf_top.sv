// Arcata-FEC top level

module acf_top
  import acf_pkg::*;
  import acf_ctl_pkg::*;
  import acf_overhead_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [APB_PROT_W-1:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,
    input  logic                  s_client_tvalid,
    output logic                  s_client_tready,
    input  logic [  CLIENT_W-1:0] s_client_tdata,
    input  logic [    CHAN_W-1:0] s_client_tdest,
    output logic                  m_client_tvalid,
    output logic [  CLIENT_W-1:0] m_client_tdata,
    output logic [    CHAN_W-1:0] m_client_tdest,
    output logic                  m_client_tuser,
    input  logic                  s_gcc_tvalid,
    output logic                  s_gcc_tready,
    input  logic [GCC_BYTE_W-1:0] s_gcc_tdata,
    output logic                  m_gcc_tvalid,
    input  logic                  m_gcc_tready,
    output logic [GCC_BYTE_W-1:0] m_gcc_tdata,
    output logic [    LINE_W-1:0] tx_line_data,
    input  logic [    LINE_W-1:0] rx_line_data
);

  logic                                              sync_rst_n;
  logic                                              client_tx_rst_n;
  logic                                              framer_rst_n;
  logic                                              encoder_rst_n;
  logic                                              line_rst_n;
  logic                                              align_rst_n;
  logic                                              gen_rst_n;
  logic                                              deframer_rst_n;
  logic                                              client_rx_rst_n;
  logic                                              ctl_tx_srst;
  logic                                              ctl_rx_srst;
  logic                                              ctl_rx_srst_next;

  tx_mode_t                                          ctl_client_mode;
  tx_info_t                                          client_framer_info;
  tx_info_t                                          framer_encoder_info;
  line_word_t                                        encoder_line_word;
  logic                                              client_ctl_frame_end;
  slot_word_t                                        client_rx_slot;
  logic         [      CHANNELS-1:0]                 client_ctl_underrun;
  logic         [      CHANNELS-1:0][DROP_INC_W-1:0] client_ctl_drop_count;
  logic                                              framer_ctl_bei_take;
  logic                                              ctl_framer_bdi;
  logic         [      OH_BEI_W-1:0]                 ctl_framer_bei;

  logic                                              ctl_line_prbs_gen_en;
  logic                                              ctl_line_prbs_chk_en;
  logic                                              ctl_line_loopback;
  logic                                              ctl_line_err_ratio_en;
  logic         [     ERR_GAP_W-1:0]                 ctl_line_err_gap;
  logic                                              ctl_line_err_burst_en;
  logic         [      CW_POS_W-1:0]                 ctl_line_burst_pos;
  logic         [      CW_POS_W-1:0]                 ctl_line_burst_len;
  logic         [    WORD_IDX_W-1:0]                 ctl_line_burst_word;
  logic         [        LINE_W-1:0]                 line_align_data;
  logic         [    LINE_CNT_W-1:0]                 line_ctl_prbs_err;

  logic         [ ALIGN_FIELD_W-1:0]                 ctl_align_limit;
  logic         [ ALIGN_FIELD_W-1:0]                 ctl_align_n_lock;
  logic         [ ALIGN_FIELD_W-1:0]                 ctl_align_n_loss;
  line_word_t                                        align_gen_pair;
  logic                                              align_gen_primer;
  align_state_e                                      align_ctl_state;
  logic                                              align_ctl_in_frame;
  logic                                              align_ctl_lof_event;
  gen_write_t                                        gen_upd_write;
  // The core finds block starts from the pair index of gen_upd_write
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                              gen_sched_block_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              gen_sched_write_next;
  logic         [           W_W-1:0]                 ctl_core_w;
  logic         [           W_W-1:0]                 ctl_core_w_loaded;
  logic                                              ctl_window_fec_bypass;

  logic                                              ctl_deframer_fec_bypass;
  logic                                              ctl_client_loopback;
  rx_word_t                                          window_deframer_word;
  rx_word_t                                          window_deframer_next_word;
  logic         [    CORR_INC_W-1:0]                 window_ctl_corr_ones;
  logic         [    CORR_INC_W-1:0]                 window_ctl_corr_zeros;
  logic                                              window_ctl_adjusting;
  logic                                              core_ctl_uncorr_valid;
  logic         [UNCORR_COUNT_W-1:0]                 core_ctl_uncorr_count;
  logic         [   DEFER_INC_W-1:0]                 core_ctl_deferred;
  logic         [           W_W-1:0]                 core_ctl_w_in_use;

  rx_info_t                                          deframer_client_info;
  rx_info_t                                          deframer_client_next_info;
  logic         [        CHAN_W-1:0]                 deframer_client_chan;
  logic                                              deframer_ctl_frame_start;
  logic                                              deframer_ctl_gcc_drop;
  logic                                              deframer_ctl_lomf;
  logic                                              deframer_ctl_rx_bdi;
  logic                                              deframer_ctl_bei_valid;
  logic         [      OH_BEI_W-1:0]                 deframer_ctl_bei;
  logic                                              deframer_ctl_mode_mismatch;
  logic         [        CHAN_W-1:0]                 deframer_ctl_chan;

  // Synchronize the reset release
  acf_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(sync_rst_n)
  );

  // Release each unit through its own stage. The control unit and the decoding
  // core take the synchronized reset and place their stages inside, so that
  // every flop leaves reset on the same edge.
  acf_reset_stage u_client_tx_reset (
      .clk(clk),
      .rst_n_in(sync_rst_n),
      .rst_n_out(client_tx_rst_n)
  );

  acf_reset_stage u_framer_reset (
      .clk(clk),
      .rst_n_in(sync_rst_n),
      .rst_n_out(framer_rst_n)
  );

  acf_reset_stage u_encoder_reset (
      .clk(clk),
      .rst_n_in(sync_rst_n),
      .rst_n_out(encoder_rst_n)
  );

  acf_reset_stage u_line_reset (
      .clk(clk),
      .rst_n_in(sync_rst_n),
      .rst_n_out(line_rst_n)
  );

  acf_reset_stage u_align_reset (
      .clk(clk),
      .rst_n_in(sync_rst_n),
      .rst_n_out(align_rst_n)
  );

  acf_reset_stage u_gen_reset (
      .clk(clk),
      .rst_n_in(sync_rst_n),
      .rst_n_out(gen_rst_n)
  );

  acf_reset_stage u_deframer_reset (
      .clk(clk),
      .rst_n_in(sync_rst_n),
      .rst_n_out(deframer_rst_n)
  );

  acf_reset_stage u_client_rx_reset (
      .clk(clk),
      .rst_n_in(sync_rst_n),
      .rst_n_out(client_rx_rst_n)
  );

  // Registers, shadows, mode sequencer and counters
  acf_ctl u_ctl (
      .clk(clk),
      .rst_n(sync_rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .ctl_tx_srst(ctl_tx_srst),
      .ctl_rx_srst(ctl_rx_srst),
      .ctl_rx_srst_next(ctl_rx_srst_next),
      .client_ctl_frame_end(client_ctl_frame_end),
      .ctl_client_mode(ctl_client_mode),
      .ctl_line_prbs_gen_en(ctl_line_prbs_gen_en),
      .ctl_line_err_ratio_en(ctl_line_err_ratio_en),
      .ctl_line_err_gap(ctl_line_err_gap),
      .ctl_line_err_burst_en(ctl_line_err_burst_en),
      .ctl_line_burst_pos(ctl_line_burst_pos),
      .ctl_line_burst_len(ctl_line_burst_len),
      .ctl_line_burst_word(ctl_line_burst_word),
      .ctl_line_loopback(ctl_line_loopback),
      .align_ctl_state(align_ctl_state),
      .align_ctl_in_frame(align_ctl_in_frame),
      .align_ctl_lof_event(align_ctl_lof_event),
      .deframer_ctl_frame_start(deframer_ctl_frame_start),
      .deframer_ctl_gcc_drop(deframer_ctl_gcc_drop),
      .deframer_ctl_lomf(deframer_ctl_lomf),
      .deframer_ctl_rx_bdi(deframer_ctl_rx_bdi),
      .deframer_ctl_bei_valid(deframer_ctl_bei_valid),
      .deframer_ctl_bei(deframer_ctl_bei),
      .deframer_ctl_mode_mismatch(deframer_ctl_mode_mismatch),
      .deframer_ctl_chan(deframer_ctl_chan),
      .ctl_align_limit(ctl_align_limit),
      .ctl_align_n_lock(ctl_align_n_lock),
      .ctl_align_n_loss(ctl_align_n_loss),
      .ctl_core_w(ctl_core_w),
      .ctl_core_w_loaded(ctl_core_w_loaded),
      .ctl_window_fec_bypass(ctl_window_fec_bypass),
      .ctl_deframer_fec_bypass(ctl_deframer_fec_bypass),
      .ctl_line_prbs_chk_en(ctl_line_prbs_chk_en),
      .ctl_client_loopback(ctl_client_loopback),
      .window_ctl_corr_ones(window_ctl_corr_ones),
      .window_ctl_corr_zeros(window_ctl_corr_zeros),
      .core_ctl_uncorr_valid(core_ctl_uncorr_valid),
      .core_ctl_uncorr_count(core_ctl_uncorr_count),
      .core_ctl_deferred(core_ctl_deferred),
      .window_ctl_adjusting(window_ctl_adjusting),
      .core_ctl_w_in_use(core_ctl_w_in_use),
      .client_ctl_underrun(client_ctl_underrun),
      .client_ctl_drop_count(client_ctl_drop_count),
      .line_ctl_prbs_err(line_ctl_prbs_err),
      .framer_ctl_bei_take(framer_ctl_bei_take),
      .ctl_framer_bdi(ctl_framer_bdi),
      .ctl_framer_bei(ctl_framer_bei)
  );

  // Transmit client adapter
  acf_client_tx u_client_tx (
      .clk(clk),
      .rst_n(client_tx_rst_n),
      .tx_srst(ctl_tx_srst),
      .s_client_tvalid(s_client_tvalid),
      .s_client_tready(s_client_tready),
      .s_client_tdata(s_client_tdata),
      .s_client_tdest(s_client_tdest),
      .ctl_client_mode(ctl_client_mode),
      .client_framer_info(client_framer_info),
      .client_ctl_frame_end(client_ctl_frame_end),
      .client_rx_slot(client_rx_slot),
      .client_ctl_underrun(client_ctl_underrun),
      .client_ctl_drop_count(client_ctl_drop_count)
  );

  // Transmit framer
  acf_tx_framer u_tx_framer (
      .clk(clk),
      .rst_n(framer_rst_n),
      .tx_srst(ctl_tx_srst),
      .client_framer_info(client_framer_info),
      .s_gcc_tvalid(s_gcc_tvalid),
      .s_gcc_tdata(s_gcc_tdata),
      .s_gcc_tready(s_gcc_tready),
      .ctl_framer_bdi(ctl_framer_bdi),
      .ctl_framer_bei(ctl_framer_bei),
      .framer_ctl_bei_take(framer_ctl_bei_take),
      .framer_encoder_info(framer_encoder_info)
  );

  // Staircase encoder
  acf_stc_encoder u_stc_encoder (
      .clk(clk),
      .rst_n(encoder_rst_n),
      .tx_srst(ctl_tx_srst),
      .framer_encoder_info(framer_encoder_info),
      .encoder_line_word(encoder_line_word)
  );

  // Line PRBS, error insertion and loopback
  acf_line_stage u_line_stage (
      .clk(clk),
      .rst_n(line_rst_n),
      .tx_srst(ctl_tx_srst),
      .encoder_line_word(encoder_line_word),
      .rx_line_data(rx_line_data),
      .ctl_line_prbs_gen_en(ctl_line_prbs_gen_en),
      .ctl_line_prbs_chk_en(ctl_line_prbs_chk_en),
      .ctl_line_loopback(ctl_line_loopback),
      .ctl_line_err_ratio_en(ctl_line_err_ratio_en),
      .ctl_line_err_gap(ctl_line_err_gap),
      .ctl_line_err_burst_en(ctl_line_err_burst_en),
      .ctl_line_burst_pos(ctl_line_burst_pos),
      .ctl_line_burst_len(ctl_line_burst_len),
      .ctl_line_burst_word(ctl_line_burst_word),
      .tx_line_data(tx_line_data),
      .line_align_data(line_align_data),
      .line_ctl_prbs_err(line_ctl_prbs_err)
  );

  // Frame aligner
  acf_frame_aligner u_frame_aligner (
      .clk(clk),
      .rst_n(align_rst_n),
      .rx_srst(ctl_rx_srst),
      .line_align_data(line_align_data),
      .ctl_align_limit(ctl_align_limit),
      .ctl_align_n_lock(ctl_align_n_lock),
      .ctl_align_n_loss(ctl_align_n_loss),
      .align_gen_pair(align_gen_pair),
      .align_gen_primer(align_gen_primer),
      .align_ctl_state(align_ctl_state),
      .align_ctl_in_frame(align_ctl_in_frame),
      .align_ctl_lof_event(align_ctl_lof_event)
  );

  // Syndrome generator
  acf_syn_gen u_syn_gen (
      .clk(clk),
      .rst_n(gen_rst_n),
      .rx_srst(ctl_rx_srst),
      .align_gen_pair(align_gen_pair),
      .align_gen_primer(align_gen_primer),
      .gen_upd_write(gen_upd_write),
      .gen_sched_write_next(gen_sched_write_next),
      .gen_sched_block_start(gen_sched_block_start)
  );

  // Decoding core and window memory
  acf_dec_core u_dec_core (
      .clk(clk),
      .rst_n(sync_rst_n),
      .rx_srst(ctl_rx_srst),
      .rx_srst_next(ctl_rx_srst_next),
      .align_window_pair(align_gen_pair),
      .align_window_primer(align_gen_primer),
      .gen_upd_write(gen_upd_write),
      .gen_sched_write_next(gen_sched_write_next),
      .ctl_core_w(ctl_core_w),
      .ctl_core_w_loaded(ctl_core_w_loaded),
      .deframer_core_frame_start(deframer_ctl_frame_start),
      .align_core_in_frame(align_ctl_in_frame),
      .ctl_window_fec_bypass(ctl_window_fec_bypass),
      .window_deframer_word(window_deframer_word),
      .window_deframer_next_word(window_deframer_next_word),
      .window_ctl_corr_ones(window_ctl_corr_ones),
      .window_ctl_corr_zeros(window_ctl_corr_zeros),
      .window_ctl_adjusting(window_ctl_adjusting),
      .core_ctl_uncorr_valid(core_ctl_uncorr_valid),
      .core_ctl_uncorr_count(core_ctl_uncorr_count),
      .core_ctl_deferred(core_ctl_deferred),
      .core_ctl_w_in_use(core_ctl_w_in_use)
  );

  // Receive deframer
  acf_rx_deframer u_rx_deframer (
      .clk(clk),
      .rst_n(deframer_rst_n),
      .rx_srst(ctl_rx_srst),
      .window_deframer_word(window_deframer_word),
      .window_deframer_next_word(window_deframer_next_word),
      .align_deframer_in_frame(align_ctl_in_frame),
      .ctl_deframer_fec_bypass(ctl_deframer_fec_bypass),
      .deframer_client_info(deframer_client_info),
      .deframer_client_next_info(deframer_client_next_info),
      .deframer_client_chan(deframer_client_chan),
      .m_gcc_tvalid(m_gcc_tvalid),
      .m_gcc_tdata(m_gcc_tdata),
      .m_gcc_tready(m_gcc_tready),
      .deframer_ctl_frame_start(deframer_ctl_frame_start),
      .deframer_ctl_gcc_drop(deframer_ctl_gcc_drop),
      .deframer_ctl_lomf(deframer_ctl_lomf),
      .deframer_ctl_rx_bdi(deframer_ctl_rx_bdi),
      .deframer_ctl_bei_valid(deframer_ctl_bei_valid),
      .deframer_ctl_bei(deframer_ctl_bei),
      .deframer_ctl_mode_mismatch(deframer_ctl_mode_mismatch),
      .deframer_ctl_chan(deframer_ctl_chan)
  );

  // Receive client adapter
  acf_client_rx u_client_rx (
      .clk(clk),
      .rst_n(client_rx_rst_n),
      .rx_srst(ctl_rx_srst),
      .deframer_client_info(deframer_client_info),
      .deframer_client_next_info(deframer_client_next_info),
      .deframer_client_chan(deframer_client_chan),
      .ctl_client_loopback(ctl_client_loopback),
      .client_rx_slot(client_rx_slot),
      .m_client_tvalid(m_client_tvalid),
      .m_client_tdata(m_client_tdata),
      .m_client_tdest(m_client_tdest),
      .m_client_tuser(m_client_tuser)
  );

endmodule
