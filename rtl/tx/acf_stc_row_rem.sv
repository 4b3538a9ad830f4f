// Staircase row remainder

module acf_stc_row_rem
  import acf_pkg::*;
  import acf_stc_encoder_pkg::*;
(
    input  logic                      clk,
    input  logic                      row_en,
    input  logic                      sum_en_q1,
    input  logic     [ROW_INFO_W-1:0] row_info,
    output stc_rem_t                  row_rem_q2
);

  localparam int unsigned GROUP_W = 32;
  localparam int unsigned GROUPS = (ROW_INFO_W + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PADDED_W = GROUPS * GROUP_W;

  // Collect the columns whose term x^(638 - c) has bit b set, the parity bit takes every column
  function automatic logic [PADDED_W-1:0] term_mask(input int unsigned b);
    logic [BCH_PAR_W-1:0] feedback;
    logic [BCH_PAR_W-1:0] power;
    logic [ PADDED_W-1:0] mask;
    feedback = bch_feedback();
    power = BCH_PAR_W'(1);
    for (int unsigned n = 0; n < ROW_W - ROW_INFO_W - 1; n++) begin
      power = times_x(power, feedback);
    end
    mask = '0;
    for (int c = ROW_INFO_W - 1; c >= 0; c--) begin
      mask[c] = (b == BCH_PAR_W) ? 1'b1 : power[b];
      power   = times_x(power, feedback);
    end
    return mask;
  endfunction

  logic     [PADDED_W-1:0] row_padded;
  stc_rem_t [  GROUPS-1:0] partial;
  stc_rem_t [  GROUPS-1:0] partial_q1;
  stc_rem_t                total;

  assign row_padded = PADDED_W'(row_info);

  // Reduce each group of columns
  for (genvar b = 0; b < ROW_PAR_W; b++) begin : g_bit
    localparam logic [PADDED_W-1:0] MASK = term_mask(b);
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign partial[g][b] = ^(row_padded[g*GROUP_W+:GROUP_W] & MASK[g*GROUP_W+:GROUP_W]);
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
    if (sum_en_q1) row_rem_q2 <= total;
  end

endmodule
