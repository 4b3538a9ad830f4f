// Decoding core cover points

module acf_dec_core_cov
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 rx_srst,
    input line_word_t                                           align_window_pair,
    input logic                                                 align_window_primer,
    input logic                                                 sched_core_flush,
    input slot_state_t                                          sched_upd_slot,
    input close_event_t                                         sched_window_close,
    input logic            [           W_W-1:0]                 core_ctl_w_in_use,
    input logic            [    DEFERRED_W-1:0]                 core_ctl_deferred,
    input logic                                                 core_ctl_uncorr_valid,
    input logic            [UNCORR_COUNT_W-1:0]                 core_ctl_uncorr_count,
    input rx_word_t                                             window_deframer_word,
    input rx_word_t                                             window_deframer_next_word,
    input logic            [         LANES-1:0]                 lane_out_valid,
    input dec_result_t     [         LANES-1:0]                 lane_out_result,
    input logic                                                 accept_valid,
    input logic            [          REQS-1:0]                 accept_flip,
    input logic            [         LANES-1:0]                 accept_deferred,
    input logic            [          REQS-1:0]                 accept_stored,
    input flip_group_t     [          REQS-1:0]                 group_rank_flip_q1,
    input flip_rank_t      [          REQS-1:0]                 rank_accept_flip_q2,
    input logic            [    SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ,
    input syn_port_t       [    SYN_QUEUES-1:0][ SYN_NEW_MAX-1:0] accept_syn_port,
    input fm_queue_state_t [      FM_BANKS-1:0]                 window_upd_fm_state,
    input bank_write_t     [               1:0][   SET_BANKS-1:0] queue_commit
);

  localparam int GROUP_LARGE = 8;
  localparam int CATCHUP_SPAN = 2 * WORDS_PER_FRAME;
  localparam int LAST_ACCEPT = ISSUE_CYCLES - 1 + ACCEPT_DELAY;

  flip_group_t [REQS-1:0] flip_u;
  logic [REQ_STAGES:1][LANES-1:0][MAX_FLIPS-1:0] found_q;

  logic group_large_forward;
  logic group_large_backward;
  logic primer_flip;
  logic dropped_flip;
  logic some_accepted;
  logic some_deferred;
  logic syn_port_limit;
  logic syn_free_one;
  logic fm_pair_split;
  logic forward_fm_deferred;
  logic lanes_01_fm_full;
  logic primer_in_deferred_lane;
  logic slot0_backward;
  logic slot0_deferred_backward;
  logic commit_any;

  // Stream state
  logic flushed_q;
  logic out_in_frame_q;
  int   since_catchup_q;
  int   dropped_frames_q;
  logic catchup_recent;
  logic closing_lost;

  function automatic int syn_free(int queue);
    return SYN_Q_DEPTH - int'(syn_queue_occ[queue]) + int'(syn_queue_occ[queue] != '0);
  endfunction

  // A closing flip neither accepted nor stored
  always_comb begin
    closing_lost = 1'b0;
    for (int index = 0; index < REQS; index++) begin
      if (accept_valid && rank_accept_flip_q2[index].closing && !accept_flip[index]
          && !accept_stored[index]) begin
        closing_lost = 1'b1;
      end
    end
  end

  // Carry the found flips of each lane to the acceptance cycle
  always_ff @(posedge clk) begin
    flip_u <= group_rank_flip_q1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < MAX_FLIPS; slot++) begin
        found_q[1][lane][slot] <= (&lane_out_valid) && slot < int'(lane_out_result[lane].count);
      end
    end
    for (int stage = 2; stage <= REQ_STAGES; stage++) found_q[stage] <= found_q[stage-1];
  end

  // Classify the flips of one acceptance cycle
  always_comb begin
    group_large_forward = 1'b0;
    group_large_backward = 1'b0;
    primer_flip = 1'b0;
    dropped_flip = 1'b0;
    some_accepted = 1'b0;
    some_deferred = 1'b0;
    syn_port_limit = 1'b0;
    syn_free_one = 1'b0;
    fm_pair_split = 1'b0;
    forward_fm_deferred = 1'b0;
    lanes_01_fm_full = 1'b0;
    primer_in_deferred_lane = 1'b0;
    slot0_backward = 1'b0;
    slot0_deferred_backward = 1'b0;
    if (accept_valid) begin
      for (int index = 0; index < REQS; index++) begin
        flip_rank_t flip;
        int lane;
        int queue;
        bit deferred;
        flip = rank_accept_flip_q2[index];
        lane = index / MAX_FLIPS;
        queue = int'(flip.syn_queue);
        deferred = flip.eligible && !accept_flip[index];

        // Count the accepted members of this flip's syndrome group
        if (accept_flip[index]) begin
          int members;
          members = 0;
          for (int other = 0; other < REQS; other++) begin
            if (accept_flip[other] && rank_accept_flip_q2[other].forward == flip.forward
                && flip_u[other].syn_queue == flip_u[index].syn_queue
                && flip_u[other].syn_word == flip_u[index].syn_word) begin
              members++;
            end
          end
          if (members >= GROUP_LARGE && flip.forward) group_large_forward = 1'b1;
          if (members >= GROUP_LARGE && !flip.forward) group_large_backward = 1'b1;
          some_accepted = 1'b1;
          if (sched_upd_slot.slot == '0 && !flip.forward) slot0_backward = 1'b1;
        end

        if (flip.primer) begin
          primer_flip = 1'b1;
          if (accept_deferred[lane]) primer_in_deferred_lane = 1'b1;
        end
        if (found_q[REQ_STAGES][lane][index%MAX_FLIPS] && !flip.eligible && !flip.primer) begin
          dropped_flip = 1'b1;
        end

        // Name the limit that deferred the flip
        if (deferred) begin
          some_deferred = 1'b1;
          if (!flip.forward && flip.syn_rank == RANK_OVER
              && accept_syn_port[queue][0].valid && accept_syn_port[queue][1].valid) begin
            syn_port_limit = 1'b1;
          end
          if (flip.syn_rank == RANK_W'(1) && syn_free(queue) == 1) syn_free_one = 1'b1;
          // A rank-0 syndrome group always finds a free entry, so its flip-map group deferred it
          if (flip.forward && flip.syn_rank == '0) forward_fm_deferred = 1'b1;
          if (sched_upd_slot.slot == '0 && !flip.forward) slot0_deferred_backward = 1'b1;
        end
      end

      // Flips of lanes 2i and 2i + 1 in one flip-map word, split or both deferred at a full queue
      for (int pair = 0; pair < LANE_PAIRS; pair++) begin
        for (int first = 0; first < MAX_FLIPS; first++) begin
          for (int second = 0; second < MAX_FLIPS; second++) begin
            int low;
            int high;
            low  = 2 * pair * MAX_FLIPS + first;
            high = (2 * pair + 1) * MAX_FLIPS + second;
            if (rank_accept_flip_q2[low].eligible && rank_accept_flip_q2[high].eligible
                && rank_accept_flip_q2[low].fm_queue == rank_accept_flip_q2[high].fm_queue
                && flip_u[low].fm_addr == flip_u[high].fm_addr) begin
              if (rank_accept_flip_q2[low].forward && rank_accept_flip_q2[high].forward
                  && accept_flip[low] != accept_flip[high]) begin
                fm_pair_split = 1'b1;
              end
              if (pair == 0 && !accept_flip[low] && !accept_flip[high]
                  && int'(window_upd_fm_state[rank_accept_flip_q2[low].fm_queue].occ)
                     - int'(window_upd_fm_state[rank_accept_flip_q2[low].fm_queue].pop)
                     == FM_Q_DEPTH) begin
                lanes_01_fm_full = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_comb begin
    commit_any = 1'b0;
    for (int direction = 0; direction < 2; direction++) begin
      for (int bank = 0; bank < SET_BANKS; bank++) begin
        if (queue_commit[direction][bank].valid) commit_any = 1'b1;
      end
    end
  end

  // Follow locks, output frames, catch-up and dropped blocks
  assign catchup_recent = since_catchup_q < CATCHUP_SPAN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q        <= 1'b0;
      out_in_frame_q   <= 1'b0;
      since_catchup_q  <= CATCHUP_SPAN;
      dropped_frames_q <= 0;
    end else begin
      if (sched_core_flush) flushed_q <= 1'b1;
      if (window_deframer_next_word.valid) begin
        since_catchup_q <= 0;
      end else if (since_catchup_q < CATCHUP_SPAN) begin
        since_catchup_q <= since_catchup_q + 1;
      end
      if (sched_core_flush) begin
        out_in_frame_q <= 1'b0;
      end else if (window_deframer_word.valid) begin
        out_in_frame_q <= !(int'(window_deframer_word.word) == WORDS_PER_FRAME - 1
            || window_deframer_next_word.valid
               && int'(window_deframer_next_word.word) == WORDS_PER_FRAME - 1);
      end
      if (sched_core_flush) begin
        dropped_frames_q <= 0;
      end else if (sched_window_close.valid && sched_window_close.count > 1) begin
        dropped_frames_q <= int'(sched_window_close.count);
      end else if (window_deframer_word.valid && window_deframer_word.sof && dropped_frames_q > 0) begin
        dropped_frames_q <= dropped_frames_q - 1;
      end
    end
  end

  // Row bursts and column patterns
  c_syn_group_8_backward :
  cover property (@(posedge clk) disable iff (!rst_n) group_large_backward);

  c_syn_group_8_forward :
  cover property (@(posedge clk) disable iff (!rst_n) group_large_forward);

  // Retiring set
  c_uncorr_frame_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_deframer_word.valid && window_deframer_word.sof && window_deframer_word.uncorr);

  c_uncorr_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      core_ctl_uncorr_valid && core_ctl_uncorr_count != '0);

  // Lock and re-lock
  c_primer_flip :
  cover property (@(posedge clk) disable iff (!rst_n) primer_flip);

  c_relock_primer :
  cover property (@(posedge clk) disable iff (!rst_n)
      flushed_q && align_window_pair.valid && align_window_pair.sof && align_window_primer);

  // W sequences
  c_w_drop_6_2 :
  cover property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      $past(core_ctl_w_in_use) == W_W'(6) && core_ctl_w_in_use == W_W'(2));

  c_w_drop_6_5 :
  cover property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      $past(core_ctl_w_in_use) == W_W'(6) && core_ctl_w_in_use == W_W'(5));

  c_w_drop_4_2 :
  cover property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      $past(core_ctl_w_in_use) == W_W'(4) && core_ctl_w_in_use == W_W'(2));

  c_w_grow :
  cover property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      $past(core_ctl_w_in_use) != '0 && core_ctl_w_in_use == $past(core_ctl_w_in_use) + 1'b1);

  c_w_grow_in_catchup :
  cover property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      $past(core_ctl_w_in_use) != '0 && core_ctl_w_in_use == $past(core_ctl_w_in_use) + 1'b1
      && catchup_recent);

  c_catchup_pairs :
  cover property (@(posedge clk) disable iff (!rst_n) window_deframer_next_word.valid);

  // Shrink with failures
  c_close_five :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_window_close.valid && sched_window_close.count == RETIRE_CNT_W'(5));

  c_uncorr_dropped_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      dropped_frames_q > 0 && window_deframer_word.valid && window_deframer_word.sof
      && window_deframer_word.uncorr);

  // Correction during catch-up
  c_slot0_backward_in_catchup :
  cover property (@(posedge clk) disable iff (!rst_n) slot0_backward && catchup_recent);

  // Full queues and port limits
  c_syn_port_limit :
  cover property (@(posedge clk) disable iff (!rst_n) syn_port_limit);

  c_syn_free_one :
  cover property (@(posedge clk) disable iff (!rst_n) syn_free_one);

  c_fm_pair_split :
  cover property (@(posedge clk) disable iff (!rst_n) fm_pair_split);

  c_forward_fm_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) forward_fm_deferred);

  c_lanes_01_fm_full :
  cover property (@(posedge clk) disable iff (!rst_n) lanes_01_fm_full);

  c_primer_in_deferred_lane :
  cover property (@(posedge clk) disable iff (!rst_n) primer_in_deferred_lane);

  c_deferred_four :
  cover property (@(posedge clk) disable iff (!rst_n) core_ctl_deferred >= DEFERRED_W'(4));

  c_slot0_deferred_backward :
  cover property (@(posedge clk) disable iff (!rst_n) slot0_deferred_backward);

  c_closing_stored :
  cover property (@(posedge clk) disable iff (!rst_n) accept_valid && accept_stored != '0);

  c_closing_lost :
  cover property (@(posedge clk) disable iff (!rst_n) closing_lost);

  c_dropped_flip :
  cover property (@(posedge clk) disable iff (!rst_n) dropped_flip);

  c_accept_and_defer :
  cover property (@(posedge clk) disable iff (!rst_n) some_accepted && some_deferred);

  c_deferred_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      core_ctl_deferred != '0 ##1 core_ctl_deferred == '0);

  // Queues still draining in the slot gap after the last acceptance cycle
  c_commit_in_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_any && sched_upd_slot.active
      && sched_upd_slot.phase > DEC_SLOT_PHASE_W'(LAST_ACCEPT));

  // Loss of frame and reset
  c_flush_srst_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_core_flush && rx_srst && out_in_frame_q);

  c_flush_lof_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_core_flush && !rx_srst && out_in_frame_q);

endmodule
