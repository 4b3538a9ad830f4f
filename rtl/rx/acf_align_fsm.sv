// Frame aligner state machine

module acf_align_fsm
  import acf_pkg::*;
  import acf_frame_aligner_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            rx_srst,
    input  logic          [THRESHOLD_W-1:0] ctl_align_limit,
    input  logic          [THRESHOLD_W-1:0] ctl_align_n_lock,
    input  logic          [THRESHOLD_W-1:0] ctl_align_n_loss,
    input  logic                            search_fsm_found_q4,
    input  logic          [   OFFSET_W-1:0] search_fsm_offset_q4,
    input  chunk_errors_t                   search_fsm_errors_q4,
    input  chunk_errors_t                   shift_fsm_errors_q2,
    output logic                            fsm_search_enable,
    output logic                            fsm_shift_track,
    output logic          [   OFFSET_W-1:0] fsm_shift_offset,
    output logic                            fsm_out_valid_q3,
    output logic                            fsm_out_sof_q3,
    output logic          [ WORD_IDX_W-1:0] fsm_out_word_q3,
    output logic                            align_gen_primer,
    output align_state_e                    align_ctl_state,
    output logic                            align_ctl_in_frame,
    output logic                            align_ctl_lof_event
);

  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_FRAME - 1);
  localparam logic [WORD_IDX_W-1:0] HUNT_EXIT_WORD = WORD_IDX_W'(SEARCH_LAG + 1);

  align_state_e                   state_q;
  logic         [ WORD_IDX_W-1:0] word_q;
  logic         [THRESHOLD_W-1:0] good_count_q;
  logic         [THRESHOLD_W-1:0] bad_count_q;
  logic                           primer_q;

  logic         [THRESHOLD_W-1:0] limit;
  logic         [THRESHOLD_W-1:0] n_lock;
  logic         [THRESHOLD_W-1:0] n_loss;

  // Clamp thresholds where they are used
  always_comb begin
    limit = (ctl_align_limit > THRESHOLD_W'(LIMIT_MAX)) ? THRESHOLD_W'(LIMIT_MAX) : ctl_align_limit;
    n_lock = (ctl_align_n_lock < THRESHOLD_W'(N_LOCK_MIN)) ? THRESHOLD_W'(N_LOCK_MIN) : ctl_align_n_lock;
    n_loss = (ctl_align_n_loss < THRESHOLD_W'(N_LOSS_MIN)) ? THRESHOLD_W'(N_LOSS_MIN) : ctl_align_n_loss;
  end

  logic [DISTANCE_W-1:0] search_distance;
  logic [DISTANCE_W-1:0] locked_distance;
  logic                  hunt_hit;
  logic                  marker_due;
  logic                  marker_good;

  // Judge the search candidate and the marker at the locked offset
  assign search_distance = marker_distance(search_fsm_errors_q4);
  assign locked_distance = marker_distance(shift_fsm_errors_q2);
  assign hunt_hit        = search_fsm_found_q4 && search_distance <= DISTANCE_W'(limit);
  assign marker_due      = word_q == '0;
  assign marker_good     = locked_distance <= DISTANCE_W'(limit);

  align_state_e                   state_next;
  logic         [ WORD_IDX_W-1:0] word_next;
  logic         [THRESHOLD_W-1:0] good_count_next;
  logic         [THRESHOLD_W-1:0] bad_count_next;
  logic                           primer_next;
  logic                           lof_next;
  logic                           offset_load;

  // Choose the next state
  always_comb begin
    state_next      = state_q;
    word_next       = (word_q == LAST_WORD) ? '0 : word_q + 1'b1;
    good_count_next = good_count_q;
    bad_count_next  = bad_count_q;
    primer_next     = primer_q;
    lof_next        = 1'b0;
    offset_load     = 1'b0;

    if (marker_due) begin
      primer_next = 1'b0;
    end

    unique case (state_q)
      ALIGN_HUNT: begin
        word_next = '0;
        // Enter presync at word SEARCH_LAG + 1, because the hit is judged SEARCH_LAG cycles
        // after the locked check would see the same word
        if (hunt_hit) begin
          state_next      = ALIGN_PRESYNC;
          word_next       = HUNT_EXIT_WORD;
          good_count_next = THRESHOLD_W'(1);
          offset_load     = 1'b1;
        end
      end

      ALIGN_PRESYNC: begin
        if (marker_due && !marker_good) begin
          state_next = ALIGN_HUNT;
        end else if (marker_due && ({1'b0, good_count_q} + 1'b1 >= {1'b0, n_lock})) begin
          state_next  = ALIGN_SYNC;
          primer_next = 1'b1;
        end else if (marker_due) begin
          good_count_next = good_count_q + 1'b1;
        end
      end

      // With N_LOSS of one the first bad marker is also the last, so go straight to hunt
      ALIGN_SYNC: begin
        bad_count_next = '0;
        if (marker_due && !marker_good) begin
          bad_count_next = THRESHOLD_W'(1);
          state_next     = (n_loss == THRESHOLD_W'(1)) ? ALIGN_HUNT : ALIGN_LOSS;
          lof_next       = n_loss == THRESHOLD_W'(1);
        end
      end

      ALIGN_LOSS: begin
        if (marker_due && marker_good) begin
          state_next     = ALIGN_SYNC;
          bad_count_next = '0;
        end else if (marker_due && ({1'b0, bad_count_q} + 1'b1 >= {1'b0, n_loss})) begin
          state_next = ALIGN_HUNT;
          lof_next   = 1'b1;
        end else if (marker_due) begin
          bad_count_next = bad_count_q + 1'b1;
        end
      end
    endcase

    if (rx_srst) begin
      state_next      = ALIGN_HUNT;
      word_next       = '0;
      good_count_next = '0;
      bad_count_next  = '0;
      primer_next     = 1'b0;
      lof_next        = 1'b0;
      offset_load     = 1'b0;
    end
  end

  logic in_frame_next;

  assign in_frame_next = (state_next == ALIGN_SYNC) || (state_next == ALIGN_LOSS);

  // Update state and the registered outputs together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= ALIGN_HUNT;
      word_q              <= '0;
      good_count_q        <= '0;
      bad_count_q         <= '0;
      primer_q            <= 1'b0;
      fsm_shift_offset    <= '0;
      fsm_out_valid_q3    <= 1'b0;
      fsm_out_sof_q3      <= 1'b0;
      fsm_out_word_q3     <= '0;
      align_gen_primer    <= 1'b0;
      align_ctl_in_frame  <= 1'b0;
      align_ctl_lof_event <= 1'b0;
    end else begin
      state_q      <= state_next;
      word_q       <= word_next;
      good_count_q <= good_count_next;
      bad_count_q  <= bad_count_next;
      primer_q     <= primer_next;
      if (offset_load) begin
        fsm_shift_offset <= search_fsm_offset_q4;
      end
      fsm_out_valid_q3    <= in_frame_next;
      fsm_out_sof_q3      <= in_frame_next & marker_due;
      fsm_out_word_q3     <= word_q;
      align_gen_primer    <= in_frame_next & primer_next;
      align_ctl_in_frame  <= in_frame_next;
      align_ctl_lof_event <= lof_next;
    end
  end

  assign align_ctl_state   = state_q;
  assign fsm_search_enable = state_q == ALIGN_HUNT;
  assign fsm_shift_track   = state_q != ALIGN_HUNT;

endmodule
