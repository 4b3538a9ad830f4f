// Decoder lane checker

module acf_dec_lane_chk
  import acf_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    lane_in_valid,
    input syn_t                    lane_in_syn,
    input logic        [TAG_W-1:0] lane_in_tag,
    input logic                    lane_out_valid,
    input dec_result_t             lane_out_result,
    input logic        [TAG_W-1:0] lane_out_tag,
    input syn_t                    lane_out_syn
);

  // The reset clears the tracking flops and also disables the assertions
  /* verilator lint_off SYNCASYNCNET */

  // Take the syndrome of a one at every position from the reference model
  acf_model_pkg::syndrome_t position_syndrome[CW_LEN];

  initial acf_model_pkg::position_syndromes(position_syndrome);

  logic [LANE_LAT:1] expect_valid;
  logic [ TAG_W-1:0] expect_tag    [LANE_LAT:1];
  syn_t              expect_syn    [LANE_LAT:1];
  syn_t              flip_syndrome;
  logic              pos_in_range;
  logic              pos_distinct;
  logic              tail_zero;

  // Track inputs for the latency check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[LANE_LAT-1:1], lane_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_tag[1] <= lane_in_tag;
    expect_syn[1] <= lane_in_syn;
    for (int stage = 2; stage <= LANE_LAT; stage++) begin
      expect_tag[stage] <= expect_tag[stage-1];
      expect_syn[stage] <= expect_syn[stage-1];
    end
  end

  // Summarize the reported flips
  always_comb begin
    flip_syndrome = '0;
    pos_in_range  = 1'b1;
    pos_distinct  = 1'b1;
    tail_zero     = 1'b1;
    for (int i = 0; i < MAX_FLIPS; i++) begin
      if (i < int'(lane_out_result.count)) begin
        if (lane_out_result.pos[i] < CW_POS_W'(CW_LEN)) begin
          flip_syndrome = flip_syndrome ^ position_syndrome[lane_out_result.pos[i]];
        end else begin
          pos_in_range = 1'b0;
        end
        for (int j = 0; j < i; j++) begin
          if (lane_out_result.pos[j] == lane_out_result.pos[i]) pos_distinct = 1'b0;
        end
      end else if (lane_out_result.pos[i] != '0) begin
        tail_zero = 1'b0;
      end
    end
  end

  a_out_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lane_out_valid == expect_valid[LANE_LAT]);

  a_out_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_out_valid |-> lane_out_tag == expect_tag[LANE_LAT]);

  a_out_syn :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_out_valid |-> lane_out_syn == expect_syn[LANE_LAT]);

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) lane_out_valid |-> !$isunknown(
      {lane_out_result, lane_out_tag, lane_out_syn}
  ));

  a_pos_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lane_out_valid |-> pos_in_range);

  a_pos_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) lane_out_valid |-> pos_distinct);

  a_pos_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n) lane_out_valid |-> tail_zero);

  a_fail_no_flips :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_out_valid && lane_out_result.fail |-> lane_out_result.count == '0);

  // A correction must leave the codeword with a zero syndrome
  a_flips_clear_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_out_valid && !lane_out_result.fail |-> flip_syndrome == lane_out_syn);

endmodule
