// Receive deframer checker

module acf_rx_deframer_chk
  import acf_pkg::*;
  import acf_overhead_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rx_srst,
    input logic                               window_valid,
    input logic [             WORD_IDX_W-1:0] window_word,
    input logic                               window_next_valid,
    input logic                               window_next_sof,
    input logic [             WORD_IDX_W-1:0] window_next_word,
    input logic                               client_valid,
    input logic                               client_sof,
    input logic [             WORD_IDX_W-1:0] client_word,
    input logic                               client_next_valid,
    input logic                               client_next_sof,
    input logic [             WORD_IDX_W-1:0] client_next_word,
    input logic [                 CHAN_W-1:0] deframer_client_chan,
    input logic                               m_gcc_tvalid,
    input logic [             GCC_BYTE_W-1:0] m_gcc_tdata,
    input logic                               m_gcc_tready,
    input logic                               deframer_ctl_gcc_drop,
    input logic [$clog2(GCC_RX_FIFO_DEPTH):0] fifo_stored,
    input logic                               fifo_push,
    input logic                               fifo_load
);

  localparam int unsigned LEVEL_W = $clog2(GCC_RX_FIFO_DEPTH) + 1;

  logic [LEVEL_W-1:0] fifo_level;

  assign fifo_level = fifo_stored + LEVEL_W'(m_gcc_tvalid);

  // Offered byte held until taken, also through a soft reset
  a_gcc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_gcc_tvalid && !m_gcc_tready |=> m_gcc_tvalid && $stable(
      m_gcc_tdata
  ));

  // FIFO bounds
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= LEVEL_W'(GCC_RX_FIFO_DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push |-> fifo_level < LEVEL_W'(GCC_RX_FIFO_DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_load |-> fifo_stored != '0);

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) deframer_ctl_gcc_drop |-> $past(
      fifo_level
  ) == LEVEL_W'(GCC_RX_FIFO_DEPTH));

  // Nothing new in reset
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_gcc_tvalid && !client_valid);

  a_gcc_no_rise_in_srst :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_srst |-> !m_gcc_tvalid || $past(m_gcc_tvalid && !m_gcc_tready));

  a_info_quiet_in_srst :
  assert property (@(posedge clk) disable iff (!rst_n) rx_srst |=> !client_valid && !client_next_valid);

  // Output stream sanity
  a_sof_word0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      client_valid && client_sof |-> client_word == '0);

  // Second row pair only beside the first, and the one after it
  a_window_next_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) window_next_valid |-> window_valid);

  a_window_next_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_next_valid |-> !window_next_sof && window_next_word == window_word + 1'b1);

  a_client_next_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) client_next_valid |-> client_valid);

  a_client_next_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      client_next_valid |-> !client_next_sof && client_next_word == client_word + 1'b1);

  a_chan_defined :
  assert property (@(posedge clk) disable iff (!rst_n) deframer_client_chan != CHAN_RSVD);

  // Channelization switches, the first after a lock included
  int   window_idle_q;
  logic first_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_idle_q <= WORDS_PER_FRAME;
      first_frame_q <= 1'b0;
    end else begin
      if (window_valid) window_idle_q <= 0;
      else if (window_idle_q < WORDS_PER_FRAME) window_idle_q <= window_idle_q + 1;
      if (window_valid && window_word == '0) first_frame_q <= window_idle_q >= WORDS_PER_FRAME;
    end
  end

  c_chan_switch :
  cover property (@(posedge clk) disable iff (!rst_n || rx_srst) $changed(deframer_client_chan));

  c_chan_adopt_first_frame :
  cover property (@(posedge clk) disable iff (!rst_n || rx_srst)
      $changed(deframer_client_chan) && first_frame_q);

  // GCC byte held through a soft reset
  c_gcc_held_in_srst :
  cover property (@(posedge clk) disable iff (!rst_n) rx_srst && m_gcc_tvalid);

endmodule

bind acf_rx_deframer acf_rx_deframer_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_srst(rx_srst),
    .window_valid(window_deframer_word.valid),
    .window_word(window_deframer_word.word),
    .window_next_valid(window_deframer_next_word.valid),
    .window_next_sof(window_deframer_next_word.sof),
    .window_next_word(window_deframer_next_word.word),
    .client_valid(deframer_client_info.valid),
    .client_sof(deframer_client_info.sof),
    .client_word(deframer_client_info.word),
    .client_next_valid(deframer_client_next_info.valid),
    .client_next_sof(deframer_client_next_info.sof),
    .client_next_word(deframer_client_next_info.word),
    .deframer_client_chan(deframer_client_chan),
    .m_gcc_tvalid(m_gcc_tvalid),
    .m_gcc_tdata(m_gcc_tdata),
    .m_gcc_tready(m_gcc_tready),
    .deframer_ctl_gcc_drop(deframer_ctl_gcc_drop),
    .fifo_stored(u_gcc_fifo.stored_q),
    .fifo_push(u_gcc_fifo.push),
    .fifo_load(u_gcc_fifo.load)
);
