// Column accumulator bank

module acf_col_acc_bank
  import acf_pkg::*;
#(
    parameter int unsigned COLUMNS = ROW_W,
    parameter bit ZERO_UNTIL_LOADED = 1'b0,
    localparam int unsigned PAIRS = COLUMNS / 2,
    localparam int unsigned PAIR_IDX_W = $clog2(PAIRS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  bank_clear,
    input  logic                  acc_valid,
    input  logic                  acc_first,
    input  logic                  acc_last,
    input  logic [   COLUMNS-1:0] acc_bits_even,
    input  logic [   COLUMNS-1:0] acc_bits_odd,
    input  logic [ ROW_PAR_W-1:0] acc_term_even,
    input  logic [ ROW_PAR_W-1:0] acc_term_odd,
    input  logic                  read_en,
    input  logic [PAIR_IDX_W-1:0] read_pair,
    output logic [ ROW_PAR_W-1:0] read_even_q,
    output logic [ ROW_PAR_W-1:0] read_odd_q
);

  logic [ROW_PAR_W-1:0] current_q      [COLUMNS];
  logic [ROW_PAR_W-1:0] current_next   [COLUMNS];
  logic [ROW_PAR_W-1:0] previous_q     [COLUMNS];
  logic                 previous_valid;
  logic                 load_en;

  assign load_en = acc_valid & acc_last;

  // Add the row pair into every column
  always_comb begin
    for (int unsigned c = 0; c < COLUMNS; c++) begin
      current_next[c] = (acc_first ? '0 : current_q[c])
          ^ (acc_term_even & {ROW_PAR_W{acc_bits_even[c]}})
          ^ (acc_term_odd & {ROW_PAR_W{acc_bits_odd[c]}});
    end
  end

  // Load without a clear, because a block restarts the sums at its first row pair
  always_ff @(posedge clk) begin
    if (acc_valid) current_q <= current_next;
  end

  // Hand the finished block over at its last row pair
  always_ff @(posedge clk) begin
    if (load_en) previous_q <= current_next;
  end

  // Track whether a block has been handed over
  if (ZERO_UNTIL_LOADED) begin : g_loaded
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        previous_valid <= 1'b0;
      end else if (bank_clear) begin
        previous_valid <= 1'b0;
      end else if (load_en) begin
        previous_valid <= 1'b1;
      end
    end
  end else begin : g_always_loaded
    // Without the zero reads the bank keeps no reset state
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_clear;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_clear   = rst_n & bank_clear;
    assign previous_valid = 1'b1;
  end

  // Read one column pair, zero until a block has been handed over
  always_ff @(posedge clk) begin
    if (read_en) begin
      read_even_q <= previous_valid ? previous_q[{read_pair, 1'b0}] : '0;
      read_odd_q  <= previous_valid ? previous_q[{read_pair, 1'b1}] : '0;
    end
  end

endmodule
