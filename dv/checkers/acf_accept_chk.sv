// Acceptance checker

module acf_accept_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   lane_group_valid,
    input dec_result_t     [     LANES-1:0]                       lane_out_result,
    input logic            [ISSUE_IDX_W-1:0]                      lane_group_issue,
    input flip_kind_e                                             slot_column_kind,
    input logic            [  SET_SEL_W-1:0]                      slot_decoded,
    input logic            [  SET_SEL_W-1:0]                      slot_backward,
    input syn_t            [     LANES-1:0]                       cross_backward,
    input syn_t            [     LANES-1:0]                       cross_forward,
    input logic                                                   accept_valid,
    input logic            [      REQS-1:0]                       accept_flip,
    input logic            [     LANES-1:0]                       accept_deferred,
    input logic            [      REQS-1:0]                       accept_stored,
    input syn_port_t       [SYN_QUEUES-1:0][  SYN_NEW_MAX-1:0]    accept_syn_port,
    input fm_port_t        [  FM_BANKS-1:0][   FM_NEW_MAX-1:0]    upd_window_fm_port,
    input logic            [SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0]    syn_queue_occ,
    input fm_queue_state_t [  FM_BANKS-1:0]                       window_upd_fm_state
);

  localparam int unsigned PAIRS_PER_ROW = WORDS_PER_FRAME / FM_ROWS;
  localparam int unsigned BANK_W = $clog2(FM_BANKS);
  localparam int unsigned COUNT_W = $clog2(REQS + 1) + 1;
  localparam logic [CW_IDX_W-1:0] SET_BANK_COUNT = CW_IDX_W'(SET_BANKS);
  localparam logic [WORD_IDX_W:0] COL_COUNT = (WORD_IDX_W + 1)'(FM_COLS);
  localparam logic [WORD_IDX_W:0] ROW_COUNT = (WORD_IDX_W + 1)'(FM_ROWS);
  localparam logic [CW_POS_W:0] SEG_BITS = (CW_POS_W + 1)'(FM_SEG_W);
  localparam logic [CW_POS_W:0] ROW_BITS = (CW_POS_W + 1)'(ROW_W);

  typedef struct packed {
    dec_result_t [LANES-1:0]       result;
    logic [ISSUE_IDX_W-1:0]        issue;
    flip_kind_e                    kind;
    logic [SET_SEL_W-1:0]          decoded;
    logic [SET_SEL_W-1:0]          backward;
    syn_t [LANES-1:0]              cross_backward;
    syn_t [LANES-1:0]              cross_forward;
  } group_in_t;

  group_in_t group_in;
  group_in_t held_q1;

  typedef struct packed {
    logic                       eligible;
    logic                       backward;
    logic                       lead;
    logic [CW_POS_W-1:0]        position;
    logic [SYN_QUEUE_W-1:0]     syn_queue;
    logic [SET_BANK_WORD_W-1:0] syn_word;
    syn_t                       syn_value;
    logic [FM_ROW_W-1:0]        fm_row;
    logic [FM_COL_W-1:0]        fm_column;
    logic [BANK_W-1:0]          fm_bank;
    logic [FM_ADDR_W-1:0]       fm_address;
    logic [FM_SEG_BIT_W-1:0]    fm_position;
  } placed_t;

  placed_t [REQS-1:0] placed_q1;
  placed_t [REQS-1:0] placed_q2;

  logic [REQS-1:0] eligible;
  logic [REQS-1:0] backward;
  logic [REQS-1:0] lead;
  logic [REQS-1:0][CW_POS_W-1:0] position;
  logic [REQS-1:0][SYN_QUEUE_W-1:0] syn_queue;
  logic [REQS-1:0][SET_BANK_WORD_W-1:0] syn_word;
  syn_t [REQS-1:0] syn_value;
  logic [REQS-1:0][BANK_W-1:0] fm_bank;
  logic [REQS-1:0][FM_ADDR_W-1:0] fm_address;
  logic [REQS-1:0][FM_SEG_BIT_W-1:0] fm_position;

  logic inputs_ok;
  logic states_ok;
  logic eligible_ok;
  logic syn_once_ok;
  logic syn_only_ok;
  logic fm_once_ok;
  logic fm_only_ok;
  logic room_ok;
  logic deferred_ok;

  // Hold the group's inputs for the stage ahead of its acceptance cycle
  assign group_in = '{
      result: lane_out_result,
      issue: lane_group_issue,
      kind: slot_column_kind,
      decoded: slot_decoded,
      backward: slot_backward,
      cross_backward: cross_backward,
      cross_forward: cross_forward
  };

  always_ff @(posedge clk) held_q1 <= group_in;

  // Check the decoder results and slots that a group may carry
  always_comb begin
    inputs_ok = group_in.issue < ISSUE_IDX_W'(ISSUE_CYCLES)
        && group_in.decoded < SET_SEL_W'(BLOCK_SLOTS) && group_in.backward < SET_SEL_W'(BLOCK_SLOTS);
    if ((group_in.kind == FLIP_APPLY || group_in.kind == FLIP_CLOSE)
        && group_in.decoded == group_in.backward) begin
      inputs_ok = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < MAX_FLIPS; slot++) begin
        if (!group_in.result[lane].fail && slot < int'(group_in.result[lane].count)) begin
          if (group_in.result[lane].pos[slot] >= CW_POS_W'(CW_LEN)) inputs_ok = 1'b0;
          for (int other = 0; other < slot; other++) begin
            if (group_in.result[lane].pos[other] == group_in.result[lane].pos[slot]) begin
              inputs_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // Check the queue states the acceptance compares with
  always_comb begin
    states_ok = 1'b1;
    for (int queue = 0; queue < SYN_QUEUES; queue++) begin
      if (syn_queue_occ[queue] > SYN_Q_COUNT_W'(SYN_Q_DEPTH)) states_ok = 1'b0;
    end
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      if (window_upd_fm_state[bank].occ > FM_Q_COUNT_W'(FM_Q_DEPTH)
          || (window_upd_fm_state[bank].pop && window_upd_fm_state[bank].occ == '0)) begin
        states_ok = 1'b0;
      end
    end
  end

  // Place every flip from its position, lane and issue cycle, one stage ahead of its acceptance
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < MAX_FLIPS; slot++) begin
        int unsigned index;
        logic [CW_POS_W-1:0] pos;
        logic [CW_IDX_W-1:0] codeword;
        logic [WORD_IDX_W:0] pair;
        logic [CW_POS_W:0] bit_in_pair;
        logic [SET_SEL_W-1:0] block_slot;
        logic [WORD_IDX_W:0] column;

        index = lane * MAX_FLIPS + slot;
        pos = held_q1.result[lane].pos[slot];
        placed_q1[index].position = pos;
        placed_q1[index].backward = pos < CW_POS_W'(ROW_W);
        placed_q1[index].eligible = !held_q1.result[lane].fail && slot < int'(held_q1.result[lane].count)
            && (!placed_q1[index].backward || held_q1.kind == FLIP_APPLY || held_q1.kind == FLIP_CLOSE);

        codeword = placed_q1[index].backward ? CW_IDX_W'(pos) : CW_IDX_W'(pos - CW_POS_W'(ROW_W));
        placed_q1[index].syn_queue = SYN_QUEUE_W'(codeword % SET_BANK_COUNT)
            + (placed_q1[index].backward ? '0 : SYN_QUEUE_W'(SET_BANKS));
        placed_q1[index].syn_word = SET_BANK_WORD_W'(codeword / SET_BANK_COUNT);

        // A backward flip lands in its own row pair at the lane's column
        if (placed_q1[index].backward) begin
          pair = (WORD_IDX_W + 1)'(pos >> 1);
          bit_in_pair = (pos[0] ? ROW_BITS : '0)
              + (CW_POS_W + 1)'(held_q1.issue) * (CW_POS_W + 1)'(LANES) + (CW_POS_W + 1)'(lane);
          block_slot = held_q1.backward;
        end else begin
          pair = (WORD_IDX_W + 1)'(held_q1.issue) * (WORD_IDX_W + 1)'(LANE_PAIRS)
              + (WORD_IDX_W + 1)'(lane / 2);
          bit_in_pair = (lane % 2 == 1 ? ROW_BITS : '0) + (CW_POS_W + 1)'(codeword);
          block_slot = held_q1.decoded;
        end
        column = ((WORD_IDX_W + 1)'(bit_in_pair / SEG_BITS) + pair) % COL_COUNT;
        placed_q1[index].fm_row = FM_ROW_W'(pair % ROW_COUNT);
        placed_q1[index].fm_column = FM_COL_W'(column);
        placed_q1[index].fm_bank = BANK_W'(pair % ROW_COUNT * COL_COUNT + column);
        placed_q1[index].fm_address = FM_ADDR_W'(block_slot) * FM_ADDR_W'(PAIRS_PER_ROW)
            + FM_ADDR_W'(pair / ROW_COUNT);
        placed_q1[index].fm_position = FM_SEG_BIT_W'(bit_in_pair % SEG_BITS);
      end
    end

    // Group the eligible flips of one position, the lowest lane leads
    for (int index = 0; index < REQS; index++) begin
      placed_q1[index].lead = placed_q1[index].eligible;
      placed_q1[index].syn_value = '0;
      for (int other = 0; other < REQS; other++) begin
        if (placed_q1[other].eligible && placed_q1[other].position == placed_q1[index].position
            && (other / MAX_FLIPS != index / MAX_FLIPS || other == index)) begin
          placed_q1[index].syn_value = placed_q1[index].syn_value ^ (placed_q1[index].backward
              ? held_q1.cross_backward[other/MAX_FLIPS] : held_q1.cross_forward[other/MAX_FLIPS]);
          if (other / MAX_FLIPS < index / MAX_FLIPS) placed_q1[index].lead = 1'b0;
        end
      end
    end
  end

  // Carry the placement to the acceptance cycle
  always_ff @(posedge clk) placed_q2 <= placed_q1;

  always_comb begin
    for (int index = 0; index < REQS; index++) begin
      eligible[index]    = placed_q2[index].eligible;
      backward[index]    = placed_q2[index].backward;
      lead[index]        = placed_q2[index].lead;
      position[index]    = placed_q2[index].position;
      syn_queue[index]   = placed_q2[index].syn_queue;
      syn_word[index]    = placed_q2[index].syn_word;
      syn_value[index]   = placed_q2[index].syn_value;
      fm_bank[index]     = placed_q2[index].fm_bank;
      fm_address[index]  = placed_q2[index].fm_address;
      fm_position[index] = placed_q2[index].fm_position;
    end
  end

  // Accept only eligible flips of a valid group
  always_comb begin
    eligible_ok = 1'b1;
    for (int index = 0; index < REQS; index++) begin
      if (accept_flip[index] && !(accept_valid && eligible[index])) eligible_ok = 1'b0;
    end
  end

  // Every accepted flip has exactly one entry in its syndrome queue, a deferred one none
  always_comb begin
    syn_once_ok = 1'b1;
    for (int index = 0; index < REQS; index++) begin
      logic [COUNT_W-1:0] found;
      syn_t delta;
      found = '0;
      delta = '0;
      for (int port = 0; port < SYN_NEW_MAX; port++) begin
        if (accept_syn_port[syn_queue[index]][port].valid
            && accept_syn_port[syn_queue[index]][port].word == syn_word[index]) begin
          found = found + 1'b1;
          delta = accept_syn_port[syn_queue[index]][port].delta;
        end
      end
      if (accept_valid && eligible[index]) begin
        if (accept_flip[index] && (found != COUNT_W'(1) || delta != syn_value[index])) begin
          syn_once_ok = 1'b0;
        end
        if (!accept_flip[index] && found != '0) syn_once_ok = 1'b0;
      end
    end
  end

  // Every syndrome queue entry belongs to one accepted group
  always_comb begin
    syn_only_ok = 1'b1;
    for (int queue = 0; queue < SYN_QUEUES; queue++) begin
      logic [COUNT_W-1:0] entries;
      logic [COUNT_W-1:0] groups;
      entries = '0;
      groups = '0;
      for (int port = 0; port < SYN_NEW_MAX; port++) begin
        entries = entries + COUNT_W'(accept_syn_port[queue][port].valid);
      end
      for (int index = 0; index < REQS; index++) begin
        if (accept_flip[index] && lead[index] && syn_queue[index] == SYN_QUEUE_W'(queue)) begin
          groups = groups + 1'b1;
        end
      end
      if (entries != groups) syn_only_ok = 1'b0;
    end
  end

  // Every accepted flip sets exactly one mask bit of its flip-map queue, a deferred one none
  always_comb begin
    fm_once_ok = 1'b1;
    for (int index = 0; index < REQS; index++) begin
      logic [COUNT_W-1:0] found;
      found = '0;
      for (int port = 0; port < FM_NEW_MAX; port++) begin
        if (upd_window_fm_port[fm_bank[index]][port].valid
            && upd_window_fm_port[fm_bank[index]][port].addr == fm_address[index]
            && upd_window_fm_port[fm_bank[index]][port].mask[fm_position[index]]) begin
          found = found + 1'b1;
        end
      end
      if (accept_valid && eligible[index]) begin
        if (accept_flip[index] && found != COUNT_W'(1)) fm_once_ok = 1'b0;
        if (!accept_flip[index] && found != '0) fm_once_ok = 1'b0;
      end
    end
  end

  // Every mask bit offered to a flip-map queue belongs to an accepted flip
  always_comb begin
    fm_only_ok = 1'b1;
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      for (int port = 0; port < FM_NEW_MAX; port++) begin
        logic [FM_SEG_W-1:0] covered;
        covered = '0;
        for (int index = 0; index < REQS; index++) begin
          if (accept_flip[index] && fm_bank[index] == BANK_W'(bank)
              && fm_address[index] == upd_window_fm_port[bank][port].addr) begin
            covered[fm_position[index]] = 1'b1;
          end
        end
        if (upd_window_fm_port[bank][port].valid && (upd_window_fm_port[bank][port].mask == '0
            || (upd_window_fm_port[bank][port].mask & ~covered) != '0)) begin
          fm_only_ok = 1'b0;
        end
      end
    end
  end

  // Offer no queue more entries than it has room for once its head has left
  always_comb begin
    room_ok = 1'b1;
    for (int queue = 0; queue < SYN_QUEUES; queue++) begin
      logic [COUNT_W-1:0] entries;
      entries = COUNT_W'(syn_queue_occ[queue]) - COUNT_W'(syn_queue_occ[queue] != '0);
      for (int port = 0; port < SYN_NEW_MAX; port++) begin
        entries = entries + COUNT_W'(accept_syn_port[queue][port].valid);
      end
      if (entries > COUNT_W'(SYN_Q_DEPTH)) room_ok = 1'b0;
    end
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      logic [COUNT_W-1:0] entries;
      entries = COUNT_W'(window_upd_fm_state[bank].occ) - COUNT_W'(window_upd_fm_state[bank].pop);
      for (int port = 0; port < FM_NEW_MAX; port++) begin
        entries = entries
            + COUNT_W'(upd_window_fm_port[bank][port].valid && !upd_window_fm_port[bank][port].merge);
      end
      if (entries > COUNT_W'(FM_Q_DEPTH)) room_ok = 1'b0;
    end
  end

  // Flag the lanes that have a deferred flip, which is neither accepted nor stored
  always_comb begin
    deferred_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      logic deferred;
      deferred = 1'b0;
      for (int slot = 0; slot < MAX_FLIPS; slot++) begin
        if (accept_valid && eligible[lane*MAX_FLIPS+slot] && !accept_flip[lane*MAX_FLIPS+slot]
            && !accept_stored[lane*MAX_FLIPS+slot]) begin
          deferred = 1'b1;
        end
      end
      if (accept_deferred[lane] != deferred) deferred_ok = 1'b0;
    end
  end

`ifdef FORMAL
  logic past_reset_q = 1'b0;
  always_ff @(posedge clk) past_reset_q <= 1'b1;
  always_comb if (!past_reset_q) assume (!rst_n);
  always_comb if (lane_group_valid) assume (inputs_ok);
  always_comb assume (states_ok);
  // Prove the flip-map masks in a job of their own, which keeps each solver run small.
  // The stage invariants of the harness are proved without the properties.
`ifdef ACCEPT_STAGE_ONE
`elsif ACCEPT_STAGE_TWO
`elsif ACCEPT_MASKS
  always_comb if (rst_n && past_reset_q) assert (fm_once_ok);
  always_comb if (rst_n && past_reset_q) assert (fm_only_ok);
`else
  always_comb if (rst_n && past_reset_q) assert (eligible_ok);
  always_comb if (rst_n && past_reset_q) assert (syn_once_ok);
  always_comb if (rst_n && past_reset_q) assert (syn_only_ok);
  always_comb if (rst_n && past_reset_q) assert (room_ok);
  always_comb if (rst_n && past_reset_q) assert (deferred_ok);
`endif
`else
  // Lanes give distinct positions within the codeword, and slots are in range
  a_accept_inputs: assert property (@(posedge clk) disable iff (!rst_n)
      lane_group_valid |-> inputs_ok);
  a_accept_states: assert property (@(posedge clk) disable iff (!rst_n) states_ok);
  a_accept_eligible: assert property (@(posedge clk) disable iff (!rst_n) eligible_ok);
  a_accept_syn_once: assert property (@(posedge clk) disable iff (!rst_n) syn_once_ok);
  a_accept_syn_only: assert property (@(posedge clk) disable iff (!rst_n) syn_only_ok);
  a_accept_fm_once: assert property (@(posedge clk) disable iff (!rst_n) fm_once_ok);
  a_accept_fm_only: assert property (@(posedge clk) disable iff (!rst_n) fm_only_ok);
  a_accept_room: assert property (@(posedge clk) disable iff (!rst_n) room_ok);
  a_accept_deferred: assert property (@(posedge clk) disable iff (!rst_n) deferred_ok);
`endif

endmodule
