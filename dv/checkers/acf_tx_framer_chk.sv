// Transmit framer checker

module acf_tx_framer_chk
  import acf_pkg::*;
  import acf_overhead_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tx_srst,
    input logic                   client_framer_valid,
    input logic                   s_gcc_tvalid,
    input logic                   s_gcc_tready,
    input logic                   encoder_valid,
    input logic                   encoder_sof,
    input logic [ WORD_IDX_W-1:0] encoder_word,
    input logic [GCC_COUNT_W-1:0] gcc_fill_count,
    input logic [GCC_COUNT_W-1:0] gcc_frame_count
);

  localparam logic [GCC_COUNT_W-1:0] GCC_FULL = GCC_COUNT_W'(GCC_BYTES_PER_FRAME);

  // No accept in reset, from the first edge that applies it
  logic reset_edge_seen_q;

  always_ff @(posedge clk) begin
    reset_edge_seen_q <= !rst_n || reset_edge_seen_q;
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) reset_edge_seen_q && !rst_n |-> !s_gcc_tready);

  a_no_ready_in_srst :
  assert property (@(posedge clk) disable iff (!rst_n) tx_srst |-> !s_gcc_tready);

  // Ready whenever there is room
  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tx_srst && !$past(tx_srst) && $past(rst_n) && gcc_fill_count < GCC_FULL |-> s_gcc_tready);

  // Buffer bounds
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gcc_fill_count <= GCC_FULL);

  a_no_accept_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_gcc_tvalid && s_gcc_tready |-> gcc_fill_count < GCC_FULL);

  a_frame_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gcc_frame_count <= GCC_FULL);

  // Word stream passes through in two cycles
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      client_framer_valid && !tx_srst ##1 !tx_srst |=> encoder_valid);

  a_no_valid_after_srst :
  assert property (@(posedge clk) disable iff (!rst_n) tx_srst |=> !encoder_valid);

  a_sof_word0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      encoder_valid && encoder_sof |-> encoder_word == '0);

endmodule

bind acf_tx_framer acf_tx_framer_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tx_srst(tx_srst),
    .client_framer_valid(client_framer_info.valid),
    .s_gcc_tvalid(s_gcc_tvalid),
    .s_gcc_tready(s_gcc_tready),
    .encoder_valid(framer_encoder_info.valid),
    .encoder_sof(framer_encoder_info.sof),
    .encoder_word(framer_encoder_info.word),
    .gcc_fill_count(u_gcc_buffer.fill_count_q),
    .gcc_frame_count(u_gcc_buffer.frame_count_q1)
);
