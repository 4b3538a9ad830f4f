// Acceptance proof harness

module acf_accept_formal
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   sched_core_flush_early,
    input logic                                                   pipe_group_valid,
    input logic            [     LANES-1:0]                       lane_out_valid,
    input dec_result_t     [     LANES-1:0]                       lane_out_result,
    input logic            [ISSUE_IDX_W-1:0]                      lane_group_issue,
    input flip_kind_e                                             slot_column_kind,
    input logic            [  SET_SEL_W-1:0]                      slot_decoded,
    input logic            [  SET_SEL_W-1:0]                      slot_backward,
    input syn_t            [     LANES-1:0]                       cross_backward,
    input syn_t            [     LANES-1:0]                       cross_forward,
    input logic            [SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0]    syn_queue_occ,
    input fm_queue_state_t [  FM_BANKS-1:0]                       window_upd_fm_state,
    input logic            [CS_COUNT_W-1:0]                       window_upd_cs_free
);

  logic [1:0][ISSUE_IDX_W-1:0]                 issue_q;
  logic                                        rank_accept_valid_q2;
  logic                                        accept_valid;
  logic [REQS-1:0]                             accept_flip;
  logic [LANES-1:0]                            accept_deferred;
  logic [$clog2(LANES+1)-1:0]                  accept_deferred_count;
  own_write_t [LANES-1:0]                      accept_own;
  syn_port_t [SYN_QUEUES-1:0][SYN_NEW_MAX-1:0] accept_syn_port;
  fm_port_t [FM_BANKS-1:0][FM_NEW_MAX-1:0]     upd_window_fm_port;
  logic [REQS-1:0]                             accept_stored;
  cs_port_t [CS_DEPTH-1:0]                     upd_window_cs_port;

  // Follow the issue index to the acceptance cycle, as the update path does
  always_ff @(posedge clk) begin
    issue_q[0] <= lane_group_issue;
    issue_q[1] <= issue_q[0];
  end

  acf_accept_pipe u_accept_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_core_flush_early(sched_core_flush_early),
      .pipe_group_valid      (pipe_group_valid),
      .lane_out_valid        (lane_out_valid),
      .lane_out_result       (lane_out_result),
      .lane_group_issue      (lane_group_issue),
      .accept_chunk          (issue_q[1][FM_CHUNK_W-1:0]),
      .slot_column_kind      (slot_column_kind),
      .slot_decoded          (slot_decoded),
      .slot_backward         (slot_backward),
      .cross_backward        (cross_backward),
      .cross_forward         (cross_forward),
      .syn_queue_occ         (syn_queue_occ),
      .window_upd_fm_state   (window_upd_fm_state),
      .window_upd_cs_free    (window_upd_cs_free),
      .rank_accept_valid_q2  (rank_accept_valid_q2),
      .accept_valid          (accept_valid),
      .accept_flip           (accept_flip),
      .accept_deferred       (accept_deferred),
      .accept_deferred_count (accept_deferred_count),
      .accept_own            (accept_own),
      .accept_syn_port       (accept_syn_port),
      .upd_window_fm_port    (upd_window_fm_port),
      .accept_stored         (accept_stored),
      .upd_window_cs_port    (upd_window_cs_port)
  );

  // Stage invariants
  //
  // These relate the registers of the two request stages to the checker's
  // placement of the same group. acf_accept_stage_one and acf_accept_stage_two
  // prove them, and the jobs of the acceptance properties assume them.
  localparam int unsigned RANK_LIMIT = 2;
  localparam int unsigned BANK_W = $clog2(FM_BANKS);

  logic                                      past_reset_q = 1'b0;
  logic [1:0]                                closing_q;
  logic [REQS-1:0][FLIP_IDX_W-1:0]           lead_q1;
  logic [REQS-1:0][FLIP_IDX_W-1:0]           lead_q2;
  logic [REQS-1:0][RANK_W-1:0]               syn_rank_q2;
  logic [REQS-1:0][RANK_W-1:0]               fm_rank_q2;
  logic [FM_BANKS-1:0][RANK_W-1:0]           word_rank_q2;
  logic [FM_BANKS-1:0][FM_NEW_MAX-1:0]       word_port_q2;
  logic [SYN_QUEUES-1:0][SYN_NEW_MAX-1:0]    syn_port_q2;
  logic [FM_BANKS-1:0][FM_NEW_MAX-1:0]       group_port_q2;
  logic [REQS-1:0][LANES-1:0]                group_lanes_q2;
  logic                                      placed_ok_q1;
  logic                                      placed_ok_q2;
  logic                                      stage_one_ok;
  logic                                      stage_two_ok;
  logic                                      stage_two_syn_ok;
  logic                                      stage_two_fm_ok;

  always_ff @(posedge clk) past_reset_q <= 1'b1;

  always_ff @(posedge clk) begin
    closing_q[0] <= slot_column_kind == FLIP_CLOSE;
    closing_q[1] <= closing_q[0];
  end

  // Saturate a count of groups ahead as the ranks do
  function automatic logic [RANK_W-1:0] saturated(input int unsigned count);
    return (count >= RANK_LIMIT) ? RANK_OVER : RANK_W'(count);
  endfunction

  // Find the lead of every flip, the eligible flip of the lowest lane at its position
  always_comb begin
    for (int index = 0; index < REQS; index++) begin
      lead_q1[index] = FLIP_IDX_W'(index);
      lead_q2[index] = FLIP_IDX_W'(index);
      for (int other = REQS - 1; other >= 0; other--) begin
        if (other / MAX_FLIPS < index / MAX_FLIPS && checker_inst.placed_q1[other].eligible
            && checker_inst.placed_q1[other].position == checker_inst.placed_q1[index].position) begin
          lead_q1[index] = FLIP_IDX_W'(other);
        end
        if (other / MAX_FLIPS < index / MAX_FLIPS && checker_inst.placed_q2[other].eligible
            && checker_inst.placed_q2[other].position == checker_inst.placed_q2[index].position) begin
          lead_q2[index] = FLIP_IDX_W'(other);
        end
      end
    end
  end

  // Count the groups ahead of every lead, in its syndrome queue and in its flip-map queue
  always_comb begin
    for (int index = 0; index < REQS; index++) begin
      int unsigned syn_count;
      int unsigned fm_count;
      int unsigned lead;
      lead = int'(lead_q2[index]);
      syn_count = 0;
      fm_count = 0;
      for (int other = 0; other < REQS; other++) begin
        logic ahead;
        ahead = (other / MAX_FLIPS < lead / MAX_FLIPS) || (other / MAX_FLIPS == lead / MAX_FLIPS
            && checker_inst.placed_q2[other].position < checker_inst.placed_q2[lead].position);
        if (other != lead && ahead && checker_inst.placed_q2[other].lead) begin
          if (checker_inst.placed_q2[other].syn_queue == checker_inst.placed_q2[lead].syn_queue) begin
            syn_count++;
          end
          if (checker_inst.placed_q2[other].backward
              && checker_inst.placed_q2[other].fm_bank == checker_inst.placed_q2[lead].fm_bank) begin
            fm_count++;
          end
        end
      end
      syn_rank_q2[index] = saturated(syn_count);
      fm_rank_q2[index] = saturated(fm_count);
      group_lanes_q2[index] = '0;
      for (int other = 0; other < REQS; other++) begin
        if (checker_inst.placed_q2[other].eligible && checker_inst.placed_q2[other].backward
            && int'(lead_q2[other]) == index) begin
          group_lanes_q2[index][other/MAX_FLIPS] = 1'b1;
        end
      end
    end
  end

  // Rank the forward word of every bank behind all backward groups of the bank
  always_comb begin
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      int unsigned count;
      logic any;
      count = 0;
      any = 1'b0;
      for (int index = 0; index < REQS; index++) begin
        if (checker_inst.placed_q2[index].fm_bank == BANK_W'(bank)) begin
          if (checker_inst.placed_q2[index].lead && checker_inst.placed_q2[index].backward) count++;
          if (checker_inst.placed_q2[index].eligible && !checker_inst.placed_q2[index].backward) any = 1'b1;
        end
      end
      word_rank_q2[bank] = saturated(count);
      for (int port = 0; port < FM_NEW_MAX; port++) begin
        word_port_q2[bank][port] = any && word_rank_q2[bank] == RANK_W'(port);
      end
    end
  end

  // Mark the ports that a group of the checker's placement takes
  always_comb begin
    syn_port_q2 = '0;
    group_port_q2 = '0;
    for (int index = 0; index < REQS; index++) begin
      if (checker_inst.placed_q2[index].lead) begin
        for (int port = 0; port < SYN_NEW_MAX; port++) begin
          if (syn_rank_q2[index] == RANK_W'(port)) begin
            syn_port_q2[checker_inst.placed_q2[index].syn_queue][port] = 1'b1;
          end
        end
        for (int port = 0; port < FM_NEW_MAX; port++) begin
          if (checker_inst.placed_q2[index].backward && fm_rank_q2[index] == RANK_W'(port)) begin
            group_port_q2[checker_inst.placed_q2[index].fm_bank][port] = 1'b1;
          end
        end
      end
    end
  end

  // Keep the facts about the inputs that the acceptance relies on, for the induction
  always_comb begin
    placed_ok_q1 = 1'b1;
    placed_ok_q2 = 1'b1;
    for (int index = 0; index < REQS; index++) begin
      if (checker_inst.placed_q1[index].eligible
          && checker_inst.placed_q1[index].position >= CW_POS_W'(CW_LEN)) begin
        placed_ok_q1 = 1'b0;
      end
      if (checker_inst.placed_q2[index].eligible
          && checker_inst.placed_q2[index].position >= CW_POS_W'(CW_LEN)) begin
        placed_ok_q2 = 1'b0;
      end
      for (int other = 0; other < REQS; other++) begin
        if (other != index && checker_inst.placed_q1[index].eligible
            && checker_inst.placed_q1[other].eligible
            && ((other / MAX_FLIPS == index / MAX_FLIPS
            && checker_inst.placed_q1[other].position == checker_inst.placed_q1[index].position)
            || (checker_inst.placed_q1[index].backward && !checker_inst.placed_q1[other].backward
            && checker_inst.placed_q1[other].fm_address == checker_inst.placed_q1[index].fm_address))) begin
          placed_ok_q1 = 1'b0;
        end
        if (other != index && checker_inst.placed_q2[index].eligible
            && checker_inst.placed_q2[other].eligible
            && ((other / MAX_FLIPS == index / MAX_FLIPS
            && checker_inst.placed_q2[other].position == checker_inst.placed_q2[index].position)
            || (checker_inst.placed_q2[index].backward && !checker_inst.placed_q2[other].backward
            && checker_inst.placed_q2[other].fm_address == checker_inst.placed_q2[index].fm_address))) begin
          placed_ok_q2 = 1'b0;
        end
      end
    end
  end

  // Compare the first request stage with the placement of its group
  always_comb begin
    stage_one_ok = issue_q[0] == checker_inst.held_q1.issue
        && closing_q[0] == (checker_inst.held_q1.kind == FLIP_CLOSE);
    if (u_accept_pipe.group_rank_valid_q1) begin
      if (!placed_ok_q1) stage_one_ok = 1'b0;
      if (u_accept_pipe.group_rank_parity_q1 != checker_inst.held_q1.issue[0]) stage_one_ok = 1'b0;
      if (u_accept_pipe.group_rank_closing_q1 != (checker_inst.held_q1.kind == FLIP_CLOSE)) stage_one_ok = 1'b0;
      for (int index = 0; index < REQS; index++) begin
        flip_group_t flip;
        flip = u_accept_pipe.group_rank_flip_q1[index];
        if (flip.eligible != checker_inst.placed_q1[index].eligible
            || flip.leader != checker_inst.placed_q1[index].lead) begin
          stage_one_ok = 1'b0;
        end
        if (checker_inst.placed_q1[index].eligible) begin
          if (flip.backward != checker_inst.placed_q1[index].backward
              || flip.lead != lead_q1[index]
              || flip.syn_queue != checker_inst.placed_q1[index].syn_queue
              || flip.syn_word != checker_inst.placed_q1[index].syn_word
              || flip.value != checker_inst.placed_q1[index].syn_value
              || flip.fm_row != checker_inst.placed_q1[index].fm_row
              || flip.fm_col != checker_inst.placed_q1[index].fm_column
              || flip.fm_addr != checker_inst.placed_q1[index].fm_address
              || flip.odd_row != checker_inst.placed_q1[index].position[0]) begin
            stage_one_ok = 1'b0;
          end
          if (!checker_inst.placed_q1[index].backward
              && (flip.fm_bit != checker_inst.placed_q1[index].fm_position
              || u_accept_pipe.group_rank_forward_addr_q1 != checker_inst.placed_q1[index].fm_address)) begin
            stage_one_ok = 1'b0;
          end
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        for (int first = 0; first < MAX_FLIPS; first++) begin
          for (int second = 0; second < MAX_FLIPS; second++) begin
            if (checker_inst.placed_q1[lane*MAX_FLIPS+first].eligible
                && checker_inst.placed_q1[lane*MAX_FLIPS+second].eligible
                && u_accept_pipe.group_rank_order_q1[lane][first][second]
                != (checker_inst.placed_q1[lane*MAX_FLIPS+first].position
                < checker_inst.placed_q1[lane*MAX_FLIPS+second].position)) begin
              stage_one_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // Compare the flips of the second request stage with the checker's placement
  always_comb begin
    stage_two_ok = 1'b1;
    if (u_accept_pipe.rank_accept_valid_q2) begin
      if (!placed_ok_q2) stage_two_ok = 1'b0;
      for (int index = 0; index < REQS; index++) begin
        flip_rank_t flip;
        flip = u_accept_pipe.rank_accept_flip_q2[index];
        if (flip.eligible != checker_inst.placed_q2[index].eligible) stage_two_ok = 1'b0;
        if (checker_inst.placed_q2[index].eligible) begin
          if (flip.forward == checker_inst.placed_q2[index].backward
              || flip.lead != lead_q2[index]
              || flip.syn_queue != checker_inst.placed_q2[index].syn_queue
              || flip.syn_rank != syn_rank_q2[index]
              || flip.fm_queue != FM_Q_SEL_W'(checker_inst.placed_q2[index].fm_bank)) begin
            stage_two_ok = 1'b0;
          end
          if (checker_inst.placed_q2[index].backward) begin
            if (flip.fm_rank != fm_rank_q2[index]) stage_two_ok = 1'b0;
            if (checker_inst.placed_q2[index].fm_position != FM_SEG_BIT_W'(
                (checker_inst.placed_q2[index].position[0] ? ROW_W : 0)
                + int'(issue_q[1]) * LANES + index / MAX_FLIPS)) begin
              stage_two_ok = 1'b0;
            end
          end else if (flip.fm_rank != word_rank_q2[checker_inst.placed_q2[index].fm_bank]
              || flip.fm_col != checker_inst.placed_q2[index].fm_column
              || flip.fm_bit != checker_inst.placed_q2[index].fm_position) begin
            stage_two_ok = 1'b0;
          end
        end
      end

    end
  end

  // Compare the syndrome queue ports with the ranks of the checker's placement
  always_comb begin
    stage_two_syn_ok = 1'b1;
    if (u_accept_pipe.rank_accept_valid_q2) begin
      for (int queue = 0; queue < SYN_QUEUES; queue++) begin
        for (int port = 0; port < SYN_NEW_MAX; port++) begin
          if (u_accept_pipe.rank_accept_syn_q2[queue][port].valid != syn_port_q2[queue][port]) stage_two_syn_ok = 1'b0;
        end
      end
      for (int index = 0; index < REQS; index++) begin
        for (int port = 0; port < SYN_NEW_MAX; port++) begin
          if (checker_inst.placed_q2[index].lead && syn_rank_q2[index] == RANK_W'(port)) begin
            if (u_accept_pipe.rank_accept_syn_q2[checker_inst.placed_q2[index].syn_queue][port].lead
                != FLIP_IDX_W'(index)
                || u_accept_pipe.rank_accept_syn_q2[checker_inst.placed_q2[index].syn_queue][port].word
                != checker_inst.placed_q2[index].syn_word
                || u_accept_pipe.rank_accept_value_q2[checker_inst.placed_q2[index].syn_queue][port]
                != checker_inst.placed_q2[index].syn_value) begin
              stage_two_syn_ok = 1'b0;
            end
          end
        end
      end

    end
  end

  // Compare the flip-map queue ports with the ranks of the checker's placement
  always_comb begin
    stage_two_fm_ok = 1'b1;
    if (u_accept_pipe.rank_accept_valid_q2) begin
      for (int bank = 0; bank < FM_BANKS; bank++) begin
        for (int port = 0; port < FM_NEW_MAX; port++) begin
          fm_group_t group;
          group = u_accept_pipe.rank_accept_fm_q2[bank][port];
          if (group.valid != (group_port_q2[bank][port] || word_port_q2[bank][port])
              || group.forward != word_port_q2[bank][port]
              || group.keep != (word_port_q2[bank][port] && closing_q[1])) begin
            stage_two_fm_ok = 1'b0;
          end
        end
      end
      for (int index = 0; index < REQS; index++) begin
        for (int port = 0; port < FM_NEW_MAX; port++) begin
          fm_group_t group;
          group = u_accept_pipe.rank_accept_fm_q2[checker_inst.placed_q2[index].fm_bank][port];
          if (checker_inst.placed_q2[index].lead && checker_inst.placed_q2[index].backward
              && fm_rank_q2[index] == RANK_W'(port)
              && (group.lead != FLIP_IDX_W'(index)
              || group.addr != checker_inst.placed_q2[index].fm_address
              || group.odd_row != checker_inst.placed_q2[index].position[0]
              || group.lanes != group_lanes_q2[index])) begin
            stage_two_fm_ok = 1'b0;
          end
          if (checker_inst.placed_q2[index].eligible && !checker_inst.placed_q2[index].backward
              && word_rank_q2[checker_inst.placed_q2[index].fm_bank] == RANK_W'(port)
              && group.addr != checker_inst.placed_q2[index].fm_address) begin
            stage_two_fm_ok = 1'b0;
          end
        end
      end
    end
  end

`ifdef ACCEPT_STAGE_ONE
  always_comb if (rst_n && past_reset_q) assert (stage_one_ok);
`elsif ACCEPT_STAGE_TWO
  always_comb if (rst_n && past_reset_q) assume (stage_one_ok);
  always_comb if (rst_n && past_reset_q) assert (stage_two_ok);
  always_comb if (rst_n && past_reset_q) assert (stage_two_syn_ok);
  always_comb if (rst_n && past_reset_q) assert (stage_two_fm_ok);
`else
  always_comb if (rst_n && past_reset_q) assume (stage_two_ok);
  always_comb if (rst_n && past_reset_q) assume (stage_two_syn_ok);
  always_comb if (rst_n && past_reset_q) assume (stage_two_fm_ok);
`endif

  acf_accept_chk checker_inst (
      .clk               (clk),
      .rst_n             (rst_n),
      .lane_group_valid  (u_accept_pipe.u_accept_group.lane_group_valid),
      .lane_out_result   (lane_out_result),
      .lane_group_issue  (lane_group_issue),
      .slot_column_kind  (slot_column_kind),
      .slot_decoded      (slot_decoded),
      .slot_backward     (slot_backward),
      .cross_backward    (cross_backward),
      .cross_forward     (cross_forward),
      .accept_valid      (accept_valid),
      .accept_flip       (accept_flip),
      .accept_deferred   (accept_deferred),
      .accept_stored     (accept_stored),
      .accept_syn_port   (accept_syn_port),
      .upd_window_fm_port(upd_window_fm_port),
      .syn_queue_occ     (syn_queue_occ),
      .window_upd_fm_state(window_upd_fm_state)
  );

endmodule
