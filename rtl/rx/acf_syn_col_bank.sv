// Column partial syndrome bank

module acf_syn_col_bank
  import acf_pkg::*;
#(
    localparam int unsigned PAIR_IDX_W = WORD_IDX_W
) (
    input  logic                  clk,
    input  logic                  acc_valid,
    input  logic                  acc_first,
    input  logic                  acc_last,
    input  logic [     ROW_W-1:0] acc_bits_even,
    input  logic [     ROW_W-1:0] acc_bits_odd,
    input  syn_t                  acc_term_even,
    input  syn_t                  acc_term_odd,
    input  logic                  read_en,
    input  logic [PAIR_IDX_W-1:0] read_pair,
    output syn_t                  read_even_q,
    output syn_t                  read_odd_q
);

  syn_t current     [ROW_W];
  syn_t current_next[ROW_W];
  syn_t shadow      [ROW_W];
  logic acc_en;
  logic load_en;

  // A block restarts the sums at its first row pair, so a break needs no clear
  assign acc_en  = acc_valid;
  assign load_en = acc_valid & acc_last;

  // Add the row pair into every column
  always_comb begin
    for (int unsigned c = 0; c < ROW_W; c++) begin
      current_next[c] = (acc_first ? '0 : current[c])
          ^ (acc_term_even & {SYN_W{acc_bits_even[c]}})
          ^ (acc_term_odd & {SYN_W{acc_bits_odd[c]}});
    end
  end

  always_ff @(posedge clk) begin
    if (acc_en) current <= current_next;
  end

  // Copy the finished block to the shadow at its last row pair
  always_ff @(posedge clk) begin
    if (load_en) shadow <= current_next;
  end

  // Read the previous block's partials of columns 2k and 2k+1
  always_ff @(posedge clk) begin
    if (read_en) begin
      read_even_q <= shadow[{read_pair, 1'b0}];
      read_odd_q  <= shadow[{read_pair, 1'b1}];
    end
  end

endmodule
