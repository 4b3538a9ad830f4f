// Monitor and control

module acf_ctl
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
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

    // Soft resets
    output logic ctl_tx_srst,
    output logic ctl_rx_srst,
    output logic ctl_rx_srst_next,

    // Transmit configuration
    input  logic                       client_ctl_frame_end,
    output tx_mode_t                   ctl_client_mode,
    output logic                       ctl_line_prbs_gen_en,
    output logic                       ctl_line_err_ratio_en,
    output logic     [  ERR_GAP_W-1:0] ctl_line_err_gap,
    output logic                       ctl_line_err_burst_en,
    output logic     [BURST_POS_W-1:0] ctl_line_burst_pos,
    output logic     [BURST_POS_W-1:0] ctl_line_burst_len,
    output logic     [ WORD_IDX_W-1:0] ctl_line_burst_word,
    output logic                       ctl_line_loopback,

    // Receive status and configuration
    input  align_state_e                     align_ctl_state,
    input  logic                             align_ctl_in_frame,
    input  logic                             align_ctl_lof_event,
    input  logic                             deframer_ctl_frame_start,
    input  logic                             deframer_ctl_gcc_drop,
    input  logic                             deframer_ctl_lomf,
    input  logic                             deframer_ctl_rx_bdi,
    input  logic                             deframer_ctl_bei_valid,
    input  logic         [     OH_BEI_W-1:0] deframer_ctl_bei,
    input  logic                             deframer_ctl_mode_mismatch,
    input  logic         [       CHAN_W-1:0] deframer_ctl_chan,
    output logic         [ALIGN_FIELD_W-1:0] ctl_align_limit,
    output logic         [ALIGN_FIELD_W-1:0] ctl_align_n_lock,
    output logic         [ALIGN_FIELD_W-1:0] ctl_align_n_loss,
    output logic         [          W_W-1:0] ctl_core_w,
    output logic         [          W_W-1:0] ctl_core_w_loaded,
    output logic                             ctl_window_fec_bypass,
    output logic                             ctl_deframer_fec_bypass,
    output logic                             ctl_line_prbs_chk_en,
    output logic                             ctl_client_loopback,

    // Decoder statistics
    input logic [    CORR_INC_W-1:0] window_ctl_corr_ones,
    input logic [    CORR_INC_W-1:0] window_ctl_corr_zeros,
    input logic                      core_ctl_uncorr_valid,
    input logic [UNCORR_COUNT_W-1:0] core_ctl_uncorr_count,
    input logic [   DEFER_INC_W-1:0] core_ctl_deferred,
    input logic                      window_ctl_adjusting,
    input logic [           W_W-1:0] core_ctl_w_in_use,

    // Transmit statistics
    input logic [  CHANNELS-1:0]                 client_ctl_underrun,
    input logic [  CHANNELS-1:0][DROP_INC_W-1:0] client_ctl_drop_count,
    input logic [PRBS_INC_W-1:0]                 line_ctl_prbs_err,

    // Backward indications to the framer
    input  logic                framer_ctl_bei_take,
    output logic                ctl_framer_bdi,
    output logic [OH_BEI_W-1:0] ctl_framer_bei
);

  cfg_regs_t                               cfg;
  logic                                    rx_cfg_write;
  logic        [     W_W-1:0]              rx_cfg_w_next;
  tx_shadow_t                              tx_shadow;
  rx_shadow_t                              rx_shadow;
  status_reg_t                             status;
  logic        [   IRQ_W-1:0]              irq_status;
  logic        [   IRQ_W-1:0]              irq_mask;
  logic        [   IRQ_W-1:0]              irq_clear;
  logic                                    irq_mask_write;
  logic        [   IRQ_W-1:0]              irq_mask_data;
  logic        [ COUNT_W-1:0]              pre_fec;
  logic        [COUNTERS-1:0][COUNT_W-1:0] counter_value;
  logic        [COUNTERS-1:0]              counter_clear;
  logic                                    lof;
  logic                                    mode_mismatch_status;
  logic                                    unit_rst_n;
  logic                                    apb_ready_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The protection type is accepted and ignored.
  logic                                    unused_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_pprot = ^pprot;

  // Release the control logic through its own stage
  acf_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(unit_rst_n)
  );

  // Drive pready from a copy of the stage rather than from the reset net, so
  // that the port does not load the reset tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
    end
  end

  // Register file
  acf_apb_regs u_regs (
      .clk(clk),
      .rst_n(unit_rst_n),
      .ready_rst_n(rst_n),
      .ready(apb_ready_q),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq_status(irq_status),
      .irq_mask(irq_mask),
      .status(status),
      .pre_fec(pre_fec),
      .counter_value(counter_value),
      .counter_clear(counter_clear),
      .tx_srst(ctl_tx_srst),
      .rx_srst(ctl_rx_srst),
      .rx_srst_next(ctl_rx_srst_next),
      .cfg(cfg),
      .rx_cfg_write(rx_cfg_write),
      .rx_cfg_w_next(rx_cfg_w_next),
      .irq_mask_write(irq_mask_write),
      .irq_mask_data(irq_mask_data),
      .irq_clear(irq_clear)
  );

  // Shadows
  acf_shadow u_shadow (
      .clk(clk),
      .rst_n(unit_rst_n),
      .cfg(cfg),
      .rx_cfg_write(rx_cfg_write),
      .rx_cfg_w_next(rx_cfg_w_next),
      .tx_reset(ctl_tx_srst),
      .tx_frame_end(client_ctl_frame_end),
      .rx_reset(ctl_rx_srst),
      .rx_in_frame(align_ctl_in_frame),
      .rx_frame_start(deframer_ctl_frame_start),
      .tx_shadow(tx_shadow),
      .rx_shadow(rx_shadow),
      .rx_w_loaded(ctl_core_w_loaded)
  );

  assign ctl_line_prbs_gen_en    = tx_shadow.prbs_gen_en;
  assign ctl_line_err_ratio_en   = tx_shadow.err_ratio_en;
  assign ctl_line_err_gap        = tx_shadow.err_gap;
  assign ctl_line_err_burst_en   = tx_shadow.err_burst_en;
  assign ctl_line_burst_pos      = tx_shadow.burst_pos;
  assign ctl_line_burst_len      = tx_shadow.burst_len;
  assign ctl_line_burst_word     = tx_shadow.burst_word;
  assign ctl_line_loopback       = tx_shadow.line_loopback;

  assign ctl_align_limit         = rx_shadow.align_limit;
  assign ctl_align_n_lock        = rx_shadow.align_n_lock;
  assign ctl_align_n_loss        = rx_shadow.align_n_loss;
  assign ctl_core_w              = rx_shadow.w;
  assign ctl_window_fec_bypass   = rx_shadow.fec_bypass;
  assign ctl_deframer_fec_bypass = rx_shadow.fec_bypass;
  assign ctl_line_prbs_chk_en    = rx_shadow.prbs_chk_en;
  assign ctl_client_loopback     = rx_shadow.client_loopback;

  // Mode sequencer
  acf_mode_seq u_mode_seq (
      .clk(clk),
      .rst_n(unit_rst_n),
      .tx_reset(ctl_tx_srst),
      .tx_frame_end(client_ctl_frame_end),
      .cfg_chan(cfg.tx_cfg.chan),
      .fec_bypass(tx_shadow.fec_bypass),
      .mode(ctl_client_mode)
  );

  // Receive monitor
  acf_rx_mon u_rx_mon (
      .clk(clk),
      .rst_n(unit_rst_n),
      .rx_reset(ctl_rx_srst),
      .align_state(align_ctl_state),
      .in_frame(align_ctl_in_frame),
      .lof_event(align_ctl_lof_event),
      .frame_start(deframer_ctl_frame_start),
      .mode_mismatch(deframer_ctl_mode_mismatch),
      .lomf(deframer_ctl_lomf),
      .lof(lof),
      .mode_mismatch_status(mode_mismatch_status),
      .framer_bdi(ctl_framer_bdi)
  );

  // Uncorrectable counts not yet sent in BEI
  acf_bei_sum u_bei_sum (
      .clk(clk),
      .rst_n(unit_rst_n),
      .tx_reset(ctl_tx_srst),
      .uncorr_valid(core_ctl_uncorr_valid),
      .uncorr_count(core_ctl_uncorr_count),
      .bei_take(framer_ctl_bei_take),
      .prbs_gen_en(tx_shadow.prbs_gen_en),
      .line_loopback(tx_shadow.line_loopback),
      .framer_bei(ctl_framer_bei)
  );

  // Status word
  always_comb begin
    status               = '0;
    status.align_state   = align_ctl_state;
    status.in_frame      = align_ctl_in_frame;
    status.lof           = lof;
    status.lomf          = deframer_ctl_lomf;
    status.rx_bdi        = deframer_ctl_rx_bdi;
    status.mode_mismatch = mode_mismatch_status;
    status.w_in_use      = core_ctl_w_in_use;
    status.rx_chan       = deframer_ctl_chan;
    status.tx_chan       = ctl_client_mode.cur_chan;
    status.tx_announcing = ctl_client_mode.ann_valid;
    status.out_adjusting = window_ctl_adjusting;
  end

  // Counters
  acf_counters u_counters (
      .clk(clk),
      .rst_n(unit_rst_n),
      .corr_ones(window_ctl_corr_ones),
      .corr_zeros(window_ctl_corr_zeros),
      .uncorr_valid(core_ctl_uncorr_valid),
      .uncorr_count(core_ctl_uncorr_count),
      .deferred(core_ctl_deferred),
      .lof_event(align_ctl_lof_event),
      .gcc_drop(deframer_ctl_gcc_drop),
      .bei_valid(deframer_ctl_bei_valid),
      .bei(deframer_ctl_bei),
      .prbs_err(line_ctl_prbs_err),
      .underrun(client_ctl_underrun),
      .drop_count(client_ctl_drop_count),
      .clear(counter_clear),
      .value(counter_value)
  );

  acf_pre_fec u_pre_fec (
      .clk(clk),
      .rst_n(unit_rst_n),
      .rx_reset(ctl_rx_srst),
      .rx_in_frame(align_ctl_in_frame),
      .frame_start(deframer_ctl_frame_start),
      .corr_ones(window_ctl_corr_ones),
      .corr_zeros(window_ctl_corr_zeros),
      .pre_fec(pre_fec)
  );

  // Interrupts
  acf_irq u_irq (
      .clk(clk),
      .rst_n(unit_rst_n),
      .uncorr_valid(core_ctl_uncorr_valid),
      .uncorr_count(core_ctl_uncorr_count),
      .deferred(core_ctl_deferred),
      .underrun(client_ctl_underrun),
      .drop_count(client_ctl_drop_count),
      .gcc_drop(deframer_ctl_gcc_drop),
      .lof_event(align_ctl_lof_event),
      .lomf(deframer_ctl_lomf),
      .rx_bdi(deframer_ctl_rx_bdi),
      .bei_valid(deframer_ctl_bei_valid),
      .bei(deframer_ctl_bei),
      .mode_mismatch(deframer_ctl_mode_mismatch),
      .prbs_err(line_ctl_prbs_err),
      .irq_clear(irq_clear),
      .irq_mask_write(irq_mask_write),
      .irq_mask_data(irq_mask_data),
      .irq_mask(irq_mask),
      .irq_status(irq_status),
      .irq(irq)
  );

endmodule
