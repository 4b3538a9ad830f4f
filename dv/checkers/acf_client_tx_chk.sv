// Client adapter transmit checker

module acf_client_tx_chk
  import acf_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tx_srst,
    input logic                       run_q,
    input logic                       s_client_tvalid,
    input logic                       s_client_tready,
    input logic [    CHAN_W-1:0]      s_client_tdest,
    input logic [  CHANNELS-1:0]      active_q,
    input logic [  CHANNELS-1:0][1:0] fifo_count,
    input logic [  CHANNELS-1:0]      fifo_push,
    input logic [  CHANNELS-1:0]      fifo_pop,
    input logic [  CHANNELS-1:0]      fifo_clear,
    input logic                       head_valid,
    input logic [WORD_IDX_W-1:0]      head_word,
    input logic                       head_start,
    input logic [SLOT_IDX_W-1:0]      head_slot,
    input logic [    CHAN_W-1:0]      slot_chan,
    input logic                       info_valid,
    input logic                       info_sof,
    input logic [WORD_IDX_W-1:0]      info_word,
    input logic                       client_ctl_frame_end
);

  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_FRAME - 1);
  localparam logic [SLOT_IDX_W-1:0] SLOT_COUNT = SLOT_IDX_W'(SLOTS_PER_FRAME);

  // Check only out of reset
  logic checking_q;
  logic edge_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Skip the first edge of the run. A two-state simulator starts the flops at random
  // values and, with the synchronized reset already low, clears them only at that edge.
  always_ff @(posedge clk) begin
    edge_seen_q <= 1'b1;
  end

  // Handshake
  a_ready_low_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) (tx_srst || !run_q) |-> !s_client_tready)
  else $error("s_client_tready high while the transmit path is in reset");

  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!edge_seen_q) !checking_q |-> !s_client_tready)
  else $error("s_client_tready high during rst_n");

  a_ready_low_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q)
    (s_client_tvalid && !s_client_tready) |->
      (tx_srst || !run_q || (active_q[s_client_tdest] && fifo_count[s_client_tdest] == 2'd2)))
  else $error("s_client_tready low for a channel that can take the word");

  // Slot mux
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) $onehot0(fifo_pop))
  else $error("more than one FIFO popped in a cycle");

  a_slot_channel_active :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) head_start |-> active_q[slot_chan])
  else $error("slot taken from an inactive channel");

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q)
    (head_valid && head_word == LAST_WORD) |-> (!head_start && head_slot == SLOT_COUNT))
  else $error("frame did not take exactly %0d slots", SLOTS_PER_FRAME);

  // FIFO occupancy
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_chan
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || !checking_q) fifo_push[ch] |-> fifo_count[ch] != 2'd2)
    else $error("FIFO %0d pushed while full", ch);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n || !checking_q) fifo_pop[ch] |-> fifo_count[ch] != 2'd0)
    else $error("FIFO %0d popped while empty", ch);

    a_push_active_only :
    assert property (@(posedge clk) disable iff (!rst_n || !checking_q)
      fifo_push[ch] |-> (active_q[ch] && !fifo_clear[ch]))
    else $error("word pushed into inactive channel %0d", ch);

    a_inactive_empty :
    assert property (@(posedge clk) disable iff (!rst_n || !checking_q) !active_q[ch] |=> fifo_count[ch] == 2'd0)
    else $error("inactive channel %0d still holds a word", ch);
  end

  // Framer interface, the load pulse leads the last word by four cycles
  a_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q)
    client_ctl_frame_end == (info_valid && info_word == LAST_WORD - 3'd4))
  else $error("client_ctl_frame_end not four cycles ahead of word %0d", LAST_WORD);

  a_sof :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q)
    info_valid |-> (info_sof == (info_word == '0)))
  else $error("sof not on word 0");

  // Checked from the first edge out of reset, before checking_q rises
  a_sof_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !edge_seen_q) !info_valid |-> !info_sof)
  else $error("sof without valid");

  logic [WORD_IDX_W-1:0] next_word_q;

  always_ff @(posedge clk) begin
    next_word_q <= (info_word == LAST_WORD) ? '0 : info_word + 1'b1;
  end

  a_word_sequence :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q)
    (info_valid && !tx_srst) |=> (!info_valid || info_word == next_word_q))
  else $error("transmit word index skipped");

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) (info_valid && !tx_srst) |=> info_valid)
  else $error("transmit stream stopped outside reset");

  // Channelization change and inactive channels
  logic [CHANNELS-1:0] fifo_holds;

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_holds
    assign fifo_holds[ch] = fifo_count[ch] != '0;
  end

  c_flush_held_words :
  cover property (@(posedge clk) disable iff (!rst_n) |(fifo_clear & fifo_holds));

  c_inactive_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_client_tvalid && s_client_tready && !active_q[s_client_tdest]);

endmodule

bind acf_client_tx acf_client_tx_chk u_client_tx_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tx_srst             (tx_srst),
    .run_q               (u_select.run_q),
    .s_client_tvalid     (s_client_tvalid),
    .s_client_tready     (s_client_tready),
    .s_client_tdest      (s_client_tdest),
    .active_q            (u_select.active_q),
    .fifo_count          (u_select.fifo_count),
    .fifo_push           (u_select.fifo_push),
    .fifo_pop            (u_select.fifo_pop),
    .fifo_clear          (u_select.fifo_clear),
    .head_valid          (u_select.head_valid),
    .head_word           (head_word),
    .head_start          (head_start),
    .head_slot           (u_gearbox.slot_q0),
    .slot_chan           (u_select.slot_chan),
    .info_valid          (client_framer_info.valid),
    .info_sof            (client_framer_info.sof),
    .info_word           (client_framer_info.word),
    .client_ctl_frame_end(client_ctl_frame_end)
);
