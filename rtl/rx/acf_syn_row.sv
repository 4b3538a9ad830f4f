// Row half syndrome

module acf_syn_row
  import acf_pkg::*;
  import acf_syn_gen_pkg::*;
(
    input  logic             clk,
    input  logic             row_en,
    input  logic             sum_en_q1,
    input  logic [ROW_W-1:0] row_bits,
    output syn_t             row_syn_q2
);

  localparam int unsigned GROUP_W = 32;
  localparam int unsigned GROUPS = ROW_W / GROUP_W;

  // Collect the columns whose S(640 + c) has bit b set
  function automatic logic [ROW_W-1:0] term_mask(input int unsigned b);
    syn_t term;
    logic [ROW_W-1:0] mask;
    term = '{par: 1'b1, s5: GF_M'(1), s3: GF_M'(1), s1: GF_M'(1)};
    mask = '0;

    // Walk from column 638 (exponent 0) down to column 0
    for (int c = ROW_W - 2; c >= 0; c--) begin
      mask[c] = term[b];
      term.s1 = times_alpha(term.s1);
      term.s3 = times_alpha_pow(term.s3, 3);
      term.s5 = times_alpha_pow(term.s5, 5);
    end

    // Overall parity column counts in P only
    mask[ROW_W-1] = (b == SYN_W - 1);
    return mask;
  endfunction

  syn_t [GROUPS-1:0] partial;
  syn_t [GROUPS-1:0] partial_q1;
  syn_t              total;

  // Reduce each group of columns
  for (genvar b = 0; b < SYN_W; b++) begin : g_bit
    localparam logic [ROW_W-1:0] MASK = term_mask(b);
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign partial[g][b] = ^(row_bits[g*GROUP_W+:GROUP_W] & MASK[g*GROUP_W+:GROUP_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (row_en) partial_q1 <= partial;
  end

  // Sum the groups
  always_comb begin
    total = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      total = total ^ partial_q1[g];
    end
  end

  always_ff @(posedge clk) begin
    if (sum_en_q1) row_syn_q2 <= total;
  end

endmodule
