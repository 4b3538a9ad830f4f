// Syndrome generator

module acf_syn_gen
  import acf_pkg::*;
  import acf_syn_gen_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       rx_srst,
    input  line_word_t align_gen_pair,
    input  logic       align_gen_primer,
    output gen_write_t gen_upd_write,
    output logic       gen_sched_write_next,
    output logic       gen_sched_block_start
);

  localparam int unsigned LAST_WORD = WORDS_PER_FRAME - 1;
  localparam syn_table_t COLUMN_SYNDROMES = column_syndromes();

  typedef struct packed {
    logic                  valid;
    logic                  sof;
    logic                  primer;
    logic [WORD_IDX_W-1:0] word;
  } stage_ctl_t;

  stage_ctl_t                  ctl_in;
  stage_ctl_t                  ctl_q1;
  logic                        last_q1;
  logic       [     ROW_W-1:0] row_even_q1;
  logic       [     ROW_W-1:0] row_odd_q1;
  syn_t                        term_even_q1;
  syn_t                        term_odd_q1;
  logic                        write_q1;
  logic                        write_q2;
  logic                        write_q3;
  logic                        last_q2;
  logic       [WORD_IDX_W-1:0] pair_q2;
  syn_t                        row_syn_even_q2;
  syn_t                        row_syn_odd_q2;
  syn_t                        column_syn_even_q2;
  syn_t                        column_syn_odd_q2;

  assign ctl_in = '{
          valid: align_gen_pair.valid,
          sof: align_gen_pair.sof,
          primer: align_gen_primer,
          word: align_gen_pair.word
      };

  // Pipeline the control fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q1                <= '0;
      last_q1               <= 1'b0;
      write_q2              <= 1'b0;
      write_q3              <= 1'b0;
      gen_sched_block_start <= 1'b0;
    end else if (rx_srst) begin
      ctl_q1                <= '0;
      last_q1               <= 1'b0;
      write_q2              <= 1'b0;
      write_q3              <= 1'b0;
      gen_sched_block_start <= 1'b0;
    end else begin
      ctl_q1                <= ctl_in;
      last_q1               <= ctl_in.word == WORD_IDX_W'(LAST_WORD);
      write_q2              <= write_q1;
      write_q3              <= write_q2;
      gen_sched_block_start <= ctl_in.valid & ctl_in.sof;
    end
  end

  // Register the row pair and its column terms
  always_ff @(posedge clk) begin
    if (ctl_in.valid) begin
      row_even_q1  <= align_gen_pair.data[0+:ROW_W];
      row_odd_q1   <= align_gen_pair.data[ROW_W+:ROW_W];
      term_even_q1 <= COLUMN_SYNDROMES[{align_gen_pair.word, 1'b0}];
      term_odd_q1  <= COLUMN_SYNDROMES[{align_gen_pair.word, 1'b1}];
    end
  end

  // Compute the row halves of both codewords
  acf_row_xor_tree #(
      .ROW_BITS(ROW_W),
      .TERM_W  (SYN_W),
      .MASKS   (row_masks())
  ) u_row_even (
      .clk       (clk),
      .row_en    (ctl_in.valid),
      .sum_en_q1 (ctl_q1.valid),
      .row_bits  (align_gen_pair.data[0+:ROW_W]),
      .row_sum_q2(row_syn_even_q2)
  );

  acf_row_xor_tree #(
      .ROW_BITS(ROW_W),
      .TERM_W  (SYN_W),
      .MASKS   (row_masks())
  ) u_row_odd (
      .clk       (clk),
      .row_en    (ctl_in.valid),
      .sum_en_q1 (ctl_q1.valid),
      .row_bits  (align_gen_pair.data[ROW_W+:ROW_W]),
      .row_sum_q2(row_syn_odd_q2)
  );

  // Accumulate column partials and read the previous block
  acf_col_acc_bank #(
      .COLUMNS          (ROW_W),
      .ZERO_UNTIL_LOADED(1'b0)
  ) u_col_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_clear   (1'b0),
      .acc_valid    (ctl_q1.valid),
      .acc_first    (ctl_q1.sof),
      .acc_last     (last_q1),
      .acc_bits_even(row_even_q1),
      .acc_bits_odd (row_odd_q1),
      .acc_term_even(term_even_q1),
      .acc_term_odd (term_odd_q1),
      .read_en      (ctl_q1.valid),
      .read_pair    (ctl_q1.word),
      .read_even_q  (column_syn_even_q2),
      .read_odd_q   (column_syn_odd_q2)
  );

  // Write every row pair except those of the primer block
  assign write_q1 = ctl_q1.valid & ~ctl_q1.primer;

  always_ff @(posedge clk) begin
    if (ctl_q1.valid) begin
      pair_q2 <= ctl_q1.word;
      last_q2 <= last_q1;
    end
  end

  // Combine row and column parts
  always_ff @(posedge clk) begin
    if (write_q2) begin
      gen_upd_write.last     <= last_q2;
      gen_upd_write.pair     <= pair_q2;
      gen_upd_write.syn_even <= row_syn_even_q2 ^ column_syn_even_q2;
      gen_upd_write.syn_odd  <= row_syn_odd_q2 ^ column_syn_odd_q2;
    end
  end

  assign gen_upd_write.valid  = write_q3;
  assign gen_sched_write_next = write_q2;

endmodule
