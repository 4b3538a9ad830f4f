// Frame aligner

module acf_frame_aligner
  import acf_pkg::*;
  import acf_frame_aligner_pkg::*;
#(
    parameter int unsigned OFFSETS = LINE_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           rx_srst,
    input  logic         [     LINE_W-1:0] line_align_data,
    input  logic         [THRESHOLD_W-1:0] ctl_align_limit,
    input  logic         [THRESHOLD_W-1:0] ctl_align_n_lock,
    input  logic         [THRESHOLD_W-1:0] ctl_align_n_loss,
    output line_word_t                     align_gen_pair,
    output logic                           align_gen_primer,
    output align_state_e                   align_ctl_state,
    output logic                           align_ctl_in_frame,
    output logic                           align_ctl_lof_event
);

  localparam int unsigned SHIFT_W = $clog2(OFFSETS);

  // Keep the last two line words. The line has no gaps, so they load every cycle.
  logic [LINE_W-1:0] newer_q1;
  logic [LINE_W-1:0] older_q1;

  always_ff @(posedge clk) begin
    newer_q1 <= line_align_data;
    older_q1 <= newer_q1;
  end

  // Mark the words that arrived outside reset
  // A word received while the aligner is in reset never counts toward a marker, so RX_SRST
  // clears these bits like rst_n and the window holds line data only two words after the release.
  logic [1:0] word_valid_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q1 <= '0;
    end else if (rx_srst) begin
      word_valid_q1 <= '0;
    end else if (!word_valid_q1[1]) begin
      word_valid_q1 <= {word_valid_q1[0], 1'b1};
    end
  end

  // Search every offset
  logic                         fsm_search_enable;
  logic                         search_fsm_found_q4;
  logic          [OFFSET_W-1:0] search_fsm_offset_q4;
  chunk_errors_t                search_fsm_errors_q4;

  acf_marker_search #(
      .OFFSETS(OFFSETS)
  ) u_search (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rx_srst             (rx_srst),
      .fsm_search_enable   (fsm_search_enable),
      .line_search_valid_q1(word_valid_q1[1]),
      .line_search_newer_q1(newer_q1[OH_MARKER_W-2:0]),
      .line_search_older_q1(older_q1),
      .search_fsm_found_q4 (search_fsm_found_q4),
      .search_fsm_offset_q4(search_fsm_offset_q4),
      .search_fsm_errors_q4(search_fsm_errors_q4)
  );

  // Shift the window to the locked offset
  logic                         fsm_shift_track;
  logic          [OFFSET_W-1:0] fsm_shift_offset;
  logic          [2*LINE_W-1:0] window_q1;
  logic          [  LINE_W-1:0] pair_q1;
  logic          [  LINE_W-1:0] pair_q2;
  chunk_errors_t                shift_fsm_errors_q2;

  assign window_q1 = {newer_q1, older_q1};
  assign pair_q1   = window_q1[{1'b0, fsm_shift_offset[SHIFT_W-1:0]}+:LINE_W];

  always_ff @(posedge clk) begin
    if (fsm_shift_track) begin
      pair_q2             <= pair_q1;
      shift_fsm_errors_q2 <= chunk_errors(pair_q1[OH_MARKER_W-1:0]);
    end
  end

  // Run the state machine on the marker of each aligned frame
  logic                  fsm_out_valid_q3;
  logic                  fsm_out_sof_q3;
  logic [WORD_IDX_W-1:0] fsm_out_word_q3;

  acf_align_fsm u_fsm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rx_srst             (rx_srst),
      .ctl_align_limit     (ctl_align_limit),
      .ctl_align_n_lock    (ctl_align_n_lock),
      .ctl_align_n_loss    (ctl_align_n_loss),
      .search_fsm_found_q4 (search_fsm_found_q4),
      .search_fsm_offset_q4(search_fsm_offset_q4),
      .search_fsm_errors_q4(search_fsm_errors_q4),
      .shift_fsm_errors_q2 (shift_fsm_errors_q2),
      .fsm_search_enable   (fsm_search_enable),
      .fsm_shift_track     (fsm_shift_track),
      .fsm_shift_offset    (fsm_shift_offset),
      .fsm_out_valid_q3    (fsm_out_valid_q3),
      .fsm_out_sof_q3      (fsm_out_sof_q3),
      .fsm_out_word_q3     (fsm_out_word_q3),
      .align_gen_primer    (align_gen_primer),
      .align_ctl_state     (align_ctl_state),
      .align_ctl_in_frame  (align_ctl_in_frame),
      .align_ctl_lof_event (align_ctl_lof_event)
  );

  // Register the aligned row pair
  logic [LINE_W-1:0] pair_q3;

  always_ff @(posedge clk) begin
    if (fsm_shift_track) begin
      pair_q3 <= pair_q2;
    end
  end

  always_comb begin
    align_gen_pair       = '0;
    align_gen_pair.valid = fsm_out_valid_q3;
    align_gen_pair.sof   = fsm_out_sof_q3;
    align_gen_pair.word  = fsm_out_word_q3;
    align_gen_pair.data  = pair_q3;
  end

endmodule
