// Receive deframer

module acf_rx_deframer
  import acf_pkg::*;
  import acf_overhead_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      rx_srst,
    input  rx_word_t                  window_deframer_word,
    input  rx_word_t                  window_deframer_next_word,
    input  logic                      align_deframer_in_frame,
    input  logic                      ctl_deframer_fec_bypass,
    output rx_info_t                  deframer_client_info,
    output rx_info_t                  deframer_client_next_info,
    output logic     [    CHAN_W-1:0] deframer_client_chan,
    output logic                      m_gcc_tvalid,
    output logic     [GCC_BYTE_W-1:0] m_gcc_tdata,
    input  logic                      m_gcc_tready,
    output logic                      deframer_ctl_frame_start,
    output logic                      deframer_ctl_gcc_drop,
    output logic                      deframer_ctl_lomf,
    output logic                      deframer_ctl_rx_bdi,
    output logic                      deframer_ctl_bei_valid,
    output logic     [  OH_BEI_W-1:0] deframer_ctl_bei,
    output logic                      deframer_ctl_mode_mismatch,
    output logic     [    CHAN_W-1:0] deframer_ctl_chan
);

  localparam int unsigned MISMATCH_W = $clog2(LOMF_MISMATCHES + 1);
  localparam int unsigned PAIR_WORDS = 2;

  logic                               valid_q1;
  logic                               sof_q1;
  logic       [       WORD_IDX_W-1:0] word_q1;
  logic                               uncorr_q1;
  logic       [           INFO_W-1:0] info_q1;
  logic                               valid_q2;
  logic                               sof_q2;
  logic       [       WORD_IDX_W-1:0] word_q2;
  logic                               uncorr_q2;
  logic       [           INFO_W-1:0] info_q2;
  logic                               next_valid_q1;
  logic                               next_sof_q1;
  logic       [       WORD_IDX_W-1:0] next_word_q1;
  logic                               next_uncorr_q1;
  logic       [           INFO_W-1:0] next_info_q1;
  logic                               next_valid_q2;
  logic                               next_sof_q2;
  logic       [       WORD_IDX_W-1:0] next_word_q2;
  logic                               next_uncorr_q2;
  logic       [           INFO_W-1:0] next_info_q2;
  logic       [       PAIR_WORDS-1:0] keystream_valid;
  logic       [PAIR_WORDS*INFO_W-1:0] keystream_q1;
  logic       [           INFO_W-1:0] descrambled;
  logic       [           INFO_W-1:0] next_descrambled;

  logic                               frame_word0;
  logic                               frame_word1;
  logic                               frame_word1_next;
  logic       [      GCC_WORD1_W-1:0] word1_gcc;
  logic       [     OH_GCC_CNT_W-1:0] gcc_count_field;
  logic       [      GCC_COUNT_W-1:0] gcc_count_clamped;
  logic       [      GCC_COUNT_W-1:0] gcc_count_frame;
  logic                               overhead_valid_q3;
  logic       [          OH_FC_W-1:0] frame_counter_q3;
  // The marker, the upper BDI bits and the reserved mode ID bits are ignored on receive
  /* verilator lint_off UNUSEDSIGNAL */
  oh_word0_t                          word0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               bypass_mismatch_q3;
  logic                               bdi_q3;
  logic       [         OH_BEI_W-1:0] bei_q3;
  logic                               in_frame_q;
  logic                               lock_start;
  logic                               reference_lost_q;
  logic       [          OH_FC_W-1:0] last_counter_q;
  logic       [       MISMATCH_W-1:0] mismatch_run_q;
  logic       [       MISMATCH_W-1:0] mismatch_run;

  logic       [            GCC_W-1:0] gcc_bits_q3;
  gcc_bytes_t                         gcc_bytes;
  logic       [      GCC_COUNT_W-1:0] gcc_count_q3;
  logic                               gcc_word0_seen_q;
  logic                               gcc_active_q;
  logic       [      GCC_INDEX_W-1:0] gcc_index_q;
  logic                               gcc_write_valid_q;
  logic       [       GCC_BYTE_W-1:0] gcc_write_data_q;
  logic                               gcc_write_drop;

  if (!OH_WORD0_PLACED) begin : g_layout_check
    $error("acf_rx_deframer expects oh_word0_t to follow the OH_*_LSB positions");
  end

  // Stage 1: delete parity and fetch the keystream of both row pairs

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      next_valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= window_deframer_word.valid & ~rx_srst;
      next_valid_q1 <= window_deframer_word.valid & window_deframer_next_word.valid & ~rx_srst;
    end
  end

  always_ff @(posedge clk) begin
    if (window_deframer_word.valid) begin
      sof_q1 <= window_deframer_word.sof;
      word_q1 <= window_deframer_word.word;
      uncorr_q1 <= window_deframer_word.uncorr;
      info_q1 <= {
        window_deframer_word.data[ROW_W+:ROW_INFO_W], window_deframer_word.data[0+:ROW_INFO_W]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (window_deframer_next_word.valid) begin
      next_sof_q1 <= window_deframer_next_word.sof;
      next_word_q1 <= window_deframer_next_word.word;
      next_uncorr_q1 <= window_deframer_next_word.uncorr;
      next_info_q1 <= {
        window_deframer_next_word.data[ROW_W+:ROW_INFO_W],
        window_deframer_next_word.data[0+:ROW_INFO_W]
      };
    end
  end

  assign keystream_valid = {
    window_deframer_word.valid & window_deframer_next_word.valid, window_deframer_word.valid
  };

  acf_scrambler #(
      .WORDS(PAIR_WORDS)
  ) u_scrambler (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (rx_srst),
      .word_valid  (keystream_valid),
      .word_start  (window_deframer_word.sof),
      .keystream_q1(keystream_q1)
  );

  // Stage 2: descramble everything but the marker

  always_comb begin
    descrambled = info_q1 ^ keystream_q1[0+:INFO_W];
    if (sof_q1) begin
      descrambled[OH_MARKER_LSB+:OH_MARKER_W] = info_q1[OH_MARKER_LSB+:OH_MARKER_W];
    end
  end

  assign next_descrambled = next_info_q1 ^ keystream_q1[INFO_W+:INFO_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      next_valid_q2 <= 1'b0;
      deframer_ctl_frame_start <= 1'b0;
    end else begin
      valid_q2 <= valid_q1 & ~rx_srst;
      next_valid_q2 <= next_valid_q1 & ~rx_srst;
      deframer_ctl_frame_start <= valid_q1 & sof_q1 & ~rx_srst;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      sof_q2 <= sof_q1;
      word_q2 <= word_q1;
      uncorr_q2 <= uncorr_q1;
      info_q2 <= descrambled;
    end
  end

  always_ff @(posedge clk) begin
    if (next_valid_q1) begin
      next_sof_q2 <= next_sof_q1;
      next_word_q2 <= next_word_q1;
      next_uncorr_q2 <= next_uncorr_q1;
      next_info_q2 <= next_descrambled;
    end
  end

  always_comb begin
    deframer_client_info.valid = valid_q2;
    deframer_client_info.sof = sof_q2;
    deframer_client_info.word = word_q2;
    deframer_client_info.uncorr = uncorr_q2;
    deframer_client_info.info = info_q2;
    deframer_client_next_info.valid = next_valid_q2;
    deframer_client_next_info.sof = next_sof_q2;
    deframer_client_next_info.word = next_word_q2;
    deframer_client_next_info.uncorr = next_uncorr_q2;
    deframer_client_next_info.info = next_info_q2;
  end

  // Stage 3: capture the overhead of words 0 and 1

  // Word 1 follows word 0 in the next cycle or arrives beside it in a pair
  assign frame_word0 = valid_q2 & sof_q2 & ~rx_srst;
  assign frame_word1_next = frame_word0 & next_valid_q2 & (next_word_q2 == WORD_IDX_W'(1));
  assign frame_word1 = frame_word1_next |
      (valid_q2 & gcc_word0_seen_q & (word_q2 == WORD_IDX_W'(1)) & ~rx_srst);
  assign word1_gcc = frame_word1_next ? next_info_q2[GCC_WORD1_W-1:0] : info_q2[GCC_WORD1_W-1:0];
  assign word0 = info_q2;
  assign gcc_count_field = word0.gcc_count;

  // Clamp the GCC count
  always_comb begin
    if (gcc_count_field > OH_GCC_CNT_W'(GCC_BYTES_PER_FRAME)) begin
      gcc_count_clamped = GCC_COUNT_W'(GCC_BYTES_PER_FRAME);
    end else begin
      gcc_count_clamped = GCC_COUNT_W'(gcc_count_field);
    end
  end

  assign gcc_count_frame = frame_word0 ? gcc_count_clamped : gcc_count_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overhead_valid_q3 <= 1'b0;
    end else begin
      overhead_valid_q3 <= frame_word0;
    end
  end

  // Judge the bypass flag in the frame start cycle, before the receive shadow
  // loads, against the value that the output merge took for this frame.
  always_ff @(posedge clk) begin
    if (frame_word0) begin
      frame_counter_q3 <= word0.frame_counter;
      bypass_mismatch_q3 <= word0.mode_id.fec_bypass != ctl_deframer_fec_bypass;
      bdi_q3 <= word0.bdi[0];
      bei_q3 <= word0.bei;
    end
  end

  // Keep the GCC count and bytes
  always_ff @(posedge clk) begin
    if (frame_word0) begin
      gcc_count_q3 <= gcc_count_clamped;
      gcc_bits_q3[GCC_WORD0_W-1:0] <= word0.gcc;
    end
    if (frame_word1) begin
      gcc_bits_q3[GCC_W-1:GCC_WORD0_W] <= word1_gcc;
    end
  end

  // Stage 4: judge the frame

  // Find the lock. The flop resets high, because rst_n forgets the reference itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b1;
    end else begin
      in_frame_q <= align_deframer_in_frame;
    end
  end

  assign lock_start = align_deframer_in_frame & ~in_frame_q;

  // Forget the reference frame at each lock. Loss of frame does not forget it,
  // because frames that start before the flush still belong to the old lock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_lost_q <= 1'b1;
    end else if (rx_srst || lock_start) begin
      reference_lost_q <= 1'b1;
    end else if (overhead_valid_q3) begin
      reference_lost_q <= 1'b0;
    end
  end

  // Count frame counter mismatches in a row
  always_comb begin
    if (frame_counter_q3 == last_counter_q + 1'b1) begin
      mismatch_run = '0;
    end else if (mismatch_run_q == MISMATCH_W'(LOMF_MISMATCHES)) begin
      mismatch_run = mismatch_run_q;
    end else begin
      mismatch_run = mismatch_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_counter_q <= '0;
      mismatch_run_q <= '0;
      deframer_ctl_lomf <= 1'b0;
      deframer_ctl_rx_bdi <= 1'b0;
    end else if (rx_srst || !align_deframer_in_frame) begin
      last_counter_q <= '0;
      mismatch_run_q <= '0;
      deframer_ctl_lomf <= 1'b0;
      deframer_ctl_rx_bdi <= 1'b0;
    end else if (overhead_valid_q3) begin
      last_counter_q <= frame_counter_q3;
      deframer_ctl_rx_bdi <= bdi_q3;
      if (reference_lost_q) begin
        mismatch_run_q <= '0;
        deframer_ctl_lomf <= 1'b0;
      end else begin
        mismatch_run_q <= mismatch_run;
        if (mismatch_run == '0) begin
          deframer_ctl_lomf <= 1'b0;
        end else if (mismatch_run == MISMATCH_W'(LOMF_MISMATCHES)) begin
          deframer_ctl_lomf <= 1'b1;
        end
      end
    end
  end

  // Report BEI and the bypass check once per frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deframer_ctl_bei_valid <= 1'b0;
      deframer_ctl_mode_mismatch <= 1'b0;
    end else begin
      deframer_ctl_bei_valid <= overhead_valid_q3 & ~rx_srst;
      deframer_ctl_mode_mismatch <= overhead_valid_q3 & ~rx_srst & bypass_mismatch_q3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deframer_ctl_bei <= '0;
    end else if (rx_srst) begin
      deframer_ctl_bei <= '0;
    end else if (overhead_valid_q3) begin
      deframer_ctl_bei <= bei_q3;
    end
  end

  // Decide the channelization straight from word 0, because in a catch-up
  // word 3 leaves the deframer in the cycle after word 0.
  acf_chan_track u_chan_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .srst            (rx_srst),
      .frame_valid     (frame_word0),
      .frame_first     (reference_lost_q),
      .frame_cur_chan  (word0.mode_id.cur_chan),
      .frame_ann_valid (word0.mode_id.ann_valid),
      .frame_ann_chan  (word0.mode_id.ann_chan),
      .frame_ann_fc    (word0.mode_id.ann_fc),
      .frame_multiframe(word0.frame_counter[MULTIFRAME_W-1:0]),
      .chan_q          (deframer_client_chan)
  );

  assign deframer_ctl_chan = deframer_client_chan;

  // GCC bytes: one per cycle into the FIFO, starting after word 1

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcc_word0_seen_q <= 1'b0;
      gcc_active_q <= 1'b0;
      gcc_index_q <= '0;
    end else if (rx_srst) begin
      gcc_word0_seen_q <= 1'b0;
      gcc_active_q <= 1'b0;
      gcc_index_q <= '0;
    end else if (frame_word1) begin
      gcc_word0_seen_q <= 1'b0;
      gcc_active_q <= gcc_count_frame != '0;
      gcc_index_q <= '0;
    end else if (frame_word0) begin
      gcc_word0_seen_q <= 1'b1;
      gcc_active_q <= 1'b0;
    end else if (gcc_active_q) begin
      gcc_index_q <= gcc_index_q + 1'b1;
      if (GCC_COUNT_W'(gcc_index_q) + 1'b1 == gcc_count_q3) begin
        gcc_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcc_write_valid_q <= 1'b0;
    end else begin
      gcc_write_valid_q <= gcc_active_q & ~frame_word0 & ~rx_srst;
    end
  end

  assign gcc_bytes = gcc_bits_q3;

  always_ff @(posedge clk) begin
    if (gcc_active_q) begin
      gcc_write_data_q <= gcc_bytes[gcc_index_q];
    end
  end

  acf_gcc_rx_fifo u_gcc_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (rx_srst),
      .write_valid (gcc_write_valid_q),
      .write_data  (gcc_write_data_q),
      .write_drop  (gcc_write_drop),
      .m_gcc_tvalid(m_gcc_tvalid),
      .m_gcc_tdata (m_gcc_tdata),
      .m_gcc_tready(m_gcc_tready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deframer_ctl_gcc_drop <= 1'b0;
    end else begin
      deframer_ctl_gcc_drop <= gcc_write_drop;
    end
  end

endmodule
