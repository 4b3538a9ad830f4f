// Staircase encoder constants

package acf_stc_encoder_pkg;

  import acf_pkg::*;

  // BCH remainder with the parity of the bits it covers
  typedef struct packed {
    logic                 par;
    logic [BCH_PAR_W-1:0] rem;
  } stc_rem_t;

  typedef stc_rem_t [ROW_W-1:0] stc_rem_table_t;
  typedef logic [ROW_PAR_W-1:0][ROW_INFO_W-1:0] stc_row_masks_t;

  localparam int unsigned MIN_POLY_COUNT = 3;

  // Cycles from framer_encoder_info to encoder_line_word, read by the checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned ENC_LAT = 3;
  /* verilator lint_on UNUSEDPARAM */

  // Form the minimal polynomial of alpha^power over GF(2)
  function automatic logic [GF_M:0] min_poly(input int unsigned power);
    logic [GF_M:0][GF_M-1:0] coef;
    logic [GF_M-1:0] first_root;
    logic [GF_M-1:0] root;
    logic [GF_M:0] result;
    coef = '0;
    coef[0] = GF_M'(1);
    first_root = gf_alpha_pow(power);
    root = first_root;

    // Multiply by (x + root) over the cyclotomic coset
    for (int unsigned step = 0; step < GF_M; step++) begin
      for (int d = GF_M; d > 0; d--) begin
        coef[d] = coef[d-1] ^ gf_mul(coef[d], root);
      end
      coef[0] = gf_mul(coef[0], root);
      root = gf_mul(root, root);
      if (root == first_root) break;
    end

    // Keep the GF(2) coefficients
    for (int d = 0; d <= GF_M; d++) begin
      result[d] = coef[d][0];
    end
    return result;
  endfunction

  // Multiply two GF(2) polynomials
  function automatic logic [BCH_PAR_W:0] poly_mul(input logic [BCH_PAR_W:0] a,
                                                  input logic [GF_M:0] b);
    logic [BCH_PAR_W:0] product;
    product = '0;
    for (int d = 0; d <= GF_M; d++) begin
      if (b[d]) product = product ^ (a << d);
    end
    return product;
  endfunction

  // Build g(x) from the minimal polynomials of alpha, alpha^3 and alpha^5
  function automatic logic [BCH_PAR_W:0] bch_generator();
    logic [BCH_PAR_W:0] generator;
    generator = (BCH_PAR_W + 1)'(1);
    for (int unsigned k = 0; k < MIN_POLY_COUNT; k++) begin
      generator = poly_mul(generator, min_poly(2 * k + 1));
    end
    return generator;
  endfunction

  // Drop the x^33 term of g(x)
  function automatic logic [BCH_PAR_W-1:0] bch_feedback();
    return BCH_PAR_W'(bch_generator());
  endfunction

  // Multiply a remainder by x modulo g(x)
  function automatic logic [BCH_PAR_W-1:0] times_x(input logic [BCH_PAR_W-1:0] value,
                                                   input logic [BCH_PAR_W-1:0] feedback);
    return {value[BCH_PAR_W-2:0], 1'b0} ^ (value[BCH_PAR_W-1] ? feedback : '0);
  endfunction

  // Tabulate x^(first + j) mod g(x) for j = 0..639, each with parity one
  function automatic stc_rem_table_t power_table(input int unsigned first);
    stc_rem_table_t table_out;
    logic [BCH_PAR_W-1:0] feedback;
    logic [BCH_PAR_W-1:0] power;
    feedback = bch_feedback();
    power = BCH_PAR_W'(1);
    for (int unsigned n = 0; n < first; n++) begin
      power = times_x(power, feedback);
    end
    for (int unsigned j = 0; j < ROW_W; j++) begin
      table_out[j].par = 1'b1;
      table_out[j].rem = power;
      power = times_x(power, feedback);
    end
    return table_out;
  endfunction

  // Column part, row i of a column is the term x^(1278 - i)
  function automatic stc_rem_table_t column_terms();
    stc_rem_table_t powers;
    stc_rem_table_t terms;
    powers = power_table(CW_LEN - 1 - ROW_W);
    for (int unsigned i = 0; i < ROW_W; i++) begin
      terms[i] = powers[ROW_W-1-i];
    end
    return terms;
  endfunction

  // Row part, the columns whose x^(638 - c) has bit b set, and every column in the parity bit
  function automatic stc_row_masks_t row_masks();
    stc_rem_table_t powers;
    stc_row_masks_t masks;
    powers = power_table(ROW_W - ROW_INFO_W - 1);
    for (int unsigned c = 0; c < ROW_INFO_W; c++) begin
      for (int unsigned b = 0; b < ROW_PAR_W; b++) begin
        masks[b][c] = powers[ROW_INFO_W-1-c][b];
      end
    end
    return masks;
  endfunction

endpackage
