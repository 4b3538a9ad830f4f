// Transmit framer

module acf_tx_framer
  import acf_pkg::*;
  import acf_overhead_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      tx_srst,
    input  tx_info_t                  client_framer_info,
    input  logic                      s_gcc_tvalid,
    input  logic     [GCC_BYTE_W-1:0] s_gcc_tdata,
    output logic                      s_gcc_tready,
    input  logic                      ctl_framer_bdi,
    input  logic     [  OH_BEI_W-1:0] ctl_framer_bei,
    output logic                      framer_ctl_bei_take,
    output tx_info_t                  framer_encoder_info
);

  logic                         frame_start;
  logic                         valid_q1;
  logic                         sof_q1;
  logic       [ WORD_IDX_W-1:0] word_q1;
  tx_mode_t                     mode_q1;
  logic       [     INFO_W-1:0] info_q1;
  logic                         valid_q2;
  logic                         sof_q2;
  logic       [ WORD_IDX_W-1:0] word_q2;
  tx_mode_t                     mode_q2;
  logic       [     INFO_W-1:0] info_q2;
  logic       [     INFO_W-1:0] keystream_q1;
  logic       [    OH_FC_W-1:0] frame_counter_q;
  logic       [    OH_FC_W-1:0] frame_counter_q1;
  logic                         bdi_q1;
  logic       [   OH_BEI_W-1:0] bei_q1;
  gcc_bytes_t                   gcc_bytes_q1;
  logic       [GCC_COUNT_W-1:0] gcc_count_q1;

  mode_id_t                     mode_id;
  logic       [      GCC_W-1:0] gcc_bits;
  oh_word0_t                    word0;
  logic       [     INFO_W-1:0] overhead;
  logic       [     INFO_W-1:0] payload_mask;
  logic       [     INFO_W-1:0] scrambled;

  if (!OH_WORD0_PLACED) begin : g_layout_check
    $error("acf_tx_framer expects oh_word0_t to follow the OH_*_LSB positions");
  end

  // Stage 1: register the word and its keystream

  assign frame_start = client_framer_info.valid & client_framer_info.sof & ~tx_srst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= client_framer_info.valid & ~tx_srst;
    end
  end

  always_ff @(posedge clk) begin
    if (client_framer_info.valid) begin
      sof_q1  <= client_framer_info.sof;
      word_q1 <= client_framer_info.word;
      mode_q1 <= client_framer_info.mode;
      info_q1 <= client_framer_info.info;
    end
  end

  acf_scrambler u_scrambler (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (tx_srst),
      .word_valid  (client_framer_info.valid),
      .word_start  (client_framer_info.sof),
      .keystream_q1(keystream_q1)
  );

  // Count frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_counter_q <= '0;
    end else if (tx_srst) begin
      frame_counter_q <= '0;
    end else if (frame_start) begin
      frame_counter_q <= frame_counter_q + 1'b1;
    end
  end

  // Sample the frame fields at word 0
  always_ff @(posedge clk) begin
    if (frame_start) begin
      frame_counter_q1 <= frame_counter_q;
      bdi_q1 <= ctl_framer_bdi;
      bei_q1 <= ctl_framer_bei;
    end
  end

  // Mark the BEI take for the control unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framer_ctl_bei_take <= 1'b0;
    end else begin
      framer_ctl_bei_take <= frame_start;
    end
  end

  // Snapshot the GCC bytes at word 0
  acf_gcc_tx_buffer u_gcc_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (tx_srst),
      .s_gcc_tvalid  (s_gcc_tvalid),
      .s_gcc_tdata   (s_gcc_tdata),
      .s_gcc_tready  (s_gcc_tready),
      .frame_snapshot(frame_start),
      .frame_bytes_q1(gcc_bytes_q1),
      .frame_count_q1(gcc_count_q1)
  );

  // Stage 2: insert the overhead and scramble

  // Build the mode ID
  always_comb begin
    mode_id = '0;
    mode_id.cur_chan = mode_q1.cur_chan;
    mode_id.fec_bypass = mode_q1.fec_bypass;
    mode_id.ann_valid = mode_q1.ann_valid;
    if (mode_q1.ann_valid) begin
      mode_id.ann_chan = mode_q1.ann_chan;
      mode_id.ann_fc   = frame_counter_q1[MULTIFRAME_W-1:0] + MULTIFRAME_W'(mode_q1.ann_left);
    end
  end

  assign gcc_bits = gcc_bytes_q1;

  // Fill the fields of word 0
  always_comb begin
    word0               = '0;
    word0.frame_counter = frame_counter_q1;
    word0.mode_id       = mode_id;
    word0.bdi           = OH_BDI_W'(bdi_q1);
    word0.bei           = bei_q1;
    word0.gcc_count     = OH_GCC_CNT_W'(gcc_count_q1);
    word0.gcc           = gcc_bits[GCC_WORD0_W-1:0];
  end

  // Place the overhead of words 0 and 1
  always_comb begin
    overhead = '0;
    if (word_q1 == '0) begin
      overhead = word0;
    end else if (word_q1 == WORD_IDX_W'(1)) begin
      overhead[GCC_WORD1_W-1:0] = gcc_bits[GCC_W-1:GCC_WORD0_W];
    end
  end

  // Clear the overhead positions of the client word
  always_comb begin
    payload_mask = '1;
    if (word_q1 < WORD_IDX_W'(OH_LAST_WORD)) begin
      payload_mask = '0;
    end else if (word_q1 == WORD_IDX_W'(OH_LAST_WORD)) begin
      payload_mask[OH_LAST_WORD_BITS-1:0] = '0;
    end
  end

  // Scramble everything but the marker
  always_comb begin
    scrambled = ((info_q1 & payload_mask) | overhead) ^ keystream_q1;
    if (word_q1 == '0) begin
      scrambled[OH_MARKER_LSB+:OH_MARKER_W] = MARKER;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1 & ~tx_srst;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      sof_q2  <= sof_q1;
      word_q2 <= word_q1;
      mode_q2 <= mode_q1;
      info_q2 <= scrambled;
    end
  end

  always_comb begin
    framer_encoder_info.valid = valid_q2;
    framer_encoder_info.sof   = sof_q2;
    framer_encoder_info.word  = word_q2;
    framer_encoder_info.mode  = mode_q2;
    framer_encoder_info.info  = info_q2;
  end

endmodule
