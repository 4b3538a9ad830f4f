// Generator row tree for layout

module acf_row_xor_tree_unit
  import acf_pkg::*;
  import acf_syn_gen_pkg::*;
(
    input  logic             clk,
    input  logic             row_en,
    input  logic             sum_en_q1,
    input  logic [ROW_W-1:0] row_bits,
    output logic [SYN_W-1:0] row_sum_q2
);

  // Give the tree the masks of the syndrome generator, the wider of its two users
  acf_row_xor_tree #(
      .ROW_BITS(ROW_W),
      .TERM_W  (SYN_W),
      .MASKS   (row_masks())
  ) u_row_xor_tree (
      .clk       (clk),
      .row_en    (row_en),
      .sum_en_q1 (sum_en_q1),
      .row_bits  (row_bits),
      .row_sum_q2(row_sum_q2)
  );

endmodule
