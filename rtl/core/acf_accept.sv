// Lane acceptance

module acf_accept
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                                                accept_valid,
    input  dec_result_t    [      LANES-1:0]                    lane_out_result,
    input  logic           [ISSUE_IDX_W-1:0]                    accept_issue,
    input  flip_kind_e                                          accept_column_kind,
    input  logic           [  SET_SEL_W-1:0]                    accept_decoded,
    input  logic           [  SET_SEL_W-1:0]                    accept_backward,
    input  logic           [ WINDOW_POS-1:0]                    syn_queue_held,
    input  logic           [ SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ,
    input  fm_queue_view_t [   FM_BANKS-1:0]                    window_upd_fm_queue,
    output logic           [      LANES-1:0]                    accept_lane,
    output logic           [      LANES-1:0]                    accept_deferred,
    output syn_push_t      [       REQS-1:0]                    accept_syn_push,
    output fm_push_t       [      LANES-1:0][    MAX_FLIPS-1:0] upd_window_fm_push
);

  localparam int unsigned SYN_QUEUE_W = SET_BANK_IDX_W + 1;
  localparam int unsigned FM_KEY_W = FM_Q_SEL_W;
  localparam int unsigned ROW_PAIR_W = WORD_IDX_W;
  localparam int unsigned BIT_IN_PAIR_W = CW_POS_W;
  localparam logic [BIT_IN_PAIR_W-1:0] ROW_OFFSET = BIT_IN_PAIR_W'(ROW_W);

  logic [LANES-1:0] lane_found;
  logic [REQS-1:0][CW_POS_W-1:0] flip_pos;
  logic [REQS-1:0] flip_backward;
  logic [REQS-1:0] flip_applied;

  logic [REQS-1:0][SYN_QUEUE_W-1:0] syn_queue;
  logic [REQS-1:0][SET_BANK_WORD_W-1:0] syn_word;
  logic [REQS-1:0] syn_fresh;
  logic [REQS-1:0][REQ_COUNT_W-1:0] syn_free;
  logic [REQS-1:0] syn_ok;
  logic [REQS-1:0][SYN_RANK_W-1:0] syn_rank;

  logic [REQS-1:0][FM_ROW_W-1:0] fm_row;
  logic [REQS-1:0][FM_COL_W-1:0] fm_col_index;
  logic [REQS-1:0][FM_ADDR_W-1:0] fm_address;
  logic [REQS-1:0][FM_SEG_BIT_W-1:0] fm_bit;
  logic [REQS-1:0][FM_KEY_W-1:0] fm_queue;
  logic [REQS-1:0] fm_valid;
  logic [REQS-1:0] fm_fresh;
  logic [REQS-1:0][FM_Q_IDX_W-1:0] fm_held_entry;
  logic [REQS-1:0][REQ_COUNT_W-1:0] fm_free;
  logic [REQS-1:0] fm_ok;
  logic [REQS-1:0][FM_Q_IDX_W-1:0] fm_rank;

  logic [FM_ADDR_W-1:0] forward_address;
  logic [FM_ADDR_W-1:0] backward_base;
  logic [1:0][FM_COL_W-1:0] backward_segment;
  logic [FM_BANKS-1:0] forward_held;
  logic [FM_BANKS-1:0][FM_Q_IDX_W-1:0] forward_entry;
  logic [FM_BANKS-1:0][FM_BLOCK_GROUPS-1:0] backward_held;
  logic [FM_BANKS-1:0][FM_BLOCK_GROUPS-1:0][FM_Q_IDX_W-1:0] backward_entry;
  logic [CW_PER_SET-1:0] column_held;
  logic [CW_PER_SET-1:0][FM_Q_IDX_W-1:0] column_entry;

  // Classify every flip by the state of its block
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_found[lane] = accept_valid && !lane_out_result[lane].fail
          && lane_out_result[lane].count != '0;
      for (int flip = 0; flip < MAX_FLIPS; flip++) begin
        int req;
        req = lane * MAX_FLIPS + flip;
        flip_pos[req] = lane_out_result[lane].pos[flip];
        flip_backward[req] = flip_pos[req] < CW_POS_W'(ROW_W);
        flip_applied[req] = lane_found[lane] && flip < int'(lane_out_result[lane].count)
            && (!flip_backward[req] || accept_column_kind == FLIP_APPLY);
      end
    end
  end

  // Form the crossing syndrome requests
  always_comb begin
    for (int req = 0; req < REQS; req++) begin
      logic [CW_IDX_W-1:0] codeword;
      codeword = CW_IDX_W'(flip_backward[req] ? flip_pos[req] : flip_pos[req] - CW_POS_W'(ROW_W));
      syn_queue[req] = {!flip_backward[req], codeword[SET_BANK_IDX_W-1:0]};
      syn_word[req] = codeword[CW_IDX_W-1:SET_BANK_IDX_W];
      syn_fresh[req] = !syn_queue_held[flip_pos[req]];
      syn_free[req] = REQ_COUNT_W'(SYN_Q_DEPTH) - syn_queue_occ[syn_queue[req]];
    end
  end

  // Locate the flip-map word of every flip
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [CW_IDX_W-1:0] row_index;
      row_index = {accept_issue, LANE_IDX_W'(lane)};
      for (int flip = 0; flip < MAX_FLIPS; flip++) begin
        int req;
        logic [ROW_PAIR_W-1:0] row_pair;
        logic [BIT_IN_PAIR_W-1:0] bit_in_pair;
        logic [SET_SEL_W-1:0] block_slot;
        req = lane * MAX_FLIPS + flip;
        if (flip_backward[req]) begin
          row_pair    = flip_pos[req][CW_IDX_W-1:1];
          bit_in_pair = (flip_pos[req][0] ? ROW_OFFSET : '0) + BIT_IN_PAIR_W'(row_index);
          block_slot  = accept_backward;
        end else begin
          row_pair    = row_index[CW_IDX_W-1:1];
          bit_in_pair = (row_index[0] ? ROW_OFFSET : '0) + flip_pos[req] - ROW_OFFSET;
          block_slot  = accept_decoded;
        end
        fm_row[req] = row_pair[FM_ROW_W-1:0];
        fm_col_index[req] = fm_col(bit_in_pair[BIT_IN_PAIR_W-1:FM_SEG_BIT_W], PAIR_COL[row_pair]);
        fm_address[req] = fm_addr(block_slot, row_pair[ROW_PAIR_W-1:FM_ROW_W]);
        fm_bit[req] = bit_in_pair[FM_SEG_BIT_W-1:0];
        fm_queue[req] = fm_queue_index(fm_row[req], fm_col_index[req]);
      end
    end
  end

  // Match held flip-map entries against the two block slots of this cycle
  assign forward_address = fm_addr(accept_decoded, accept_issue[ISSUE_IDX_W-1:1]);
  assign backward_base   = fm_addr(accept_backward, '0);

  always_comb begin
    forward_held   = '0;
    forward_entry  = '0;
    backward_held  = '0;
    backward_entry = '0;
    for (int queue = 0; queue < FM_BANKS; queue++) begin
      for (int entry = 0; entry < FM_Q_DEPTH; entry++) begin
        logic held;
        logic [FM_ADDR_W-1:0] offset;
        held = FM_Q_COUNT_W'(entry) < window_upd_fm_queue[queue].occ
            && !(window_upd_fm_queue[queue].pop && entry == 0);
        offset = window_upd_fm_queue[queue].addr[entry] - backward_base;
        if (held && window_upd_fm_queue[queue].addr[entry] == forward_address) begin
          forward_held[queue]  = 1'b1;
          forward_entry[queue] = FM_Q_IDX_W'(entry);
        end
        if (held && offset < FM_ADDR_W'(FM_BLOCK_GROUPS)) begin
          backward_held[queue][offset[FM_GROUP_W-1:0]]  = 1'b1;
          backward_entry[queue][offset[FM_GROUP_W-1:0]] = FM_Q_IDX_W'(entry);
        end
      end
    end
  end

  // Segment of a column flip is shared by all lanes of an issue cycle
  always_comb begin
    for (int odd = 0; odd < 2; odd++) begin
      backward_segment[odd] = FM_COL_W'((BIT_IN_PAIR_W'(odd * ROW_W)
          + BIT_IN_PAIR_W'({accept_issue, LANE_IDX_W'(0)})) >> FM_SEG_BIT_W);
    end
  end

  // Spread the backward matches over column positions to avoid a bank mux per lane
  always_comb begin
    column_held  = '0;
    column_entry = '0;
    for (int pos = 0; pos < CW_PER_SET; pos++) begin
      for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
        if (backward_segment[pos%2] == FM_COL_W'(segment)) begin
          column_held[pos] = backward_held[
              fm_queue_index(FM_ROW_W'((pos/2)%FM_ROWS),
                             fm_col(FM_COL_W'(segment), PAIR_COL[pos/2]))][pos/(2*FM_ROWS)];
          column_entry[pos] = backward_entry[
              fm_queue_index(FM_ROW_W'((pos/2)%FM_ROWS),
                             fm_col(FM_COL_W'(segment), PAIR_COL[pos/2]))][pos/(2*FM_ROWS)];
        end
      end
    end
  end

  // Merge two flips of one lane into the same flip-map word
  always_comb begin
    for (int req = 0; req < REQS; req++) begin
      fm_valid[req] = flip_applied[req];
      for (int other = (req / MAX_FLIPS) * MAX_FLIPS; other < req; other++) begin
        if (flip_applied[other] && fm_queue[other] == fm_queue[req]
            && fm_address[other] == fm_address[req]) begin
          fm_valid[req] = 1'b0;
        end
      end
      if (flip_backward[req]) begin
        fm_fresh[req] = !column_held[flip_pos[req][CW_IDX_W-1:0]];
        fm_held_entry[req] = column_entry[flip_pos[req][CW_IDX_W-1:0]];
      end else begin
        fm_fresh[req] = !forward_held[fm_queue[req]];
        fm_held_entry[req] = forward_entry[fm_queue[req]];
      end
      fm_free[req] = REQ_COUNT_W'(FM_Q_DEPTH) - window_upd_fm_queue[fm_queue[req]].occ;
    end
  end

  // Judge the syndrome queues
  acf_accept_count #(
      .QUEUE_W (SYN_QUEUE_W),
      .TARGET_W(SET_BANK_WORD_W)
  ) u_syn_count (
      .lane_accept   (accept_lane),
      .request_valid (flip_applied),
      .request_fresh (syn_fresh),
      .request_queue (syn_queue),
      .request_target(syn_word),
      .request_free  (syn_free),
      .request_ok    (syn_ok),
      .request_rank  (syn_rank)
  );

  // Judge the flip-map queues
  acf_accept_count #(
      .QUEUE_W (FM_KEY_W),
      .TARGET_W(FM_ADDR_W)
  ) u_fm_count (
      .lane_accept   (accept_lane),
      .request_valid (fm_valid),
      .request_fresh (fm_fresh),
      .request_queue (fm_queue),
      .request_target(fm_address),
      .request_free  (fm_free),
      .request_ok    (fm_ok),
      .request_rank  (fm_rank)
  );

  // Accept a lane when every queue it adds to has room
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      accept_lane[lane] = accept_valid;
      for (int flip = 0; flip < MAX_FLIPS; flip++) begin
        if (!syn_ok[lane*MAX_FLIPS+flip] || !fm_ok[lane*MAX_FLIPS+flip]) accept_lane[lane] = 1'b0;
      end
      accept_deferred[lane] = lane_found[lane] && !accept_lane[lane];
    end
  end

  // Hand the accepted requests to the queues
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int flip = 0; flip < MAX_FLIPS; flip++) begin
        int req;
        req = lane * MAX_FLIPS + flip;
        accept_syn_push[req].valid = flip_applied[req] && accept_lane[lane];
        accept_syn_push[req].forward = syn_queue[req][SYN_QUEUE_W-1];
        accept_syn_push[req].bank = syn_queue[req][SET_BANK_IDX_W-1:0];
        accept_syn_push[req].word = syn_word[req];
        accept_syn_push[req].fresh = syn_fresh[req];
        accept_syn_push[req].rank = syn_rank[req];

        upd_window_fm_push[lane][flip].valid = flip_applied[req] && accept_lane[lane];
        upd_window_fm_push[lane][flip].row = fm_row[req];
        upd_window_fm_push[lane][flip].col = fm_col_index[req];
        upd_window_fm_push[lane][flip].addr = fm_address[req];
        upd_window_fm_push[lane][flip].bit_index = fm_bit[req];
        upd_window_fm_push[lane][flip].merge = !fm_fresh[req];
        upd_window_fm_push[lane][flip].entry = fm_fresh[req] ? fm_rank[req] : fm_held_entry[req];
      end
    end
  end

endmodule
