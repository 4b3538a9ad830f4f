// Update path checker

module acf_upd_path_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 sched_core_flush,
    input slot_state_t                                          sched_upd_slot,
    input logic                                                 issue_valid,
    input logic            [ ISSUE_IDX_W-1:0]                   issue_index,
    input logic                                                 accept_valid,
    input logic            [ ISSUE_IDX_W-1:0]                   accept_issue,
    input logic            [       LANES-1:0]                   lane_out_valid,
    input logic            [       LANES-1:0][ ISSUE_IDX_W-1:0] lane_out_tag,
    input logic                                                 lane_group_valid,
    input logic            [ ISSUE_IDX_W-1:0]                   lane_group_issue,
    input flip_group_t     [        REQS-1:0]                   group_rank_flip_q1,
    input flip_rank_t      [        REQS-1:0]                   rank_accept_flip_q2,
    input logic            [        REQS-1:0]                   accept_flip,
    input logic            [       LANES-1:0]                   accept_deferred,
    input logic            [        REQS-1:0]                   accept_stored,
    input cs_port_t        [    CS_DEPTH-1:0]                   upd_window_cs_port,
    input logic            [  CS_COUNT_W-1:0]                   window_upd_cs_free,
    input own_write_t      [       LANES-1:0]                   accept_own,
    input syn_port_t       [  SYN_QUEUES-1:0][ SYN_NEW_MAX-1:0] accept_syn_port,
    input fm_port_t        [    FM_BANKS-1:0][  FM_NEW_MAX-1:0] upd_window_fm_port,
    input fm_queue_state_t [    FM_BANKS-1:0]                   window_upd_fm_state,
    input logic            [  SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ,
    input bank_write_t     [             1:0][   SET_BANKS-1:0] queue_commit,
    input logic            [   SET_SEL_W-1:0]                   decoded_q,
    input logic            [   SET_SEL_W-1:0]                   backward_q,
    input logic            [   SET_SEL_W-1:0]                   forward_q,
    input logic            [    SET_MEMS-1:0][   SET_BANKS-1:0] own_hit,
    input logic            [    SET_MEMS-1:0][   SET_BANKS-1:0] forward_hit,
    input logic            [    SET_MEMS-1:0][   SET_BANKS-1:0] backward_hit,
    input bank_write_t     [   SET_BANKS-1:0]                   gen_bank_write,
    input logic            [   SET_BANKS-1:0][   SET_SEL_W-1:0] gen_bank_mem,
    input logic            [   SET_BANKS-1:0][ GEN_COUNT_W-1:0] gen_bank_count,
    input logic            [    SET_MEMS-1:0][   SET_BANKS-1:0] bank_busy,
    input logic            [  DEFERRED_W-1:0]                   core_ctl_deferred
);

  localparam int unsigned COMMIT_FIRST = ACCEPT_DELAY + 1;
  localparam int unsigned COMMIT_LAST = SLOT_CYCLES - 2;
  localparam int unsigned DRAINED_PHASE = SLOT_CYCLES - 1;
  localparam int unsigned LANE_TO_ACCEPT = REQ_STAGES;
  localparam int unsigned OWN_FIRST = ACCEPT_DELAY + 1;
  localparam int unsigned OWN_LAST = ISSUE_CYCLES + ACCEPT_DELAY;

  // Number flips and flip-map banks as the architecture does, apart from the
  // update-path package, so that a fault in its numbering is not shared
  localparam int unsigned FLIPS_PER_LANE = 3;
  localparam int unsigned BANK_ROWS = 16;
  localparam int unsigned BANK_COLUMNS = 5;

  if (REQS != LANES * FLIPS_PER_LANE) $error("checker expects %0d flips a lane", FLIPS_PER_LANE);
  if (FM_BANKS != BANK_ROWS * BANK_COLUMNS) $error("checker expects 16 x 5 flip-map banks");

  function automatic int unsigned lane_of_flip(input int unsigned flip);
    return flip / FLIPS_PER_LANE;
  endfunction

  function automatic int unsigned bank_number(input int unsigned row, input int unsigned column);
    return row * BANK_COLUMNS + column;
  endfunction

  flip_group_t [REQS-1:0] flip_u;
  logic [LANE_TO_ACCEPT:1][ISSUE_IDX_W-1:0] lane_issue_q;

  logic [SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_occ_next;
  logic [SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_occ_next_q;
  logic syn_occ_ok;
  logic syn_room_ok;
  logic syn_queues_empty;
  logic commit_any;
  logic fm_occ_ok;
  logic fm_room_ok;
  logic fm_merge_ok;
  logic syn_once_ok;
  logic fm_once_ok;
  logic own_ok;
  logic deferred_ok;
  logic bank_single_writer;
  logic gen_yields;
  logic gen_fill_ok;
  logic lane_tags_match;
  logic commit_phase;

  // Keep the first-stage view of each flip until its acceptance cycle
  always_ff @(posedge clk) begin
    flip_u <= group_rank_flip_q1;
    syn_occ_next_q <= syn_occ_next;
    lane_issue_q[1] <= lane_group_issue;
    for (int stage = 2; stage <= LANE_TO_ACCEPT; stage++) begin
      lane_issue_q[stage] <= lane_issue_q[stage-1];
    end
  end

  // Syndrome queue depth and room for the appends
  always_comb begin
    syn_occ_ok = 1'b1;
    syn_room_ok = 1'b1;
    syn_queues_empty = 1'b1;
    commit_any = 1'b0;
    for (int queue = 0; queue < SYN_QUEUES; queue++) begin
      int appends;
      appends = 0;
      for (int port = 0; port < SYN_NEW_MAX; port++) begin
        appends += int'(accept_syn_port[queue][port].valid);
      end
      syn_occ_next[queue] = syn_queue_occ[queue] - SYN_Q_COUNT_W'(syn_queue_occ[queue] != '0)
          + SYN_Q_COUNT_W'(appends);
      if (syn_queue_occ[queue] > SYN_Q_COUNT_W'(SYN_Q_DEPTH)) syn_occ_ok = 1'b0;
      if (int'(syn_queue_occ[queue]) - int'(syn_queue_occ[queue] != '0) + appends
          > SYN_Q_DEPTH) begin
        syn_room_ok = 1'b0;
      end
      if (syn_queue_occ[queue] != '0) syn_queues_empty = 1'b0;
    end
    for (int direction = 0; direction < 2; direction++) begin
      for (int bank = 0; bank < SET_BANKS; bank++) begin
        if (queue_commit[direction][bank].valid) commit_any = 1'b1;
      end
    end
  end

  assign commit_phase = sched_upd_slot.active
      && sched_upd_slot.phase >= DEC_SLOT_PHASE_W'(COMMIT_FIRST)
      && sched_upd_slot.phase <= DEC_SLOT_PHASE_W'(COMMIT_LAST);

  // Flip-map queue depth, room and tail merges
  always_comb begin
    fm_occ_ok = 1'b1;
    fm_room_ok = 1'b1;
    fm_merge_ok = 1'b1;
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      fm_queue_state_t state;
      int appends;
      int merges;
      state = window_upd_fm_state[bank];
      appends = 0;
      merges = 0;
      if (state.occ > FM_Q_COUNT_W'(FM_Q_DEPTH) || (state.pop && state.occ == '0)) begin
        fm_occ_ok = 1'b0;
      end
      for (int port = 0; port < FM_NEW_MAX; port++) begin
        if (upd_window_fm_port[bank][port].valid) begin
          if (upd_window_fm_port[bank][port].merge) begin
            merges++;
            if (int'(state.occ) - int'(state.pop) < 1
                || upd_window_fm_port[bank][port].addr != state.tail_addr) begin
              fm_merge_ok = 1'b0;
            end
          end else begin
            appends++;
          end
        end
      end
      if (merges > 1) fm_merge_ok = 1'b0;
      if (int'(state.occ) - int'(state.pop) + appends > FM_Q_DEPTH) fm_room_ok = 1'b0;
    end
  end

  // Take the syndrome of a one at every position from the reference model
  acf_model_pkg::syndrome_t position_syndrome[CW_LEN];

  initial acf_model_pkg::position_syndromes(position_syndrome);

  // Every accepted flip reaches its syndrome queue exactly once, one entry per target
  always_comb begin
    syn_once_ok = 1'b1;
    for (int queue = 0; queue < SYN_QUEUES; queue++) begin
      for (int word = 0; word < SET_BANK_WORDS; word++) begin
        int pushed;
        int wanted;
        syn_t delta_pushed;
        syn_t delta_wanted;
        int unsigned codeword;
        pushed = 0;
        wanted = 0;
        delta_pushed = '0;
        delta_wanted = '0;
        for (int port = 0; port < SYN_NEW_MAX; port++) begin
          if (accept_syn_port[queue][port].valid
              && accept_syn_port[queue][port].word == SET_BANK_WORD_W'(word)) begin
            pushed++;
            delta_pushed = delta_pushed ^ accept_syn_port[queue][port].delta;
          end
        end
        for (int index = 0; index < REQS; index++) begin
          if (accept_flip[index] && flip_u[index].syn_queue == SYN_QUEUE_W'(queue)
              && flip_u[index].syn_word == SET_BANK_WORD_W'(word)) begin
            wanted = 1;
            codeword = int'(accept_issue) * LANES + lane_of_flip(index);
            if (flip_u[index].backward) begin
              delta_wanted = delta_wanted ^ position_syndrome[ROW_W+codeword];
            end else begin
              delta_wanted = delta_wanted ^ position_syndrome[codeword];
            end
          end
        end
        if (accept_valid && (pushed != wanted || delta_pushed != delta_wanted)) syn_once_ok = 1'b0;
        if (!accept_valid && pushed != 0) syn_once_ok = 1'b0;
      end
    end
  end

  // Every accepted flip reaches its flip-map queue exactly once
  always_comb begin
    fm_once_ok = 1'b1;
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      int bits_pushed;
      int bits_wanted;
      bits_pushed = 0;
      bits_wanted = 0;
      for (int port = 0; port < FM_NEW_MAX; port++) begin
        if (upd_window_fm_port[bank][port].valid) begin
          bits_pushed += $countones(upd_window_fm_port[bank][port].mask);
        end
      end
      for (int index = 0; index < REQS; index++) begin
        int position;
        int found;
        position = 0;
        found = 0;
        if (accept_flip[index] && (int'(flip_u[index].fm_row) >= BANK_ROWS
            || int'(flip_u[index].fm_col) >= BANK_COLUMNS)) begin
          fm_once_ok = 1'b0;
        end
        if (accept_flip[index]
            && bank_number(flip_u[index].fm_row, flip_u[index].fm_col) == bank) begin
          if (flip_u[index].backward) begin
            position = (int'(accept_issue) + (flip_u[index].odd_row ? FM_CHUNKS / 2 : 0))
                % FM_CHUNKS * LANES + int'(lane_of_flip(index));
          end else begin
            position = int'(flip_u[index].fm_bit);
          end
          for (int port = 0; port < FM_NEW_MAX; port++) begin
            if (upd_window_fm_port[bank][port].valid
                && upd_window_fm_port[bank][port].addr == flip_u[index].fm_addr
                && upd_window_fm_port[bank][port].mask[position]) begin
              found++;
            end
          end
          if (found != 1) fm_once_ok = 1'b0;
          bits_wanted++;
        end
      end
      if (bits_pushed != bits_wanted) fm_once_ok = 1'b0;
    end
  end

  // Own write-backs and deferred lanes follow the per-flip decisions
  always_comb begin
    own_ok = 1'b1;
    deferred_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      logic used;
      logic deferred;
      syn_t delta;
      used = 1'b0;
      deferred = 1'b0;
      delta = '0;
      for (int slot = 0; slot < FLIPS_PER_LANE; slot++) begin
        int unsigned index;
        index = lane * FLIPS_PER_LANE + slot;
        if (accept_valid && (accept_flip[index] || rank_accept_flip_q2[index].primer
            || accept_stored[index])) begin
          used = 1'b1;
          delta = delta ^ rank_accept_flip_q2[index].own_term;
        end
        if (accept_valid && rank_accept_flip_q2[index].eligible && !accept_flip[index]
            && !accept_stored[index]) begin
          deferred = 1'b1;
        end
        if (accept_flip[index] && !(accept_valid && rank_accept_flip_q2[index].eligible)) begin
          own_ok = 1'b0;
        end
      end
      if (accept_own[lane].valid != used || (used && accept_own[lane].delta != delta)) begin
        own_ok = 1'b0;
      end
      if (accept_deferred[lane] != deferred) deferred_ok = 1'b0;
    end
  end

  // One writer per bank, the generator yields
  always_comb begin
    bank_single_writer = 1'b1;
    gen_yields = 1'b1;
    gen_fill_ok = 1'b1;
    for (int mem = 0; mem < SET_MEMS; mem++) begin
      for (int bank = 0; bank < SET_BANKS; bank++) begin
        if (int'(own_hit[mem][bank]) + int'(forward_hit[mem][bank])
            + int'(backward_hit[mem][bank]) > 1) begin
          bank_single_writer = 1'b0;
        end
      end
    end
    for (int bank = 0; bank < SET_BANKS; bank++) begin
      if (gen_bank_write[bank].valid && bank_busy[gen_bank_mem[bank]][bank]) gen_yields = 1'b0;
      if (gen_bank_count[bank] > GEN_COUNT_W'(GEN_FIFO_DEPTH)) gen_fill_ok = 1'b0;
    end
  end

  always_comb begin
    lane_tags_match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_out_tag[lane] != lane_group_issue) lane_tags_match = 1'b0;
    end
  end

  a_syn_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) syn_occ_ok);

  a_syn_room :
  assert property (@(posedge clk) disable iff (!rst_n) syn_room_ok);

  a_syn_append :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sched_core_flush |=> syn_queue_occ == syn_occ_next_q);

  a_fm_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) fm_occ_ok);

  a_fm_room :
  assert property (@(posedge clk) disable iff (!rst_n) fm_room_ok);

  a_fm_merge :
  assert property (@(posedge clk) disable iff (!rst_n) fm_merge_ok);

  a_syn_once :
  assert property (@(posedge clk) disable iff (!rst_n) syn_once_ok);

  a_fm_once :
  assert property (@(posedge clk) disable iff (!rst_n) fm_once_ok);

  a_own_write :
  assert property (@(posedge clk) disable iff (!rst_n) own_ok);

  a_deferred_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) deferred_ok);

  // Closing flips are stored only when not accepted and their rank has a free entry
  logic store_ok;
  always_comb begin
    int stored_count;
    int port_count;
    store_ok = 1'b1;
    stored_count = 0;
    port_count = 0;
    for (int index = 0; index < REQS; index++) begin
      logic wanted;
      wanted = accept_valid && rank_accept_flip_q2[index].eligible
          && rank_accept_flip_q2[index].closing && !rank_accept_flip_q2[index].forward
          && !accept_flip[index] && int'(rank_accept_flip_q2[index].crank)
          < int'(window_upd_cs_free);
      if (accept_stored[index] != wanted) store_ok = 1'b0;
      if (accept_stored[index]) stored_count++;
    end
    for (int rank = 0; rank < CS_DEPTH; rank++) begin
      if (upd_window_cs_port[rank].valid) begin
        port_count++;
        if (rank >= int'(window_upd_cs_free)) store_ok = 1'b0;
      end
    end
    if (stored_count != port_count) store_ok = 1'b0;
  end

  a_closing_store :
  assert property (@(posedge clk) disable iff (!rst_n) store_ok);

  a_deferred_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_ctl_deferred == DEFERRED_W'($countones($past(accept_deferred))));

  a_deferred_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) sched_core_flush |=> core_ctl_deferred == '0);

  a_accept_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_valid |-> $past(issue_valid, ACCEPT_DELAY)
        && $past(issue_index, ACCEPT_DELAY) == accept_issue);

  a_accept_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_valid |-> lane_issue_q[LANE_TO_ACCEPT] == accept_issue);

  a_lane_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_group_valid |-> lane_tags_match && (&lane_out_valid));

  a_commit_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) commit_any |-> commit_phase);

  a_commit_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_any |-> forward_q == sched_upd_slot.forward && decoded_q == sched_upd_slot.decoded
        && (backward_q == sched_upd_slot.backward || sched_upd_slot.column_kind == FLIP_OWN)
        && forward_q != decoded_q && backward_q != decoded_q && forward_q != backward_q);

  a_commit_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) sched_core_flush |-> !commit_any);

  a_queues_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sched_upd_slot.active || sched_upd_slot.phase == DEC_SLOT_PHASE_W'(DRAINED_PHASE)
        |-> syn_queues_empty);

  a_own_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|own_hit) |-> $past(accept_valid) && !sched_core_flush && sched_upd_slot.active
        && sched_upd_slot.phase >= DEC_SLOT_PHASE_W'(OWN_FIRST)
        && sched_upd_slot.phase <= DEC_SLOT_PHASE_W'(OWN_LAST));

  a_own_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|own_hit) |-> (|own_hit[sched_upd_slot.decoded]));

  a_bank_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n) bank_single_writer);

  a_gen_yields :
  assert property (@(posedge clk) disable iff (!rst_n) gen_yields);

  a_gen_fill :
  assert property (@(posedge clk) disable iff (!rst_n) gen_fill_ok);

