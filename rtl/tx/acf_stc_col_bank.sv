// Staircase column remainder bank

module acf_stc_col_bank
  import acf_pkg::*;
  import acf_stc_encoder_pkg::*;
#(
    parameter int unsigned COLUMNS = ROW_INFO_W,
    localparam int unsigned PAIRS = COLUMNS / 2,
    localparam int unsigned PAIR_IDX_W = $clog2(PAIRS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      bank_clear,
    input  logic                      acc_valid,
    input  logic                      acc_first,
    input  logic                      acc_last,
    input  logic     [   COLUMNS-1:0] acc_bits_even,
    input  logic     [   COLUMNS-1:0] acc_bits_odd,
    input  stc_rem_t                  acc_term_even,
    input  stc_rem_t                  acc_term_odd,
    input  logic                      read_en,
    input  logic     [PAIR_IDX_W-1:0] read_pair,
    output stc_rem_t                  read_even_q,
    output stc_rem_t                  read_odd_q
);

  stc_rem_t current        [COLUMNS];
  stc_rem_t current_next   [COLUMNS];
  stc_rem_t previous       [COLUMNS];
  logic     previous_valid;
  logic     acc_en;
  logic     load_en;

  assign acc_en  = acc_valid;
  assign load_en = acc_valid & acc_last;

  // Add the row pair into every column
  always_comb begin
    for (int unsigned c = 0; c < COLUMNS; c++) begin
      current_next[c] = (acc_first ? '0 : current[c])
          ^ (acc_term_even & {ROW_PAR_W{acc_bits_even[c]}})
          ^ (acc_term_odd & {ROW_PAR_W{acc_bits_odd[c]}});
    end
  end

  always_ff @(posedge clk) begin
    if (acc_en) current <= current_next;
  end

  // Hand the finished block over at its last row pair
  always_ff @(posedge clk) begin
    if (load_en) previous <= current_next;
  end

  // Track whether a previous block exists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid <= 1'b0;
    end else if (bank_clear) begin
      previous_valid <= 1'b0;
    end else if (load_en) begin
      previous_valid <= 1'b1;
    end
  end

  // Read one column pair, zero until a block has been handed over
  always_ff @(posedge clk) begin
    if (read_en) begin
      read_even_q <= previous_valid ? previous[{read_pair, 1'b0}] : '0;
      read_odd_q  <= previous_valid ? previous[{read_pair, 1'b1}] : '0;
    end
  end

endmodule
