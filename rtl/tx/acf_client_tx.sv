// Client adapter, transmit side

module acf_client_tx
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      tx_srst,
    input  logic                                      s_client_tvalid,
    output logic                                      s_client_tready,
    input  logic       [CLIENT_W-1:0]                 s_client_tdata,
    input  logic       [  CHAN_W-1:0]                 s_client_tdest,
    input  tx_mode_t                                  ctl_client_mode,
    output tx_info_t                                  client_framer_info,
    output logic                                      client_ctl_frame_end,
    output slot_word_t                                client_rx_slot,
    output logic       [CHANNELS-1:0]                 client_ctl_underrun,
    output logic       [CHANNELS-1:0][DROP_INC_W-1:0] client_ctl_drop_count
);

  logic                      gearbox_run;
  tx_mode_t                  frame_mode;
  logic     [  CLIENT_W-1:0] slot_data;
  logic     [WORD_IDX_W-1:0] head_word;
  logic                      head_start;
  logic     [    CHAN_W-1:0] head_slot_low;

  // Slot selection
  acf_slot_select u_select (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tx_srst              (tx_srst),
      .s_client_tvalid      (s_client_tvalid),
      .s_client_tready      (s_client_tready),
      .s_client_tdata       (s_client_tdata),
      .s_client_tdest       (s_client_tdest),
      .ctl_client_mode      (ctl_client_mode),
      .head_word            (head_word),
      .head_start           (head_start),
      .head_slot_low        (head_slot_low),
      .gearbox_run          (gearbox_run),
      .frame_mode           (frame_mode),
      .slot_data            (slot_data),
      .client_ctl_frame_end (client_ctl_frame_end),
      .client_rx_slot       (client_rx_slot),
      .client_ctl_underrun  (client_ctl_underrun),
      .client_ctl_drop_count(client_ctl_drop_count)
  );

  // Gearbox
  acf_tx_gearbox u_gearbox (
      .clk               (clk),
      .rst_n             (rst_n),
      .tx_srst           (tx_srst),
      .gearbox_run       (gearbox_run),
      .frame_mode        (frame_mode),
      .slot_data         (slot_data),
      .head_word         (head_word),
      .head_start        (head_start),
      .head_slot_low     (head_slot_low),
      .client_framer_info(client_framer_info)
  );

endmodule
