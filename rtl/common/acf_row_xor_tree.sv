// Row XOR tree

module acf_row_xor_tree
  import acf_pkg::*;
#(
    parameter int unsigned ROW_BITS = ROW_W,
    parameter int unsigned TERM_W = SYN_W,
    parameter logic [TERM_W-1:0][ROW_BITS-1:0] MASKS,
    localparam int unsigned GROUP_W = 32,
    localparam int unsigned GROUPS = (ROW_BITS + GROUP_W - 1) / GROUP_W
) (
    input  logic                clk,
    input  logic                row_en,
    input  logic                sum_en_q1,
    input  logic [ROW_BITS-1:0] row_bits,
    output logic [  TERM_W-1:0] row_sum_q2
);

  logic [GROUPS-1:0][TERM_W-1:0] partial;
  logic [GROUPS-1:0][TERM_W-1:0] partial_q1;
  logic [TERM_W-1:0]             total;

  // Reduce each group of columns, the last one narrower if GROUP_W does not divide ROW_BITS
  for (genvar b = 0; b < TERM_W; b++) begin : g_bit
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int unsigned LOW = g * GROUP_W;
      localparam int unsigned WIDTH = (ROW_BITS - LOW < GROUP_W) ? ROW_BITS - LOW : GROUP_W;
      assign partial[g][b] = ^(row_bits[LOW+:WIDTH] & MASKS[b][LOW+:WIDTH]);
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
    if (sum_en_q1) row_sum_q2 <= total;
  end

endmodule
