// GF(2^11) decoder tables

package acf_gf_pkg;

  import acf_pkg::*;

  localparam int unsigned GF_SIZE = 1 << GF_M;
  localparam int unsigned POS_W = CW_POS_W;
  localparam int unsigned LAST_BCH_POS = CW_LEN - 2;
  localparam int unsigned PARITY_POS = CW_LEN - 1;

  typedef logic [GF_M-1:0] gf_t;

  // Columns hold the images of alpha^0 .. alpha^10
  typedef gf_t [GF_M-1:0] gf_matrix_t;

  // Two roots of y^3 + y + c, the third is their sum
  typedef struct packed {
    logic found;
    gf_t  root_b;
    gf_t  root_a;
  } cubic_roots_t;

  // Codeword position of a locator
  typedef struct packed {
    logic             valid;
    logic [POS_W-1:0] pos;
  } locator_pos_t;

  typedef gf_t [GF_SIZE-1:0] inv_table_t;
  typedef cubic_roots_t [GF_SIZE-1:0] cubic_table_t;
  typedef locator_pos_t [GF_SIZE-1:0] pos_table_t;

  // Multiply by alpha
  function automatic gf_t gf_times_alpha(input gf_t value);
    return {value[GF_M-2:0], 1'b0} ^ (value[GF_M-1] ? GF_POLY[GF_M-1:0] : '0);
  endfunction

  // Divide by alpha
  function automatic gf_t gf_div_alpha(input gf_t value);
    return {value[0], value[GF_M-1:1]} ^ (value[0] ? {1'b0, GF_POLY[GF_M-1:1]} : '0);
  endfunction

  // Build the matrix of x -> x^(2^k)
  function automatic gf_matrix_t frobenius_matrix(input int unsigned k);
    gf_matrix_t matrix;
    for (int unsigned j = 0; j < GF_M; j++) begin
      matrix[j] = gf_alpha_pow((j << k) % GF_ORDER);
    end
    return matrix;
  endfunction

  localparam gf_matrix_t SQUARE_MATRIX = frobenius_matrix(1);
  localparam gf_matrix_t SQRT_MATRIX = frobenius_matrix(GF_M - 1);

  // Apply a GF(2)-linear map
  function automatic gf_t gf_linear(input gf_matrix_t matrix, input gf_t value);
    gf_t result;
    result = '0;
    for (int unsigned j = 0; j < GF_M; j++) begin
      if (value[j]) result = result ^ matrix[j];
    end
    return result;
  endfunction

  function automatic gf_t gf_square(input gf_t value);
    return gf_linear(SQUARE_MATRIX, value);
  endfunction

  function automatic gf_t gf_sqrt(input gf_t value);
    return gf_linear(SQRT_MATRIX, value);
  endfunction

  // Build the inverse table, zero maps to zero
  function automatic inv_table_t inv_table();
    inv_table_t table_out;
    gf_t power;
    gf_t inverse;
    for (int unsigned i = 0; i < GF_SIZE; i++) table_out[i] = '0;
    power   = gf_t'(1);
    inverse = gf_t'(1);
    for (int unsigned i = 0; i < GF_ORDER; i++) begin
      table_out[power] = inverse;
      power = gf_times_alpha(power);
      inverse = gf_div_alpha(inverse);
    end
    return table_out;
  endfunction

  // Build the locator to position table
  function automatic pos_table_t pos_table();
    pos_table_t table_out;
    gf_t power;
    for (int unsigned i = 0; i < GF_SIZE; i++) table_out[i] = '0;
    power = gf_t'(1);
    for (int unsigned e = 0; e <= LAST_BCH_POS; e++) begin
      table_out[power].valid = 1'b1;
      table_out[power].pos = POS_W'(LAST_BCH_POS - e);
      power = gf_times_alpha(power);
    end
    return table_out;
  endfunction

  // Build the table of y^3 + y + c roots
  function automatic cubic_table_t cubic_table();
    cubic_table_t table_out;
    logic [GF_SIZE-1:0][1:0] hits;
    gf_t y;
    gf_t y_cube;
    gf_t c;
    for (int unsigned i = 0; i < GF_SIZE; i++) table_out[i] = '0;
    hits = '0;

    // Visit y = 0 and then every power of alpha
    y = '0;
    y_cube = '0;
    for (int unsigned i = 0; i < GF_SIZE; i++) begin
      c = y_cube ^ y;
      case (hits[c])
        2'd0: table_out[c].root_a = y;
        2'd1: table_out[c].root_b = y;
        default: table_out[c].found = 1'b1;
      endcase
      hits[c] = hits[c] + 2'd1;
      if (i == 0) begin
        y = gf_t'(1);
        y_cube = gf_t'(1);
      end else begin
        y = gf_times_alpha(y);
        y_cube = gf_times_alpha(gf_times_alpha(gf_times_alpha(y_cube)));
      end
    end

    // Keep entries with three distinct roots only
    for (int unsigned i = 0; i < GF_SIZE; i++) begin
      if (!table_out[i].found) table_out[i] = '0;
    end
    return table_out;
  endfunction

endpackage
