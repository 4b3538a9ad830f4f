// Control RX_SRST prediction proof harness

module acf_ctl_srst_formal
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic         [    APB_ADDR_W-1:0]                 paddr,
    input logic                                              psel,
    input logic                                              penable,
    input logic                                              pwrite,
    input logic         [    APB_DATA_W-1:0]                 pwdata,
    input logic         [    APB_STRB_W-1:0]                 pstrb,
    input logic         [    APB_PROT_W-1:0]                 pprot,
    input logic                                              client_ctl_frame_end,
    input align_state_e                                      align_ctl_state,
    input logic                                              align_ctl_in_frame,
    input logic                                              align_ctl_lof_event,
    input logic                                              deframer_ctl_frame_start,
    input logic                                              deframer_ctl_gcc_drop,
    input logic                                              deframer_ctl_lomf,
    input logic                                              deframer_ctl_rx_bdi,
    input logic                                              deframer_ctl_bei_valid,
    input logic         [      OH_BEI_W-1:0]                 deframer_ctl_bei,
    input logic                                              deframer_ctl_mode_mismatch,
    input logic         [        CHAN_W-1:0]                 deframer_ctl_chan,
    input logic         [    CORR_INC_W-1:0]                 window_ctl_corr_ones,
    input logic         [    CORR_INC_W-1:0]                 window_ctl_corr_zeros,
    input logic                                              core_ctl_uncorr_valid,
    input logic         [UNCORR_COUNT_W-1:0]                 core_ctl_uncorr_count,
    input logic         [   DEFER_INC_W-1:0]                 core_ctl_deferred,
    input logic                                              window_ctl_adjusting,
    input logic         [           W_W-1:0]                 core_ctl_w_in_use,
    input logic         [      CHANNELS-1:0]                 client_ctl_underrun,
    input logic         [      CHANNELS-1:0][DROP_INC_W-1:0] client_ctl_drop_count,
    input logic         [    PRBS_INC_W-1:0]                 line_ctl_prbs_err,
    input logic                                              framer_ctl_bei_take
);

  logic     [   APB_DATA_W-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;
  logic                         ctl_tx_srst;
  logic                         ctl_rx_srst;
  logic                         ctl_rx_srst_next;
  tx_mode_t                     ctl_client_mode;
  logic                         ctl_line_prbs_gen_en;
  logic                         ctl_line_err_ratio_en;
  logic     [    ERR_GAP_W-1:0] ctl_line_err_gap;
  logic                         ctl_line_err_burst_en;
  logic     [  BURST_POS_W-1:0] ctl_line_burst_pos;
  logic     [  BURST_POS_W-1:0] ctl_line_burst_len;
  logic     [   WORD_IDX_W-1:0] ctl_line_burst_word;
  logic                         ctl_line_loopback;
  logic     [ALIGN_FIELD_W-1:0] ctl_align_limit;
  logic     [ALIGN_FIELD_W-1:0] ctl_align_n_lock;
  logic     [ALIGN_FIELD_W-1:0] ctl_align_n_loss;
  logic     [          W_W-1:0] ctl_core_w;
  logic     [          W_W-1:0] ctl_core_w_next;
  logic                         ctl_window_fec_bypass;
  logic                         ctl_deframer_fec_bypass;
  logic                         ctl_line_prbs_chk_en;
  logic                         ctl_client_loopback;
  logic                         ctl_framer_bdi;
  logic     [     OH_BEI_W-1:0] ctl_framer_bei;

  acf_ctl dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .paddr                     (paddr),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .irq                       (irq),
      .ctl_tx_srst               (ctl_tx_srst),
      .ctl_rx_srst               (ctl_rx_srst),
      .ctl_rx_srst_next          (ctl_rx_srst_next),
      .client_ctl_frame_end      (client_ctl_frame_end),
      .ctl_client_mode           (ctl_client_mode),
      .ctl_line_prbs_gen_en      (ctl_line_prbs_gen_en),
      .ctl_line_err_ratio_en     (ctl_line_err_ratio_en),
      .ctl_line_err_gap          (ctl_line_err_gap),
      .ctl_line_err_burst_en     (ctl_line_err_burst_en),
      .ctl_line_burst_pos        (ctl_line_burst_pos),
      .ctl_line_burst_len        (ctl_line_burst_len),
      .ctl_line_burst_word       (ctl_line_burst_word),
      .ctl_line_loopback         (ctl_line_loopback),
      .align_ctl_state           (align_ctl_state),
      .align_ctl_in_frame        (align_ctl_in_frame),
      .align_ctl_lof_event       (align_ctl_lof_event),
      .deframer_ctl_frame_start  (deframer_ctl_frame_start),
      .deframer_ctl_gcc_drop     (deframer_ctl_gcc_drop),
      .deframer_ctl_lomf         (deframer_ctl_lomf),
      .deframer_ctl_rx_bdi       (deframer_ctl_rx_bdi),
      .deframer_ctl_bei_valid    (deframer_ctl_bei_valid),
      .deframer_ctl_bei          (deframer_ctl_bei),
      .deframer_ctl_mode_mismatch(deframer_ctl_mode_mismatch),
      .deframer_ctl_chan         (deframer_ctl_chan),
      .ctl_align_limit           (ctl_align_limit),
      .ctl_align_n_lock          (ctl_align_n_lock),
      .ctl_align_n_loss          (ctl_align_n_loss),
      .ctl_core_w                (ctl_core_w),
      .ctl_core_w_next           (ctl_core_w_next),
      .ctl_window_fec_bypass     (ctl_window_fec_bypass),
      .ctl_deframer_fec_bypass   (ctl_deframer_fec_bypass),
      .ctl_line_prbs_chk_en      (ctl_line_prbs_chk_en),
      .ctl_client_loopback       (ctl_client_loopback),
      .window_ctl_corr_ones      (window_ctl_corr_ones),
      .window_ctl_corr_zeros     (window_ctl_corr_zeros),
      .core_ctl_uncorr_valid     (core_ctl_uncorr_valid),
      .core_ctl_uncorr_count     (core_ctl_uncorr_count),
      .core_ctl_deferred         (core_ctl_deferred),
      .window_ctl_adjusting      (window_ctl_adjusting),
      .core_ctl_w_in_use         (core_ctl_w_in_use),
      .client_ctl_underrun       (client_ctl_underrun),
      .client_ctl_drop_count     (client_ctl_drop_count),
      .line_ctl_prbs_err         (line_ctl_prbs_err),
      .framer_ctl_bei_take       (framer_ctl_bei_take),
      .ctl_framer_bdi            (ctl_framer_bdi),
      .ctl_framer_bei            (ctl_framer_bei)
  );

  // Start in reset, then let the reset fall and release in any cycle
  logic past_reset_q = 1'b0;

  always_ff @(posedge clk) past_reset_q <= 1'b1;

  always_comb if (!past_reset_q) assume (!rst_n);

  // Follow the APB transfer, idle before the first cycle
  logic                  setup_q = 1'b0;
  logic                  waiting_q = 1'b0;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic                  pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [APB_STRB_W-1:0] pstrb_q;

  always_ff @(posedge clk) begin
    setup_q   <= psel & ~penable;
    waiting_q <= psel & penable & ~pready;
    paddr_q   <= paddr;
    pwrite_q  <= pwrite;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
  end

  // Keep to the APB4 transfer rules
  always_comb if (penable) assume (psel);
  always_comb if (setup_q || waiting_q) assume (psel && penable);
  always_comb if (setup_q || waiting_q) assume (paddr == paddr_q && pwrite == pwrite_q);
  always_comb if (setup_q || waiting_q) assume (pwdata == pwdata_q && pstrb == pstrb_q);
  always_comb if (!setup_q && !waiting_q) assume (!penable);

  // Check RX_SRST of the next cycle, also in reset
  logic srst_next_ok;

  assign srst_next_ok = ctl_rx_srst_next == dut.u_regs.ctrl_next.rx_srst;

  always_comb assert (srst_next_ok);

endmodule
