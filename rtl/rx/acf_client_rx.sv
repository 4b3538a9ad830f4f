// Client adapter, receive side

module acf_client_rx
  import acf_pkg::*;
#(
    parameter int unsigned IN_WORDS = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      rx_srst,
    input  rx_info_t                  deframer_client_info,
    input  rx_info_t                  deframer_client_next_info,
    input  logic       [  CHAN_W-1:0] deframer_client_chan,
    input  logic                      ctl_client_loopback,
    input  slot_word_t                client_rx_slot,
    output logic                      m_client_tvalid,
    output logic       [CLIENT_W-1:0] m_client_tdata,
    output logic       [  CHAN_W-1:0] m_client_tdest,
    output logic                      m_client_tuser
);

  logic                gearbox_valid;
  logic [CLIENT_W-1:0] gearbox_data;
  logic [  CHAN_W-1:0] gearbox_dest;
  logic                gearbox_user;

  acf_rx_gearbox #(
      .IN_WORDS(IN_WORDS)
  ) u_gearbox (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rx_srst                  (rx_srst),
      .deframer_client_info     (deframer_client_info),
      .deframer_client_next_info(deframer_client_next_info),
      .deframer_client_chan     (deframer_client_chan),
      .gearbox_valid            (gearbox_valid),
      .gearbox_data             (gearbox_data),
      .gearbox_dest             (gearbox_dest),
      .gearbox_user             (gearbox_user)
  );

  // Select the decoded stream or the transmit slot stream
  logic                out_valid;
  logic [CLIENT_W-1:0] out_data;
  logic [  CHAN_W-1:0] out_dest;
  logic                out_user;
  logic                out_valid_q;

  always_comb begin
    if (ctl_client_loopback) begin
      out_valid = client_rx_slot.valid;
      out_data  = client_rx_slot.data;
      out_dest  = client_rx_slot.dest;
      out_user  = 1'b0;
    end else begin
      out_valid = gearbox_valid;
      out_data  = gearbox_data;
      out_dest  = gearbox_dest;
      out_user  = gearbox_user;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid & ~rx_srst;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      m_client_tdata <= out_data;
      m_client_tdest <= out_dest;
      m_client_tuser <= out_user;
    end
  end

  // Drop the word already registered when a soft reset arrives, because the
  // port must show no valid in any cycle of the reset.
  assign m_client_tvalid = out_valid_q & ~rx_srst;

endmodule
