// Acceptance request stage one

module acf_accept_group
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter  int unsigned LANE_COUNT = LANES,
    localparam int unsigned FLIPS      = LANE_COUNT * MAX_FLIPS
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        sched_core_flush_early,
    input  logic                                                        pipe_group_valid,
    input  logic        [ LANE_COUNT-1:0]                               lane_out_valid,
    input  dec_result_t [ LANE_COUNT-1:0]                               lane_out_result,
    input  logic        [ISSUE_IDX_W-1:0]                               lane_group_issue,
    input  flip_kind_e                                                  slot_column_kind,
    input  logic        [  SET_SEL_W-1:0]                               slot_decoded,
    input  logic        [  SET_SEL_W-1:0]                               slot_backward,
    input  syn_t        [ LANE_COUNT-1:0]                               cross_backward,
    input  syn_t        [ LANE_COUNT-1:0]                               cross_forward,
    output logic                                                        group_rank_valid_q1,
    output logic                                                        group_rank_parity_q1,
    output logic                                                        group_rank_closing_q1,
    output logic        [  FM_ADDR_W-1:0]                               group_rank_forward_addr_q1,
    output logic        [ LANE_COUNT-1:0][MAX_FLIPS-1:0][MAX_FLIPS-1:0] group_rank_order_q1,
    output flip_group_t [      FLIPS-1:0]                               group_rank_flip_q1
);

  localparam logic [CW_POS_W-1:0] ROW_OFFSET = CW_POS_W'(ROW_W);

  // The lanes come in pairs and fit the lane mask of the flip type
  if (LANE_COUNT < 2 || LANE_COUNT % 2 != 0 || LANE_COUNT > LANES) begin : g_shape_check
    $error("acf_accept_group expects an even LANE_COUNT from 2 to LANES");
  end

  logic [FLIPS-1:0][CW_POS_W-1:0] flip_pos;
  logic [FLIPS-1:0][FLIPS-1:0] same_row;
  flip_group_t [FLIPS-1:0] flip_class;
  flip_group_t [FLIPS-1:0] flip;
  // Keep the full width of the lane mask, of which a smaller stage fills the low bits
  logic [FLIPS-1:0][LANES-1:0] group_lanes;
  logic [FLIPS-1:0][FLIP_IDX_W-1:0] group_lead;
  logic [FLIPS-1:0] group_leader;
  syn_t [FLIPS-1:0] group_value;
  logic [LANE_COUNT-1:0][MAX_FLIPS-1:0][MAX_FLIPS-1:0] order;
  logic [FM_ADDR_W-1:0] forward_addr;
  logic flush_q;
  logic lane_group_valid;

  // Register the core flush next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

  // Take the lane results of an issue cycle
  assign lane_group_valid = pipe_group_valid && (&lane_out_valid) && !flush_q;

  // Classify every flip and locate its queues
  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      logic found;
      found = lane_group_valid && !lane_out_result[lane].fail && lane_out_result[lane].count != '0;
      for (int slot = 0; slot < MAX_FLIPS; slot++) begin
        int unsigned index;
        logic exists;
        logic [CW_POS_W-1:0] pos;
        logic [CW_POS_W-1:0] codeword;
        logic [WORD_IDX_W-1:0] pair;
        logic [CW_POS_W-1:0] bit_in_pair;
        logic [SET_SEL_W-1:0] block_slot;

        index = lane * MAX_FLIPS + slot;
        pos = lane_out_result[lane].pos[slot];
        flip_pos[index] = pos;
        exists = found && slot < int'(lane_out_result[lane].count);

        flip_class[index] = '0;
        flip_class[index].backward = pos < ROW_OFFSET;
        flip_class[index].eligible = exists && (!flip_class[index].backward
            || slot_column_kind == FLIP_APPLY || slot_column_kind == FLIP_CLOSE);
        flip_class[index].primer = exists && flip_class[index].backward && slot_column_kind == FLIP_OWN;
        flip_class[index].own_term = flip_syndrome(pos);

        codeword = flip_class[index].backward ? pos : pos - ROW_OFFSET;
        flip_class[index].syn_queue = {!flip_class[index].backward, codeword[SET_BANK_IDX_W-1:0]};
        flip_class[index].syn_word = codeword[CW_IDX_W-1:SET_BANK_IDX_W];

        if (flip_class[index].backward) begin
          pair        = pos[CW_IDX_W-1:1];
          bit_in_pair = (pos[0] ? ROW_OFFSET : '0) + CW_POS_W'({lane_group_issue, LANE_IDX_W'(0)});
          block_slot  = slot_backward;
        end else begin
          pair = WORD_IDX_W'(lane_group_issue) * WORD_IDX_W'(LANE_COUNT / 2) + WORD_IDX_W'(lane / 2);
          bit_in_pair = ((lane % 2 == 1) ? ROW_OFFSET : '0) + codeword;
          block_slot = slot_decoded;
        end
        flip_class[index].fm_row  = pair[FM_ROW_W-1:0];
        flip_class[index].fm_col  = fm_col(bit_in_pair[CW_POS_W-1:FM_SEG_BIT_W], PAIR_COL[pair]);
        flip_class[index].fm_slot = block_slot;
        flip_class[index].fm_addr = fm_addr(block_slot, pair[WORD_IDX_W-1:FM_ROW_W]);
        flip_class[index].fm_bit  = bit_in_pair[FM_SEG_BIT_W-1:0];
        flip_class[index].odd_row = pos[0];
      end
    end
  end

  // Compare positions across lanes
  always_comb begin
    same_row = '0;
    for (int first = 0; first < FLIPS; first++) begin
      for (int second = 0; second < first; second++) begin
        if (flip_lane(first) != flip_lane(second)) begin
          same_row[first][second] = flip_class[first].eligible && flip_class[second].eligible
              && flip_pos[first] == flip_pos[second];
          same_row[second][first] = same_row[first][second];
        end
      end
    end
  end

  // Form the syndrome groups, the lowest lane leads
  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      group_lanes[index] = '0;
      group_lanes[index][flip_lane(index)] = 1'b1;
      group_lead[index] = FLIP_IDX_W'(index);
      for (int other = FLIPS - 1; other >= 0; other--) begin
        if (same_row[index][other]) begin
          group_lanes[index][flip_lane(other)] = 1'b1;
          if (flip_lane(other) < flip_lane(index)) group_lead[index] = FLIP_IDX_W'(other);
        end
      end
      group_leader[index] = flip_class[index].eligible && group_lead[index] == FLIP_IDX_W'(index);
    end
  end

  // Add the crossing terms of each group once
  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      group_value[index] = '0;
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        if (group_lanes[index][lane]) begin
          group_value[index] = group_value[index]
              ^ (flip_class[index].backward ? cross_backward[lane] : cross_forward[lane]);
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      flip[index]        = flip_class[index];
      flip[index].lanes  = group_lanes[index];
      flip[index].lead   = group_lead[index];
      flip[index].leader = group_leader[index];
      flip[index].value  = group_value[index];
    end
  end

  // Order the flips of each lane by position
  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      for (int first = 0; first < MAX_FLIPS; first++) begin
        for (int second = 0; second < MAX_FLIPS; second++) begin
          order[lane][first][second] = flip_pos[lane*MAX_FLIPS+first]
              < flip_pos[lane*MAX_FLIPS+second];
        end
      end
    end
  end

  // Forward words share one address
  assign forward_addr = fm_addr(slot_decoded, lane_group_issue[ISSUE_IDX_W-1:1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_rank_valid_q1 <= 1'b0;
    end else if (flush_q) begin
      group_rank_valid_q1 <= 1'b0;
    end else begin
      group_rank_valid_q1 <= lane_group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_group_valid) begin
      group_rank_parity_q1       <= lane_group_issue[0];
      group_rank_closing_q1      <= slot_column_kind == FLIP_CLOSE;
      group_rank_forward_addr_q1 <= forward_addr;
      group_rank_order_q1        <= order;
      group_rank_flip_q1         <= flip;
    end
  end

endmodule
