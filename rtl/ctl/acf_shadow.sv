// Configuration shadows

module acf_shadow
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  cfg_regs_t            cfg,
    input  logic                 rx_cfg_write,
    input  logic       [W_W-1:0] rx_cfg_w_next,
    input  logic                 tx_reset,
    input  logic                 tx_frame_end,
    input  logic                 rx_reset,
    input  logic                 rx_in_frame,
    input  logic                 rx_frame_start,
    output tx_shadow_t           tx_shadow,
    output rx_shadow_t           rx_shadow,
    output logic       [W_W-1:0] rx_w_loaded
);

  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits and the channelization field are not shadowed here.

  // Apply the transmit limits
  function automatic tx_shadow_t tx_shadow_of(
      input tx_cfg_reg_t tx_cfg, input line_cfg_reg_t line_cfg, input err_gap_reg_t err_gap,
      input err_burst_reg_t err_burst);
    tx_shadow_t shadow;
    shadow.fec_bypass    = tx_cfg.fec_bypass;
    shadow.prbs_gen_en   = line_cfg.prbs_gen_en;
    shadow.line_loopback = line_cfg.line_loopback;
    shadow.err_ratio_en  = line_cfg.err_ratio_en;
    shadow.err_burst_en  = line_cfg.err_burst_en;
    shadow.err_gap       = err_gap.gap;
    if (err_gap.gap < ERR_GAP_W'(ERR_GAP_MIN)) begin
      shadow.err_gap = ERR_GAP_W'(ERR_GAP_MIN);
    end
    shadow.burst_pos  = err_burst.pos;
    shadow.burst_len  = err_burst.len;
    shadow.burst_word = err_burst.word;
    return shadow;
  endfunction

  // Clamp W to the supported range
  function automatic logic [W_W-1:0] rx_w_of(input logic [W_W-1:0] w);
    if (w < W_W'(W_MIN)) return W_W'(W_MIN);
    if (w > W_W'(W_MAX)) return W_W'(W_MAX);
    return w;
  endfunction

  // Apply the receive limits
  function automatic rx_shadow_t rx_shadow_of(
      input rx_cfg_reg_t rx_cfg, input align_cfg_reg_t align_cfg, input line_cfg_reg_t line_cfg);
    rx_shadow_t shadow;
    shadow.align_limit = align_cfg.limit;
    if (align_cfg.limit > ALIGN_FIELD_W'(ALIGN_LIMIT_MAX)) begin
      shadow.align_limit = ALIGN_FIELD_W'(ALIGN_LIMIT_MAX);
    end
    shadow.align_n_lock = align_cfg.n_lock;
    if (align_cfg.n_lock < ALIGN_FIELD_W'(N_LOCK_MIN)) begin
      shadow.align_n_lock = ALIGN_FIELD_W'(N_LOCK_MIN);
    end
    shadow.align_n_loss    = (align_cfg.n_loss == '0) ? ALIGN_FIELD_W'(1) : align_cfg.n_loss;
    shadow.w               = rx_w_of(rx_cfg.w);
    shadow.fec_bypass      = rx_cfg.fec_bypass;
    shadow.prbs_chk_en     = line_cfg.prbs_chk_en;
    shadow.client_loopback = line_cfg.client_loopback;
    return shadow;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam tx_shadow_t TX_SHADOW_RESET = tx_shadow_of(
      CFG_REGS_RESET.tx_cfg,
      CFG_REGS_RESET.line_cfg,
      CFG_REGS_RESET.err_gap,
      CFG_REGS_RESET.err_burst
  );
  localparam rx_shadow_t RX_SHADOW_RESET = rx_shadow_of(
      CFG_REGS_RESET.rx_cfg, CFG_REGS_RESET.align_cfg, CFG_REGS_RESET.line_cfg
  );

  logic                 tx_load;
  logic                 rx_load;
  tx_shadow_t           tx_shadow_q;
  rx_shadow_t           rx_shadow_q;
  rx_shadow_t           rx_shadow_loaded;
  logic       [W_W-1:0] rx_w_loaded_q;

  // Load at the frame boundary of each path
  assign tx_load = tx_frame_end | tx_reset;
  assign rx_load = rx_frame_start | ~rx_in_frame | rx_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_shadow_q <= TX_SHADOW_RESET;
    end else if (tx_load) begin
      tx_shadow_q <= tx_shadow_of(cfg.tx_cfg, cfg.line_cfg, cfg.err_gap, cfg.err_burst);
    end
  end

  assign rx_shadow_loaded = rx_shadow_of(cfg.rx_cfg, cfg.align_cfg, cfg.line_cfg);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_shadow_q <= RX_SHADOW_RESET;
    end else if (rx_load) begin
      rx_shadow_q <= rx_shadow_loaded;
    end
  end

  assign tx_shadow = tx_shadow_q;
  assign rx_shadow = rx_shadow_q;

  // Register the W that the receive shadow loads, written with RX_CFG, so that the decoding
  // core forms the W of the next cycle from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_w_loaded_q <= RX_SHADOW_RESET.w;
    end else if (rx_cfg_write) begin
      rx_w_loaded_q <= rx_w_of(rx_cfg_w_next);
    end
  end

  assign rx_w_loaded = rx_w_loaded_q;

endmodule