endmodule

bind acf_upd_path acf_upd_path_chk u_upd_path_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_core_flush   (flush_q),
    .sched_upd_slot     (sched_upd_slot),
    .issue_valid        (issue_valid),
    .issue_index        (issue_index),
    .accept_valid       (accept_valid),
    .accept_issue       (accept_issue),
    .lane_out_valid     (lane_out_valid),
    .lane_out_tag       (lane_out_tag),
    .lane_group_valid   (u_accept_pipe.u_accept_group.lane_group_valid),
    .lane_group_issue   (pipe_issue_q[1+LANE_LAT]),
    .group_rank_flip_q1 (u_accept_pipe.group_rank_flip_q1),
    .rank_accept_flip_q2(u_accept_pipe.rank_accept_flip_q2),
    .accept_flip        (accept_flip),
    .accept_deferred    (accept_deferred),
    .accept_stored      (accept_stored),
    .upd_window_cs_port (upd_window_cs_port),
    .window_upd_cs_free (window_upd_cs_free),
    .accept_own         (accept_own),
    .accept_syn_port    (accept_syn_port),
    .upd_window_fm_port (upd_window_fm_port),
    .window_upd_fm_state(window_upd_fm_state),
    .syn_queue_occ      (syn_queue_occ),
    .queue_commit       (queue_commit),
    .decoded_q          (decoded_q),
    .backward_q         (backward_q),
    .forward_q          (forward_q),
    .own_hit            (own_hit),
    .forward_hit        (forward_hit),
    .backward_hit       (backward_hit),
    .gen_bank_write     (gen_bank_write),
    .gen_bank_mem       (gen_bank_mem),
    .gen_bank_count     (gen_bank_count),
    .bank_busy          (bank_busy),
    .core_ctl_deferred  (core_ctl_deferred)
);
