// Statistics counters

module acf_counters
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [    CORR_INC_W-1:0]                 corr_ones,
    input  logic [    CORR_INC_W-1:0]                 corr_zeros,
    input  logic                                      uncorr_valid,
    input  logic [UNCORR_COUNT_W-1:0]                 uncorr_count,
    input  logic [   DEFER_INC_W-1:0]                 deferred,
    input  logic                                      lof_event,
    input  logic                                      gcc_drop,
    input  logic                                      bei_valid,
    input  logic [      OH_BEI_W-1:0]                 bei,
    input  logic [    PRBS_INC_W-1:0]                 prbs_err,
    input  logic [      CHANNELS-1:0]                 underrun,
    input  logic [      CHANNELS-1:0][DROP_INC_W-1:0] drop_count,
    input  logic [      COUNTERS-1:0]                 clear,
    output logic [      COUNTERS-1:0][   COUNT_W-1:0] value
);

  logic [UNCORR_COUNT_W-1:0] uncorr_increment;
  logic [      OH_BEI_W-1:0] bei_increment;

  assign uncorr_increment = uncorr_valid ? uncorr_count : '0;
  assign bei_increment    = bei_valid ? bei : '0;

  // Decoder statistics
  acf_counter #(
      .INC_W(CORR_INC_W)
  ) u_corr_ones (
      .clk(clk),
      .rst_n(rst_n),
      .increment(corr_ones),
      .clear(clear[CNT_CORR_ONES]),
      .value(value[CNT_CORR_ONES])
  );

  acf_counter #(
      .INC_W(CORR_INC_W)
  ) u_corr_zeros (
      .clk(clk),
      .rst_n(rst_n),
      .increment(corr_zeros),
      .clear(clear[CNT_CORR_ZEROS]),
      .value(value[CNT_CORR_ZEROS])
  );

  acf_counter #(
      .INC_W(UNCORR_COUNT_W)
  ) u_uncorr (
      .clk(clk),
      .rst_n(rst_n),
      .increment(uncorr_increment),
      .clear(clear[CNT_UNCORR]),
      .value(value[CNT_UNCORR])
  );

  acf_counter #(
      .INC_W(DEFER_INC_W)
  ) u_deferred (
      .clk(clk),
      .rst_n(rst_n),
      .increment(deferred),
      .clear(clear[CNT_DEFERRED]),
      .value(value[CNT_DEFERRED])
  );

  // Receive framing statistics
  acf_counter #(
      .INC_W(1)
  ) u_lof_events (
      .clk(clk),
      .rst_n(rst_n),
      .increment(lof_event),
      .clear(clear[CNT_LOF_EVENTS]),
      .value(value[CNT_LOF_EVENTS])
  );

  acf_counter #(
      .INC_W(1)
  ) u_gcc_drop (
      .clk(clk),
      .rst_n(rst_n),
      .increment(gcc_drop),
      .clear(clear[CNT_GCC_DROP]),
      .value(value[CNT_GCC_DROP])
  );

  acf_counter #(
      .INC_W(OH_BEI_W)
  ) u_bei_acc (
      .clk(clk),
      .rst_n(rst_n),
      .increment(bei_increment),
      .clear(clear[CNT_BEI_ACC]),
      .value(value[CNT_BEI_ACC])
  );

  acf_counter #(
      .INC_W(PRBS_INC_W)
  ) u_prbs_err (
      .clk(clk),
      .rst_n(rst_n),
      .increment(prbs_err),
      .clear(clear[CNT_PRBS_ERR]),
      .value(value[CNT_PRBS_ERR])
  );

  acf_counter #(
      .INC_W(1)
  ) u_rx_frames (
      .clk(clk),
      .rst_n(rst_n),
      .increment(uncorr_valid),
      .clear(clear[CNT_RX_FRAMES]),
      .value(value[CNT_RX_FRAMES])
  );

  // Transmit channel statistics
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    acf_counter #(
        .INC_W(1)
    ) u_underrun (
        .clk(clk),
        .rst_n(rst_n),
        .increment(underrun[c]),
        .clear(clear[CNT_UNDERRUN0+c]),
        .value(value[CNT_UNDERRUN0+c])
    );

    acf_counter #(
        .INC_W(DROP_INC_W)
    ) u_tx_drop (
        .clk(clk),
        .rst_n(rst_n),
        .increment(drop_count[c]),
        .clear(clear[CNT_TX_DROP0+c]),
        .value(value[CNT_TX_DROP0+c])
    );
  end

endmodule
