// Staircase encoder

module acf_stc_encoder
  import acf_pkg::*;
  import acf_stc_encoder_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       tx_srst,
    input  tx_info_t   framer_encoder_info,
    output line_word_t encoder_line_word
);

  localparam int unsigned LAST_WORD = WORDS_PER_FRAME - 1;
  localparam int unsigned INFO_PAIRS = ROW_INFO_W / 2;
  localparam int unsigned PARITY_PAIRS = ROW_PAR_W / 2;
  localparam int unsigned INFO_PAIR_W = $clog2(INFO_PAIRS);
  localparam int unsigned PARITY_PAIR_W = $clog2(PARITY_PAIRS);
  localparam stc_rem_table_t COLUMN_TERMS = column_terms();

  typedef struct packed {
    logic                  valid;
    logic                  sof;
    logic [WORD_IDX_W-1:0] word;
  } stage_ctl_t;

  stage_ctl_t                     ctl_in;
  stage_ctl_t                     ctl_q1;
  stage_ctl_t                     ctl_q2;
  stage_ctl_t                     ctl_q3;
  logic                           last_q1;
  logic                           last_q2;
  logic                           last_q3;
  logic       [   ROW_INFO_W-1:0] info_even_q1;
  logic       [   ROW_INFO_W-1:0] info_odd_q1;
  stc_rem_t                       term_even_q1;
  stc_rem_t                       term_odd_q1;
  stc_rem_t                       term_even_q2;
  stc_rem_t                       term_odd_q2;
  stc_rem_t                       term_even_q3;
  stc_rem_t                       term_odd_q3;
  logic       [   ROW_INFO_W-1:0] info_even_q2;
  logic       [   ROW_INFO_W-1:0] info_odd_q2;
  logic                           parity_part_q2;
  logic                           bypass_q1;
  logic                           bypass_q2;
  stc_rem_t                       row_rem_even_q2;
  stc_rem_t                       row_rem_odd_q2;
  stc_rem_t                       info_col_even_q2;
  stc_rem_t                       info_col_odd_q2;
  stc_rem_t                       parity_col_even_q2;
  stc_rem_t                       parity_col_odd_q2;
  logic       [    ROW_PAR_W-1:0] parity_even;
  logic       [    ROW_PAR_W-1:0] parity_odd;
  logic       [       LINE_W-1:0] line_data;
  logic                           info_read_q1;
  logic                           parity_read_q1;
  logic       [  INFO_PAIR_W-1:0] info_pair_q1;
  logic       [PARITY_PAIR_W-1:0] parity_pair_q1;
  logic       [    ROW_PAR_W-1:0] sent_parity_even_q3;
  logic       [    ROW_PAR_W-1:0] sent_parity_odd_q3;

  // Fields of the mode other than the bypass flag play no part in encoding
  /* verilator lint_off UNUSEDSIGNAL */
  tx_mode_t                       unused_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_mode = framer_encoder_info.mode;

  assign ctl_in = '{
          valid: framer_encoder_info.valid,
          sof: framer_encoder_info.sof,
          word: framer_encoder_info.word
      };

  // Pipeline the control fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q1 <= '0;
      ctl_q2 <= '0;
      ctl_q3 <= '0;
    end else if (tx_srst) begin
      ctl_q1 <= '0;
      ctl_q2 <= '0;
      ctl_q3 <= '0;
    end else begin
      ctl_q1 <= ctl_in;
      ctl_q2 <= ctl_q1;
      ctl_q3 <= ctl_q2;
    end
  end

  // Number the parity pairs from the first word after the information pairs
  function automatic logic [PARITY_PAIR_W-1:0] parity_pair(input logic [WORD_IDX_W-1:0] word);
    return PARITY_PAIR_W'(word - WORD_IDX_W'(INFO_PAIRS));
  endfunction

  // Decode the bank controls a stage ahead, so that every bank input is a flop.
  // Clear the parity pair to its value for word 0, which is not zero, because
  // ctl_q1 clears to word 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q1        <= 1'b0;
      last_q2        <= 1'b0;
      last_q3        <= 1'b0;
      info_read_q1   <= 1'b0;
      parity_read_q1 <= 1'b0;
      parity_pair_q1 <= parity_pair('0);
    end else if (tx_srst) begin
      last_q1        <= 1'b0;
      last_q2        <= 1'b0;
      last_q3        <= 1'b0;
      info_read_q1   <= 1'b0;
      parity_read_q1 <= 1'b0;
      parity_pair_q1 <= parity_pair('0);
    end else begin
      last_q1        <= ctl_in.word == WORD_IDX_W'(LAST_WORD);
      last_q2        <= last_q1;
      last_q3        <= last_q2;
      info_read_q1   <= ctl_in.valid & (ctl_in.word < WORD_IDX_W'(INFO_PAIRS));
      parity_read_q1 <= ctl_in.valid & (ctl_in.word >= WORD_IDX_W'(INFO_PAIRS));
      parity_pair_q1 <= parity_pair(ctl_in.word);
    end
  end

  // Register the row pair and its column terms
  always_ff @(posedge clk) begin
    if (ctl_in.valid) begin
      bypass_q1    <= framer_encoder_info.mode.fec_bypass;
      info_even_q1 <= framer_encoder_info.info[0+:ROW_INFO_W];
      info_odd_q1  <= framer_encoder_info.info[ROW_INFO_W+:ROW_INFO_W];
      term_even_q1 <= COLUMN_TERMS[{framer_encoder_info.word, 1'b0}];
      term_odd_q1  <= COLUMN_TERMS[{framer_encoder_info.word, 1'b1}];
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_q1.valid) begin
      bypass_q2    <= bypass_q1;
      info_even_q2 <= info_even_q1;
      info_odd_q2  <= info_odd_q1;
      term_even_q2 <= term_even_q1;
      term_odd_q2  <= term_odd_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_q2.valid) begin
      term_even_q3 <= term_even_q2;
      term_odd_q3  <= term_odd_q2;
    end
  end

  // Compute the row parts of both codewords
  acf_row_xor_tree #(
      .ROW_BITS(ROW_INFO_W),
      .TERM_W  (ROW_PAR_W),
      .MASKS   (row_masks())
  ) u_row_rem_even (
      .clk       (clk),
      .row_en    (ctl_in.valid),
      .sum_en_q1 (ctl_q1.valid),
      .row_bits  (framer_encoder_info.info[0+:ROW_INFO_W]),
      .row_sum_q2(row_rem_even_q2)
  );

  acf_row_xor_tree #(
      .ROW_BITS(ROW_INFO_W),
      .TERM_W  (ROW_PAR_W),
      .MASKS   (row_masks())
  ) u_row_rem_odd (
      .clk       (clk),
      .row_en    (ctl_in.valid),
      .sum_en_q1 (ctl_q1.valid),
      .row_bits  (framer_encoder_info.info[ROW_INFO_W+:ROW_INFO_W]),
      .row_sum_q2(row_rem_odd_q2)
  );

  // Pick the bank that holds columns 2k and 2k+1
  assign info_pair_q1 = ctl_q1.word;

  always_ff @(posedge clk) begin
    if (ctl_q1.valid) parity_part_q2 <= parity_read_q1;
  end

  // Add information columns as the row pair enters
  acf_col_acc_bank #(
      .COLUMNS          (ROW_INFO_W),
      .ZERO_UNTIL_LOADED(1'b1)
  ) u_info_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_clear   (tx_srst),
      .acc_valid    (ctl_q1.valid),
      .acc_first    (ctl_q1.sof),
      .acc_last     (last_q1),
      .acc_bits_even(info_even_q1),
      .acc_bits_odd (info_odd_q1),
      .acc_term_even(term_even_q1),
      .acc_term_odd (term_odd_q1),
      .read_en      (info_read_q1),
      .read_pair    (info_pair_q1),
      .read_even_q  (info_col_even_q2),
      .read_odd_q   (info_col_odd_q2)
  );

  // Add parity columns once the parity has been sent, so bypass frames add zeros
  acf_col_acc_bank #(
      .COLUMNS          (ROW_PAR_W),
      .ZERO_UNTIL_LOADED(1'b1)
  ) u_parity_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_clear   (tx_srst),
      .acc_valid    (ctl_q3.valid),
      .acc_first    (ctl_q3.sof),
      .acc_last     (last_q3),
      .acc_bits_even(sent_parity_even_q3),
      .acc_bits_odd (sent_parity_odd_q3),
      .acc_term_even(term_even_q3),
      .acc_term_odd (term_odd_q3),
      .read_en      (parity_read_q1),
      .read_pair    (parity_pair_q1),
      .read_even_q  (parity_col_even_q2),
      .read_odd_q   (parity_col_odd_q2)
  );

  // Combine row and column parts into the parity columns
  function automatic logic [ROW_PAR_W-1:0] parity_columns(input stc_rem_t row_part,
                                                          input stc_rem_t column_part);
    stc_rem_t sum;
    logic [ROW_PAR_W-1:0] columns;
    sum = row_part ^ column_part;
    for (int unsigned j = 0; j < BCH_PAR_W; j++) begin
      columns[j] = sum.rem[BCH_PAR_W-1-j];
    end
    columns[ROW_PAR_W-1] = sum.par ^ (^sum.rem);
    return columns;
  endfunction

  always_comb begin
    parity_even = '0;
    parity_odd  = '0;
    if (!bypass_q2) begin
      parity_even =
          parity_columns(row_rem_even_q2, parity_part_q2 ? parity_col_even_q2 : info_col_even_q2);
      parity_odd =
          parity_columns(row_rem_odd_q2, parity_part_q2 ? parity_col_odd_q2 : info_col_odd_q2);
    end
  end

  assign line_data = {parity_odd, info_odd_q2, parity_even, info_even_q2};

  // Register the output word
  always_ff @(posedge clk) begin
    if (ctl_q2.valid) encoder_line_word.data <= line_data;
  end

  assign encoder_line_word.valid = ctl_q3.valid;
  assign encoder_line_word.sof = ctl_q3.sof;
  assign encoder_line_word.word = ctl_q3.word;

  assign sent_parity_even_q3 = encoder_line_word.data[ROW_INFO_W+:ROW_PAR_W];
  assign sent_parity_odd_q3 = encoder_line_word.data[ROW_W+ROW_INFO_W+:ROW_PAR_W];

endmodule
