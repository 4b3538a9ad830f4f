// Line stage miter of the original and a mutant

module acf_line_stage_miter
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        tx_srst,
    input line_word_t                  encoder_line_word,
    input logic       [    LINE_W-1:0] rx_line_data,
    input logic                        ctl_line_prbs_gen_en,
    input logic                        ctl_line_prbs_chk_en,
    input logic                        ctl_line_loopback,
    input logic                        ctl_line_err_ratio_en,
    input logic       [ ERR_GAP_W-1:0] ctl_line_err_gap,
    input logic                        ctl_line_err_burst_en,
    input logic       [  CW_POS_W-1:0] ctl_line_burst_pos,
    input logic       [  CW_POS_W-1:0] ctl_line_burst_len,
    input logic       [WORD_IDX_W-1:0] ctl_line_burst_word
);

  logic [    LINE_W-1:0] original_tx_line_data;
  logic [    LINE_W-1:0] original_line_align_data;
  logic [LINE_CNT_W-1:0] original_line_ctl_prbs_err;
  logic [    LINE_W-1:0] mutant_tx_line_data;
  logic [    LINE_W-1:0] mutant_line_align_data;
  logic [LINE_CNT_W-1:0] mutant_line_ctl_prbs_err;
  logic                  started_q = 1'b0;

  acf_line_stage original (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tx_srst              (tx_srst),
      .encoder_line_word    (encoder_line_word),
      .rx_line_data         (rx_line_data),
      .ctl_line_prbs_gen_en (ctl_line_prbs_gen_en),
      .ctl_line_prbs_chk_en (ctl_line_prbs_chk_en),
      .ctl_line_loopback    (ctl_line_loopback),
      .ctl_line_err_ratio_en(ctl_line_err_ratio_en),
      .ctl_line_err_gap     (ctl_line_err_gap),
      .ctl_line_err_burst_en(ctl_line_err_burst_en),
      .ctl_line_burst_pos   (ctl_line_burst_pos),
      .ctl_line_burst_len   (ctl_line_burst_len),
      .ctl_line_burst_word  (ctl_line_burst_word),
      .tx_line_data         (original_tx_line_data),
      .line_align_data      (original_line_align_data),
      .line_ctl_prbs_err    (original_line_ctl_prbs_err)
  );

  acf_line_stage_mutant mutant (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tx_srst              (tx_srst),
      .encoder_line_word    (encoder_line_word),
      .rx_line_data         (rx_line_data),
      .ctl_line_prbs_gen_en (ctl_line_prbs_gen_en),
      .ctl_line_prbs_chk_en (ctl_line_prbs_chk_en),
      .ctl_line_loopback    (ctl_line_loopback),
      .ctl_line_err_ratio_en(ctl_line_err_ratio_en),
      .ctl_line_err_gap     (ctl_line_err_gap),
      .ctl_line_err_burst_en(ctl_line_err_burst_en),
      .ctl_line_burst_pos   (ctl_line_burst_pos),
      .ctl_line_burst_len   (ctl_line_burst_len),
      .ctl_line_burst_word  (ctl_line_burst_word),
      .tx_line_data         (mutant_tx_line_data),
      .line_align_data      (mutant_line_align_data),
      .line_ctl_prbs_err    (mutant_line_ctl_prbs_err)
  );

  // Start in reset, and take the gap as the control unit's shadow passes it on
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_n);
  always_comb assume (ctl_line_err_gap >= ERR_GAP_W'(ERR_GAP_MIN));

  // Start every transmit stream at word 0 or in TX_SRST after a reset. Until
  // the first settings load the frame's gap multiples hold no value, and a
  // word sent before it could take the default offset that the mutant changes.
  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (original.cfg_load) loaded_q <= 1'b1;
  end

  always_comb if (encoder_line_word.valid && !encoder_line_word.sof) assume (loaded_q || tx_srst);

  // Relate the two copies' error insertion state, so that the induction holds.
  // Only the error offset and the hits and positions derived from it differ
  // between the copies. The rest is merged. The multiples are related by
  // steps of the gap rather than by products, which the solver handles far
  // more easily.
  localparam int unsigned ERR_HITS = 14;
  localparam int unsigned ERR_POS_W = 20;
  localparam int unsigned GAP_MAX = (1 << ERR_GAP_W) - 1;

  logic multiples_ok;
  logic frame_ok;

  always_comb begin
    multiples_ok = original.gap_multiple_q1[1] >= ERR_POS_W'(ERR_GAP_MIN)
        && original.gap_multiple_q1[1] <= ERR_POS_W'(GAP_MAX);
    frame_ok = original.gap_multiple_frame_q[1] >= ERR_POS_W'(ERR_GAP_MIN)
        && original.gap_multiple_frame_q[1] <= ERR_POS_W'(GAP_MAX);
    if (original.gap_multiple_q1[0] != '0) multiples_ok = 1'b0;
    if (original.gap_multiple_frame_q[0] != '0) frame_ok = 1'b0;
    for (int i = 1; i < ERR_HITS; i++) begin
      if (original.gap_multiple_q1[i]
          != original.gap_multiple_q1[i-1] + original.gap_multiple_q1[1]) begin
        multiples_ok = 1'b0;
      end
      if (original.gap_multiple_frame_q[i]
          != original.gap_multiple_frame_q[i-1] + original.gap_multiple_frame_q[1]) begin
        frame_ok = 1'b0;
      end
    end
  end

  // Pair every register that holds its own value, since such registers are not
  // merged. Both copies start with the same values, as in a run with one seed.
  logic same_state;
  logic same_error;

  always_comb begin
    same_state = original.cfg_prbs_gen_en_q == mutant.cfg_prbs_gen_en_q
        && original.cfg_loopback_q == mutant.cfg_loopback_q
        && original.cfg_ratio_en_q == mutant.cfg_ratio_en_q
        && original.cfg_gap_q == mutant.cfg_gap_q
        && original.cfg_burst_en_q == mutant.cfg_burst_en_q
        && original.cfg_burst_pos_q == mutant.cfg_burst_pos_q
        && original.cfg_burst_len_q == mutant.cfg_burst_len_q
        && original.cfg_burst_word_q == mutant.cfg_burst_word_q
        && original.prbs_state_q == mutant.prbs_state_q
        && original.tx_valid_q1 == mutant.tx_valid_q1
        && original.tx_data_q1 == mutant.tx_data_q1
        && original.burst_hit_q1 == mutant.burst_hit_q1
        && original.burst_start_q1 == mutant.burst_start_q1
        && original.burst_end_q1 == mutant.burst_end_q1
        && original.rx_data_q1 == mutant.rx_data_q1
        && original.rx_history_q1 == mutant.rx_history_q1
        && original.prbs_miss_q2 == mutant.prbs_miss_q2
        && original.prbs_chk_en_q1 == mutant.prbs_chk_en_q1
        && original.prbs_chk_en_q2 == mutant.prbs_chk_en_q2
        && original.prbs_chk_en_q3 == mutant.prbs_chk_en_q3
        && original.tx_line_loaded_q == mutant.tx_line_loaded_q
        && original.line_ctl_prbs_err == mutant.line_ctl_prbs_err;
    for (int i = 0; i < ERR_HITS; i++) begin
      if (original.gap_multiple_q1[i] != mutant.gap_multiple_q1[i]
          || original.gap_multiple_frame_q[i] != mutant.gap_multiple_frame_q[i]) begin
        same_state = 1'b0;
      end
    end
    for (int chunk = 0; chunk < LINE_W / 64; chunk++) begin
      if (original.prbs_chunk_q3[chunk] != mutant.prbs_chunk_q3[chunk]) same_state = 1'b0;
    end
    same_error = original.err_offset_q == mutant.err_offset_q;
    for (int i = 0; i < ERR_HITS; i++) begin
      if (original.err_pos_q1[i] != mutant.err_pos_q1[i]) same_error = 1'b0;
    end
  end

  always_comb if (!started_q) assume (same_state && same_error);

  always_comb begin
    if (started_q) begin
      assert (same_state);
      assert (multiples_ok);
      assert (!loaded_q || frame_ok);
      assert (same_error);
      assert (original.err_offset_q <= ERR_POS_W'(GAP_MAX));
      assert (original.err_hit_q1 == mutant.err_hit_q1);
      assert (original.tx_line_q == mutant.tx_line_q);
    end
  end

  // Compare every output in every cycle after the reset
  always_comb begin
    if (started_q) begin
      assert (original_tx_line_data == mutant_tx_line_data);
      assert (original_line_align_data == mutant_line_align_data);
      assert (original_line_ctl_prbs_err == mutant_line_ctl_prbs_err);
    end
  end

endmodule
