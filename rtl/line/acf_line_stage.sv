// Line stage

module acf_line_stage
  import acf_pkg::*;
  import acf_ctl_pkg::*;
#(
    parameter int unsigned WIDTH = LINE_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        tx_srst,
    input  line_word_t                  encoder_line_word,
    input  logic       [     WIDTH-1:0] rx_line_data,
    input  logic                        ctl_line_prbs_gen_en,
    input  logic                        ctl_line_prbs_chk_en,
    input  logic                        ctl_line_loopback,
    input  logic                        ctl_line_err_ratio_en,
    input  logic       [ ERR_GAP_W-1:0] ctl_line_err_gap,
    input  logic                        ctl_line_err_burst_en,
    input  logic       [  CW_POS_W-1:0] ctl_line_burst_pos,
    input  logic       [  CW_POS_W-1:0] ctl_line_burst_len,
    input  logic       [WORD_IDX_W-1:0] ctl_line_burst_word,
    output logic       [     WIDTH-1:0] tx_line_data,
    output logic       [     WIDTH-1:0] line_align_data,
    output logic       [LINE_CNT_W-1:0] line_ctl_prbs_err
);

  localparam int unsigned ERR_HITS = 14;
  localparam int unsigned ERR_POS_W = 20;  // offset plus 13 gaps of 65,535, no wrap
  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned CHUNKS = WIDTH / CHUNK_W;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);

  // Narrower words are only for a layout at reduced size
  if (WIDTH % CHUNK_W != 0 || WIDTH > LINE_W) begin : g_width_check
    $error("acf_line_stage takes a multiple of %0d bits up to %0d", CHUNK_W, LINE_W);
  end

  typedef logic [LFSR_W-1:0] lfsr_mask_t;
  typedef lfsr_mask_t [WIDTH-1:0] word_masks_t;

  // Build the masks of a one-word step of x^31 + x^28 + 1
  // Bit j of the word is the XOR of the state bits in mask j, where state bit
  // i holds sequence bit n - 1 - i.
  function automatic word_masks_t prbs_out_masks();
    lfsr_mask_t  stream[WIDTH + LFSR_W];
    word_masks_t masks;
    for (int i = 0; i < LFSR_W; i++) begin
      stream[i] = lfsr_mask_t'(1) << (LFSR_W - 1 - i);
    end
    for (int n = 0; n < WIDTH; n++) begin
      stream[n+LFSR_W] = stream[n+LFSR_W-LFSR_TAP] ^ stream[n];
      masks[n] = stream[n+LFSR_W];
    end
    return masks;
  endfunction

  localparam word_masks_t PRBS_MASKS = prbs_out_masks();

  // Step the generator state by one word
  function automatic lfsr_mask_t prbs_next_state(input lfsr_mask_t state);
    lfsr_mask_t next;
    for (int i = 0; i < LFSR_W; i++) begin
      next[i] = ^(state & PRBS_MASKS[WIDTH-1-i]);
    end
    return next;
  endfunction

  // Expand a state into one word of sequence
  function automatic logic [WIDTH-1:0] prbs_word(input lfsr_mask_t state);
    logic [WIDTH-1:0] word;
    for (int j = 0; j < WIDTH; j++) begin
      word[j] = ^(state & PRBS_MASKS[j]);
    end
    return word;
  endfunction

  // Frame snapshot of the transmit settings
  logic                     cfg_prbs_gen_en_q;
  logic                     cfg_loopback_q;
  logic                     cfg_ratio_en_q;
  logic [    ERR_GAP_W-1:0] cfg_gap_q;
  logic                     cfg_burst_en_q;
  logic [     CW_POS_W-1:0] cfg_burst_pos_q;
  logic [     CW_POS_W-1:0] cfg_burst_len_q;
  logic [   WORD_IDX_W-1:0] cfg_burst_word_q;
  logic                     cfg_load;
  logic                     cfg_ratio_start;
  logic                     cfg_prbs_start;
  logic                     effective_prbs_gen_en;
  logic                     effective_ratio_en;
  logic                     effective_burst_en;
  logic [     CW_POS_W-1:0] effective_burst_pos;
  logic [     CW_POS_W-1:0] effective_burst_len;
  logic [   WORD_IDX_W-1:0] effective_burst_word;
  logic [    ERR_POS_W-1:0] effective_offset;
  logic [       LFSR_W-1:0] effective_prbs_state;

  logic [    ERR_POS_W-1:0] gap_multiple          [ERR_HITS];
  logic [    ERR_POS_W-1:0] gap_multiple_q1       [ERR_HITS];
  logic [    ERR_POS_W-1:0] gap_multiple_frame_q  [ERR_HITS];
  logic [    ERR_POS_W-1:0] err_offset_q;
  logic [    ERR_POS_W-1:0] err_hit_pos           [ERR_HITS];
  logic [    ERR_POS_W-1:0] err_next_offset;
  logic [     ERR_HITS-1:0] err_hit;

  logic [       LFSR_W-1:0] prbs_state_q;

  logic                     tx_valid_q1;
  logic [        WIDTH-1:0] tx_data_q1;
  logic [     ERR_HITS-1:0] err_hit_q1;
  logic [     CW_POS_W-1:0] err_pos_q1            [ERR_HITS];
  logic                     burst_hit_q1;
  logic [     CW_POS_W-1:0] burst_start_q1;
  logic [       CW_POS_W:0] burst_end_q1;
  logic [        WIDTH-1:0] err_mask;
  logic [        WIDTH-1:0] tx_line_q;
  logic                     tx_line_load;
  logic                     tx_line_loaded_q;
  logic                     tx_line_looped_q;

  logic [        WIDTH-1:0] rx_data_q1;
  logic [       LFSR_W-1:0] rx_history_q1;
  logic [        WIDTH-1:0] prbs_miss_q2;
  logic [CHUNK_COUNT_W-1:0] prbs_chunk_q3         [  CHUNKS];
  logic                     prbs_chk_en_q1;
  logic                     prbs_chk_en_q2;
  logic                     prbs_chk_en_q3;
  logic [   LINE_CNT_W-1:0] prbs_total;

  // Take the settings at each word 0, or live while in reset
  assign cfg_load = tx_srst || (encoder_line_word.valid && encoder_line_word.sof);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_prbs_gen_en_q <= 1'b0;
      cfg_loopback_q    <= 1'b0;
      cfg_ratio_en_q    <= 1'b0;
      cfg_gap_q         <= ERR_GAP_W'(ERR_GAP_MIN);
      cfg_burst_en_q    <= 1'b0;
      cfg_burst_pos_q   <= '0;
      cfg_burst_len_q   <= '0;
      cfg_burst_word_q  <= '0;
    end else if (cfg_load) begin
      cfg_prbs_gen_en_q <= ctl_line_prbs_gen_en;
      cfg_loopback_q    <= ctl_line_loopback;
      cfg_ratio_en_q    <= ctl_line_err_ratio_en;
      cfg_gap_q         <= ctl_line_err_gap;
      cfg_burst_en_q    <= ctl_line_err_burst_en;
      cfg_burst_pos_q   <= ctl_line_burst_pos;
      cfg_burst_len_q   <= ctl_line_burst_len;
      cfg_burst_word_q  <= ctl_line_burst_word;
    end
  end

  // Use the new settings for word 0 itself
  assign effective_prbs_gen_en = cfg_load ? ctl_line_prbs_gen_en : cfg_prbs_gen_en_q;
  assign effective_ratio_en = cfg_load ? ctl_line_err_ratio_en : cfg_ratio_en_q;
  assign effective_burst_en = cfg_load ? ctl_line_err_burst_en : cfg_burst_en_q;
  assign effective_burst_pos = cfg_load ? ctl_line_burst_pos : cfg_burst_pos_q;
  assign effective_burst_len = cfg_load ? ctl_line_burst_len : cfg_burst_len_q;
  assign effective_burst_word = cfg_load ? ctl_line_burst_word : cfg_burst_word_q;

  // Restart a generator or error group count when it is switched on
  assign cfg_prbs_start = cfg_load && ctl_line_prbs_gen_en && (!cfg_prbs_gen_en_q || tx_srst);
  assign cfg_ratio_start = cfg_load && ctl_line_err_ratio_en &&
      (!cfg_ratio_en_q || (ctl_line_err_gap != cfg_gap_q) || tx_srst);
  assign effective_offset = cfg_ratio_start ? ERR_POS_W'(ctl_line_err_gap) - 1'b1 : err_offset_q;
  assign effective_prbs_state = cfg_prbs_start ? '1 : prbs_state_q;

  // Form multiples of the gap from the live setting
  // The setting changes at least ten cycles before the line stage reaches
  // word 0 of the next frame, so the new multiples are ready there and are
  // held for the frame from word 0 on. They load every cycle, because the
  // setting comes without a valid.
  always_ff @(posedge clk) begin
    for (int i = 0; i < ERR_HITS; i++) begin
      gap_multiple_q1[i] <= ERR_POS_W'(ctl_line_err_gap) * ERR_POS_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_load) begin
      gap_multiple_frame_q <= gap_multiple_q1;
    end
  end

  assign gap_multiple = cfg_load ? gap_multiple_q1 : gap_multiple_frame_q;

  // Place the error bits of this word
  always_comb begin
    err_next_offset = effective_offset - ERR_POS_W'(WIDTH);
    for (int i = ERR_HITS - 1; i >= 0; i--) begin
      err_hit_pos[i] = effective_offset + gap_multiple[i];
      err_hit[i] = err_hit_pos[i] < ERR_POS_W'(WIDTH);
      if (!err_hit[i]) begin
        err_next_offset = err_hit_pos[i] - ERR_POS_W'(WIDTH);
      end
    end
  end

  // Track the next error bit across words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_offset_q <= '0;
    end else if (tx_srst) begin
      err_offset_q <= ERR_POS_W'(ctl_line_err_gap) - 1'b1;
    end else if (encoder_line_word.valid) begin
      err_offset_q <= err_next_offset;
    end
  end

  // Advance the line PRBS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_state_q <= '1;
    end else if (tx_srst) begin
      prbs_state_q <= '1;
    end else if (encoder_line_word.valid && effective_prbs_gen_en) begin
      prbs_state_q <= prbs_next_state(effective_prbs_state);
    end
  end

  // Select the transmitted word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q1  <= 1'b0;
      err_hit_q1   <= '0;
      burst_hit_q1 <= 1'b0;
    end else begin
      tx_valid_q1 <= encoder_line_word.valid && !tx_srst;
      err_hit_q1 <= (effective_ratio_en && encoder_line_word.valid) ? err_hit : '0;
      burst_hit_q1 <= effective_burst_en && encoder_line_word.valid &&
          (encoder_line_word.word == effective_burst_word);
    end
  end

  always_ff @(posedge clk) begin
    if (encoder_line_word.valid) begin
      tx_data_q1 <= effective_prbs_gen_en ? prbs_word(
          effective_prbs_state
      ) : encoder_line_word.data[WIDTH-1:0];
      for (int i = 0; i < ERR_HITS; i++) begin
        err_pos_q1[i] <= err_hit_pos[i][CW_POS_W-1:0];
      end
      burst_start_q1 <= effective_burst_pos;
      burst_end_q1   <= {1'b0, effective_burst_pos} + {1'b0, effective_burst_len};
    end
  end

  // Build the error mask
  always_comb begin
    logic [WIDTH-1:0] burst_from_start;
    logic [WIDTH-1:0] burst_before_end;
    burst_from_start = {WIDTH{1'b1}} << burst_start_q1;
    burst_before_end = (burst_end_q1 >= (CW_POS_W + 1)'(WIDTH)) ? {WIDTH{1'b1}} :
        ~({WIDTH{1'b1}} << burst_end_q1);
    err_mask = burst_hit_q1 ? (burst_from_start & burst_before_end) : '0;
    for (int i = 0; i < ERR_HITS; i++) begin
      if (err_hit_q1[i]) begin
        err_mask = err_mask | (WIDTH'(1) << err_pos_q1[i]);
      end
    end
  end

  // Register the receive word. The line has no valid, so it loads every cycle.
  always_ff @(posedge clk) begin
    rx_data_q1 <= rx_line_data;
  end

  assign line_align_data = rx_data_q1;

  // Drive the line
  assign tx_line_load = cfg_loopback_q || (tx_valid_q1 && !tx_srst);

  // Clear the register once when the words stop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_line_loaded_q <= 1'b0;
      tx_line_looped_q <= 1'b0;
    end else begin
      tx_line_loaded_q <= tx_line_load;
      tx_line_looped_q <= cfg_loopback_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_line_q <= '0;
    end else if (cfg_loopback_q) begin
      tx_line_q <= rx_data_q1;
    end else if (tx_valid_q1 && !tx_srst) begin
      tx_line_q <= tx_data_q1 ^ err_mask;
    end else if (tx_line_loaded_q) begin
      tx_line_q <= '0;
    end
  end

  // Blank the word still in the output register when TX_SRST starts, so
  // the line is zero from the first cycle of the reset. A looped word is
  // judged by the setting it was loaded under, so switching line loopback
  // off during the reset takes as long as switching it on.
  assign tx_line_data = tx_line_q & {WIDTH{~tx_srst | tx_line_looped_q}};

  // Keep the tail of each word while the checker runs
  always_ff @(posedge clk) begin
    if (ctl_line_prbs_chk_en) begin
      rx_history_q1 <= rx_data_q1[WIDTH-1-:LFSR_W];
    end
  end

  // Predict each received bit from the 28th and 31st before it
  always_ff @(posedge clk) begin
    logic [WIDTH+LFSR_W-1:0] history;
    history = {rx_data_q1, rx_history_q1};
    if (prbs_chk_en_q1) begin
      for (int j = 0; j < WIDTH; j++) begin
        prbs_miss_q2[j] <= history[j+LFSR_W] ^ history[j+LFSR_W-LFSR_TAP] ^ history[j];
      end
    end
  end

  // Count the mismatches in two steps
  always_ff @(posedge clk) begin
    if (prbs_chk_en_q2) begin
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        prbs_chunk_q3[chunk] <= CHUNK_COUNT_W'($countones(prbs_miss_q2[chunk*CHUNK_W+:CHUNK_W]));
      end
    end
  end

  always_comb begin
    prbs_total = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      prbs_total = prbs_total + LINE_CNT_W'(prbs_chunk_q3[chunk]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_chk_en_q1 <= 1'b0;
      prbs_chk_en_q2 <= 1'b0;
      prbs_chk_en_q3 <= 1'b0;
      line_ctl_prbs_err <= '0;
    end else begin
      prbs_chk_en_q1 <= ctl_line_prbs_chk_en;
      prbs_chk_en_q2 <= prbs_chk_en_q1;
      prbs_chk_en_q3 <= prbs_chk_en_q2;
      if (prbs_chk_en_q3) begin
        line_ctl_prbs_err <= prbs_total;
      end else begin
        line_ctl_prbs_err <= '0;
      end
    end
  end

endmodule
