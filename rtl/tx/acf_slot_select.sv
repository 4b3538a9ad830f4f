// Slot selection, transmit side

module acf_slot_select
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        tx_srst,
    input  logic                                        s_client_tvalid,
    output logic                                        s_client_tready,
    input  logic       [  CLIENT_W-1:0]                 s_client_tdata,
    input  logic       [    CHAN_W-1:0]                 s_client_tdest,
    input  tx_mode_t                                    ctl_client_mode,
    input  logic       [WORD_IDX_W-1:0]                 head_word,
    input  logic                                        head_start,
    input  logic       [    CHAN_W-1:0]                 head_slot_low,
    output logic                                        gearbox_run,
    output tx_mode_t                                    frame_mode,
    output logic       [  CLIENT_W-1:0]                 slot_data,
    output logic                                        client_ctl_frame_end,
    output slot_word_t                                  client_rx_slot,
    output logic       [  CHANNELS-1:0]                 client_ctl_underrun,
    output logic       [  CHANNELS-1:0][DROP_INC_W-1:0] client_ctl_drop_count
);

  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_FRAME - 1);
  localparam logic [WORD_IDX_W-1:0] LOAD_WORD = WORD_IDX_W'(WORDS_PER_FRAME - 3);
  localparam logic [WORD_IDX_W-1:0] SWITCH_WORD = WORD_IDX_W'(OH_BITS / INFO_W - 1);
  localparam logic [1:0] FULL_COUNT = 2'd2;

  // Channels carried by a channelization, as a mask
  function automatic logic [CHANNELS-1:0] chan_mask(input logic [CHAN_W-1:0] chan);
    chan_mask = CHANNELS'((1 << chan_count(chan)) - 1);
  endfunction

  // Slot index bits that select the channel
  function automatic logic [CHAN_W-1:0] chan_last(input logic [CHAN_W-1:0] chan);
    chan_last = CHAN_W'(chan_count(chan) - 3'd1);
  endfunction

  // Channels that may hold words during a frame
  function automatic logic [CHANNELS-1:0] active_mask(
      input logic [CHAN_W-1:0] cur_chan, input logic ann_valid, input logic [CHAN_W-1:0] ann_chan);
    active_mask = chan_mask(cur_chan);
    if (ann_valid) begin
      active_mask = active_mask | chan_mask(ann_chan);
    end
  endfunction

  // Start the path one cycle after either reset ends, so that tready comes
  // from a flop that is low in every cycle of rst_n
  logic run_q;
  logic head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= ~tx_srst;
    end
  end

  assign head_valid  = run_q & ~tx_srst;
  assign gearbox_run = run_q;

  // Tell the control unit to load the next frame's settings
  // The pulse comes one cycle before the mode is sampled, so a setting loaded
  // by the control unit in response reaches the very next frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_ctl_frame_end <= 1'b0;
    end else begin
      client_ctl_frame_end <= head_valid && (head_word == LOAD_WORD);
    end
  end

  // Sample the mode of the next frame
  tx_mode_t frame_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_mode_q <= '0;
    end else if (!head_valid || head_word == LAST_WORD) begin
      frame_mode_q <= ctl_client_mode;
    end
  end

  assign frame_mode = frame_mode_q;

  // Switch activity for the frame whose slots are taken
  logic [CHANNELS-1:0] active_q;
  logic [  CHAN_W-1:0] slot_chan_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q         <= CHANNELS'(1);
      slot_chan_mask_q <= '0;
    end else if (!head_valid) begin
      active_q <= active_mask(
          ctl_client_mode.cur_chan, ctl_client_mode.ann_valid, ctl_client_mode.ann_chan
      );
      slot_chan_mask_q <= chan_last(ctl_client_mode.cur_chan);
    end else if (head_word == SWITCH_WORD) begin
      active_q <= active_mask(frame_mode_q.cur_chan, frame_mode_q.ann_valid, frame_mode_q.ann_chan);
      slot_chan_mask_q <= chan_last(frame_mode_q.cur_chan);
    end
  end

  // Accept, push or drop
  logic [CHANNELS-1:0]               fifo_push;
  logic [CHANNELS-1:0]               fifo_pop;
  logic [CHANNELS-1:0]               fifo_clear;
  logic [CHANNELS-1:0][CLIENT_W-1:0] fifo_rdata;
  logic [CHANNELS-1:0][         1:0] fifo_count;
  logic [CHANNELS-1:0]               fifo_full;
  logic [CHANNELS-1:0]               drop_word;
  logic                              accept;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      fifo_full[ch] = fifo_count[ch] == FULL_COUNT;
    end
  end

  assign s_client_tready = head_valid & ~(active_q[s_client_tdest] & fifo_full[s_client_tdest]);
  assign accept = s_client_tvalid & s_client_tready;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      fifo_push[ch]  = accept & (s_client_tdest == CHAN_W'(ch)) & active_q[ch];
      drop_word[ch]  = accept & (s_client_tdest == CHAN_W'(ch)) & ~active_q[ch];
      fifo_clear[ch] = tx_srst | ~active_q[ch];
    end
  end

  // Take the slot word or a fill word
  logic [  CHAN_W-1:0] slot_chan;
  logic                slot_has_word;
  logic [CHANNELS-1:0] slot_underrun;

  assign slot_chan = head_slot_low & slot_chan_mask_q;
  assign slot_has_word = fifo_count[slot_chan] != 2'd0;
  assign slot_data = slot_has_word ? fifo_rdata[slot_chan] : '0;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      fifo_pop[ch]      = head_start & (slot_chan == CHAN_W'(ch)) & slot_has_word;
      slot_underrun[ch] = head_start & (slot_chan == CHAN_W'(ch)) & ~slot_has_word;
    end
  end

  // Channel FIFOs
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_chan
    acf_chan_fifo #(
        .WIDTH(CLIENT_W)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .fifo_clear(fifo_clear[ch]),
        .fifo_push (fifo_push[ch]),
        .fifo_wdata(s_client_tdata),
        .fifo_pop  (fifo_pop[ch]),
        .fifo_rdata(fifo_rdata[ch]),
        .fifo_count(fifo_count[ch])
    );
  end

  // Drive the loopback copy straight from the FIFO read mux, in the cycle the
  // word leaves its FIFO. It is not registered, so the receive side flops it.
  assign client_rx_slot.valid = head_start;
  assign client_rx_slot.dest  = slot_chan;
  assign client_rx_slot.data  = slot_data;

  // Register underrun and drop events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_ctl_underrun   <= '0;
      client_ctl_drop_count <= '0;
    end else begin
      client_ctl_underrun <= slot_underrun;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        client_ctl_drop_count[ch] <= (tx_srst ? 2'd0 : fifo_count[ch] & {2{~active_q[ch]}})
                                     + {1'b0, drop_word[ch]};
      end
    end
  end

endmodule
