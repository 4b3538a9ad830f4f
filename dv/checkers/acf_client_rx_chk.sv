// Client adapter receive checker

module acf_client_rx_chk
  import acf_pkg::*;
#(
    parameter int unsigned TOTAL_W = $clog2(CLIENT_W + 2 * INFO_W)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rx_srst,
    input logic                  in_valid,
    input logic [WORD_IDX_W-1:0] in_word,
    input logic                  in_next_valid,
    input logic [WORD_IDX_W-1:0] in_next_word,
    input logic                  ctl_client_loopback,
    input logic                  m_client_tvalid,
    input logic [    CHAN_W-1:0] m_client_tdest,
    input logic [    CHAN_W-1:0] chan_last,
    input logic [SLOT_IDX_W-1:0] slot_index,
    input logic                  slot_done,
    input logic [   TOTAL_W-1:0] total_bits
);

  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_FRAME - 1);
  localparam logic [SLOT_IDX_W-1:0] LAST_SLOT = SLOT_IDX_W'(SLOTS_PER_FRAME - 1);

  // Check only out of reset
  logic checking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Valid only out of reset
  a_no_valid_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) rx_srst |-> !m_client_tvalid)
  else $error("m_client_tvalid high during rx_srst");

  // Skip the first edge, where a two-state simulation applies an already-low
  // asynchronous reset for the first time
  logic reset_edge_seen_q;

  always_ff @(posedge clk) begin
    reset_edge_seen_q <= !rst_n || reset_edge_seen_q;
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk) reset_edge_seen_q && !rst_n |-> !m_client_tvalid)
  else $error("m_client_tvalid high during rst_n");

  // Channel within the channelization
  logic              out_decoded_q;
  logic [CHAN_W-1:0] out_chan_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_decoded_q   <= 1'b0;
      out_chan_last_q <= '0;
    end else begin
      out_decoded_q   <= !ctl_client_loopback;
      out_chan_last_q <= chan_last;
    end
  end

  a_dest_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q)
    (m_client_tvalid && out_decoded_q) |-> ((m_client_tdest & ~out_chan_last_q) == '0))
  else $error("m_client_tdest %0d beyond the frame's channelization", m_client_tdest);

  // Second row pair only beside the first
  a_next_with_first :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) in_next_valid |-> in_valid)
  else $error("second row pair without a first");

  // At most one client word completes per cycle
  a_one_slot_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q)
    (in_valid && !rx_srst) |-> total_bits < TOTAL_W'(2 * CLIENT_W))
  else $error("%0d payload bits in one cycle", total_bits);

  // Every slot of a frame delivered exactly once
  logic frame_last;

  assign frame_last = in_valid && !rx_srst &&
      ((in_word == LAST_WORD) || (in_next_valid && in_next_word == LAST_WORD));

  a_last_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q)
    frame_last |-> slot_done && slot_index == LAST_SLOT)
  else $error("frame ended with %0d slots delivered", slot_index);

endmodule

bind acf_client_rx acf_client_rx_chk u_client_rx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_srst            (rx_srst),
    .in_valid           (deframer_client_info.valid),
    .in_word            (deframer_client_info.word),
    .in_next_valid      (deframer_client_next_info.valid),
    .in_next_word       (deframer_client_next_info.word),
    .ctl_client_loopback(ctl_client_loopback),
    .m_client_tvalid    (m_client_tvalid),
    .m_client_tdest     (m_client_tdest),
    .chan_last          (u_gearbox.chan_last_q),
    .slot_index         (u_gearbox.slot),
    .slot_done          (u_gearbox.slot_done),
    .total_bits         (u_gearbox.total_bits)
);
