// Frame aligner checker

module acf_frame_aligner_chk
  import acf_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               rx_srst,
    input logic         [3:0] ctl_align_n_loss,
    // Only the header of the row pair is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input line_word_t         align_gen_pair,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               align_gen_primer,
    input align_state_e       align_ctl_state,
    input logic               align_ctl_in_frame,
    input logic               align_ctl_lof_event
);

  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_FRAME - 1);

  logic in_frame_state;
  logic single_loss;

  assign in_frame_state = (align_ctl_state == ALIGN_SYNC) || (align_ctl_state == ALIGN_LOSS);
  assign single_loss = ctl_align_n_loss <= 4'd1;

  // Output valid only in frame
  a_valid_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) align_gen_pair.valid == in_frame_state);

  a_in_frame_flag :
  assert property (@(posedge clk) disable iff (!rst_n) align_ctl_in_frame == in_frame_state);

  // Word index and start of frame
  a_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_gen_pair.valid |-> align_gen_pair.word <= LAST_WORD);

  a_word_step :
  assert property (@(posedge clk) disable iff (!rst_n) align_gen_pair.valid && $past(
      align_gen_pair.valid
  ) |-> align_gen_pair.word == (($past(
      align_gen_pair.word
  ) == LAST_WORD) ? '0 : $past(
      align_gen_pair.word
  ) + 1'b1));

  a_sof_word0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_gen_pair.sof == (align_gen_pair.valid && align_gen_pair.word == '0));

  a_valid_starts_at_sof :
  assert property (@(posedge clk) disable iff (!rst_n) align_gen_pair.valid && !$past(
      align_gen_pair.valid
  ) |-> align_gen_pair.sof && align_gen_primer);

  a_valid_ends_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) !align_gen_pair.valid && $past(
      align_gen_pair.valid
  ) && !$past(
      rx_srst
  ) |-> $past(
      align_gen_pair.word
  ) == LAST_WORD);

  // Primer block
  a_primer_valid :
  assert property (@(posedge clk) disable iff (!rst_n) align_gen_primer |-> align_gen_pair.valid);

  a_primer_whole_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_gen_primer && !align_gen_pair.sof |-> $past(
      align_gen_primer
  ) || $past(
      rx_srst
  ));

  // State table
  a_hunt_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      align_ctl_state
  ) == ALIGN_HUNT |-> align_ctl_state inside {ALIGN_HUNT, ALIGN_PRESYNC});

  a_presync_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      align_ctl_state
  ) == ALIGN_PRESYNC |-> align_ctl_state inside {ALIGN_PRESYNC, ALIGN_SYNC, ALIGN_HUNT});

  a_sync_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      align_ctl_state
  ) == ALIGN_SYNC && !$past(
      rx_srst
  ) && !$past(
      single_loss
  ) |-> align_ctl_state inside {ALIGN_SYNC, ALIGN_LOSS});

  a_loss_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      align_ctl_state
  ) == ALIGN_LOSS |-> align_ctl_state inside {ALIGN_LOSS, ALIGN_SYNC, ALIGN_HUNT});

  // State changes only at a marker, except for hunt exits and soft reset
  a_change_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      in_frame_state
  ) && align_ctl_state != $past(
      align_ctl_state
  ) && !$past(
      rx_srst
  ) |-> align_gen_pair.word == '0);

  // Loss of frame
  a_lof_from_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_ctl_lof_event
      |-> align_ctl_state == ALIGN_HUNT && $past(
      in_frame_state
  ) && !$past(
      rx_srst
  ));

  a_lof_on_exit :
  assert property (@(posedge clk) disable iff (!rst_n) align_ctl_state == ALIGN_HUNT && $past(
      in_frame_state
  ) && !$past(
      rx_srst
  ) |-> align_ctl_lof_event);

  // Soft reset
  a_srst_hunt :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rx_srst
  ) |-> align_ctl_state == ALIGN_HUNT && !align_gen_pair.valid && !align_ctl_lof_event);

  // Search restart after a reset
  // A hit needs two words received after the release and three search stages, so the state
  // stays in hunt for six cycles after the last cycle of RX_SRST, and five after rst_n.
  localparam int unsigned RESTART_HUNT_CYCLES = 6;

  logic [2:0] since_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= 3'd1;
    end else if (rx_srst) begin
      since_reset_q <= 3'd1;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  a_hunt_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset_q <= 3'(RESTART_HUNT_CYCLES) |-> align_ctl_state == ALIGN_HUNT);

endmodule

bind acf_frame_aligner acf_frame_aligner_chk u_acf_frame_aligner_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_srst            (rx_srst),
    .ctl_align_n_loss   (ctl_align_n_loss),
    .align_gen_pair     (align_gen_pair),
    .align_gen_primer   (align_gen_primer),
    .align_ctl_state    (align_ctl_state),
    .align_ctl_in_frame (align_ctl_in_frame),
    .align_ctl_lof_event(align_ctl_lof_event)
);
