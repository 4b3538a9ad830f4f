// Syndrome generator constants

package acf_syn_gen_pkg;

  import acf_pkg::*;

  typedef syn_t [ROW_W-1:0] syn_table_t;
  typedef logic [SYN_W-1:0][ROW_W-1:0] syn_row_masks_t;

  // Multiply a field element by alpha
  function automatic logic [GF_M-1:0] times_alpha(input logic [GF_M-1:0] value);
    return {value[GF_M-2:0], 1'b0} ^ (value[GF_M-1] ? GF_POLY[GF_M-1:0] : '0);
  endfunction

  // Multiply a field element by alpha^power, power small
  function automatic logic [GF_M-1:0] times_alpha_pow(input logic [GF_M-1:0] value,
                                                      input int unsigned power);
    logic [GF_M-1:0] product;
    product = value;
    for (int unsigned n = 0; n < power; n++) begin
      product = times_alpha(product);
    end
    return product;
  endfunction

  // Tabulate S for the exponents first..first+639
  function automatic syn_table_t power_syndromes(input int unsigned first);
    syn_table_t table_out;
    syn_t term;
    term.par = 1'b1;
    term.s1  = gf_alpha_pow(first);
    term.s3  = gf_alpha_pow(3 * first);
    term.s5  = gf_alpha_pow(5 * first);
    for (int unsigned j = 0; j < ROW_W; j++) begin
      table_out[j] = term;
      term.s1 = times_alpha(term.s1);
      term.s3 = times_alpha_pow(term.s3, 3);
      term.s5 = times_alpha_pow(term.s5, 5);
    end
    return table_out;
  endfunction

  // Column part, S(i) for row i of the previous block
  function automatic syn_table_t column_syndromes();
    syn_table_t powers;
    syn_table_t terms;
    powers = power_syndromes(CW_LEN - 1 - ROW_W);
    for (int unsigned i = 0; i < ROW_W; i++) begin
      terms[i] = powers[ROW_W-1-i];
    end
    return terms;
  endfunction

  // Row part, the columns whose S(640 + c) has syndrome bit b set
  function automatic syn_row_masks_t row_masks();
    syn_table_t powers;
    syn_row_masks_t masks;
    powers = power_syndromes(0);

    // Give column c the exponent 638 - c, and the overall parity column P only
    for (int unsigned b = 0; b < SYN_W; b++) begin
      for (int unsigned c = 0; c < ROW_W - 1; c++) begin
        masks[b][c] = powers[ROW_W-2-c][b];
      end
      masks[b][ROW_W-1] = (b == SYN_W - 1);
    end
    return masks;
  endfunction

endpackage
