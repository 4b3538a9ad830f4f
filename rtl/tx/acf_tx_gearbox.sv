// Transmit 1280-to-1212 gearbox

module acf_tx_gearbox
  import acf_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      tx_srst,
    input  logic                      gearbox_run,
    input  tx_mode_t                  frame_mode,
    input  logic     [  CLIENT_W-1:0] slot_data,
    output logic     [WORD_IDX_W-1:0] head_word,
    output logic                      head_start,
    output logic     [    CHAN_W-1:0] head_slot_low,
    output tx_info_t                  client_framer_info
);

  // Frame geometry
  localparam int unsigned FIRST_SLOT_WORD = OH_BITS / INFO_W;
  localparam int unsigned FIRST_SLOT_FILL = OH_BITS - FIRST_SLOT_WORD * INFO_W;
  localparam int unsigned SLOT_GROWTH = CLIENT_W - INFO_W;
  localparam int unsigned FILL_W = $clog2(CLIENT_W);
  localparam int unsigned FINE_W = 6;
  localparam int unsigned COARSE_W = FILL_W - FINE_W;
  localparam int unsigned FINE_OUT_W = CLIENT_W + (1 << FINE_W) - 1;
  localparam int unsigned SPAN_W = INFO_W + CLIENT_W;

  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_FRAME - 1);
  localparam logic [WORD_IDX_W-1:0] FIRST_WORD = WORD_IDX_W'(FIRST_SLOT_WORD);
  localparam logic [FILL_W-1:0] FILL_START = FILL_W'(FIRST_SLOT_FILL);
  localparam logic [FILL_W-1:0] FILL_GROWTH = FILL_W'(SLOT_GROWTH);
  localparam logic [FILL_W-1:0] FILL_WORD = FILL_W'(INFO_W);

  // Track the head word, the bits carried into it and the slot index. Word 2
  // loads the carry with the overhead bits of word 3, so slot 0 starts there
  // by the same rule as every other slot.
  logic [WORD_IDX_W-1:0] word_q0;
  logic [    FILL_W-1:0] fill_q0;
  logic [SLOT_IDX_W-1:0] slot_q0;
  logic                  valid_q0;
  logic                  start_q0;

  assign valid_q0 = gearbox_run & ~tx_srst;
  assign start_q0 = valid_q0 & (word_q0 >= FIRST_WORD) & (fill_q0 < FILL_WORD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q0 <= '0;
      fill_q0 <= '0;
      slot_q0 <= '0;
    end else if (tx_srst) begin
      word_q0 <= '0;
      fill_q0 <= '0;
      slot_q0 <= '0;
    end else if (valid_q0) begin
      word_q0 <= (word_q0 == LAST_WORD) ? '0 : word_q0 + 1'b1;

      if (word_q0 == FIRST_WORD - 1'b1) begin
        fill_q0 <= FILL_START;
      end else if (start_q0) begin
        fill_q0 <= fill_q0 + FILL_GROWTH;
      end else if (word_q0 >= FIRST_WORD) begin
        fill_q0 <= fill_q0 - FILL_WORD;
      end

      if (word_q0 == LAST_WORD) begin
        slot_q0 <= '0;
      end else if (start_q0) begin
        slot_q0 <= slot_q0 + 1'b1;
      end
    end
  end

  assign head_word = word_q0;
  assign head_start = start_q0;
  assign head_slot_low = slot_q0[CHAN_W-1:0];

  // Register the slot word and its offset in the line word
  logic                      valid_q1;
  logic     [WORD_IDX_W-1:0] word_q1;
  tx_mode_t                  mode_q1;
  logic                      start_q1;
  logic     [    FILL_W-1:0] shift_q1;
  logic     [  CLIENT_W-1:0] data_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      start_q1 <= 1'b0;
    end else begin
      valid_q1 <= valid_q0;
      start_q1 <= start_q0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q0) begin
      word_q1 <= word_q0;
      mode_q1 <= frame_mode;
    end
    if (start_q0) begin
      shift_q1 <= fill_q0;
      data_q1  <= slot_data;
    end
  end

  // Shift finely by the low offset bits
  logic                      valid_q2;
  logic     [WORD_IDX_W-1:0] word_q2;
  tx_mode_t                  mode_q2;
  logic                      start_q2;
  logic     [  COARSE_W-1:0] coarse_q2;
  logic     [FINE_OUT_W-1:0] fine_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      start_q2 <= 1'b0;
    end else if (tx_srst) begin
      valid_q2 <= 1'b0;
      start_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
      start_q2 <= start_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      word_q2 <= word_q1;
      mode_q2 <= mode_q1;
    end
    if (start_q1) begin
      coarse_q2 <= shift_q1[FILL_W-1:FINE_W];
      fine_q2   <= FINE_OUT_W'(data_q1) << shift_q1[FINE_W-1:0];
    end
  end

  // Shift coarsely and merge with the carried bits. The carry has no reset,
  // so the overhead words ignore it and load it with zeros.
  logic [  SPAN_W-1:0] slot_span;
  logic [  SPAN_W-1:0] carry_span;
  logic [  SPAN_W-1:0] line_span;
  logic [CLIENT_W-1:0] carry_q;

  assign slot_span  = start_q2 ? (SPAN_W'(fine_q2) << {coarse_q2, FINE_W'(0)}) : '0;
  assign carry_span = (word_q2 >= FIRST_WORD) ? SPAN_W'(carry_q) : '0;
  assign line_span  = slot_span | carry_span;

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      carry_q <= line_span[INFO_W+:CLIENT_W];
    end
  end

  // Output register
  logic                      out_valid_q;
  logic                      out_sof_q;
  logic     [WORD_IDX_W-1:0] out_word_q;
  tx_mode_t                  out_mode_q;
  logic     [    INFO_W-1:0] out_info_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_sof_q   <= 1'b0;
      out_word_q  <= '0;
      out_mode_q  <= '0;
    end else if (tx_srst) begin
      out_valid_q <= 1'b0;
      out_sof_q   <= 1'b0;
    end else begin
      out_valid_q <= valid_q2;
      out_sof_q   <= valid_q2 & (word_q2 == '0);
      if (valid_q2) begin
        out_word_q <= word_q2;
        out_mode_q <= mode_q2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      out_info_q <= line_span[INFO_W-1:0];
    end
  end

  assign client_framer_info.valid = out_valid_q;
  assign client_framer_info.sof   = out_sof_q;
  assign client_framer_info.word  = out_word_q;
  assign client_framer_info.mode  = out_mode_q;
  assign client_framer_info.info  = out_info_q;

endmodule
