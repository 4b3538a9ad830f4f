// Staircase encoder testbench

module tb_stc_encoder;

  import acf_pkg::*;
  import acf_model_pkg::*;
  import acf_unit_tb_pkg::*;

  localparam string CASE_DIR = "dv/tests/cases";
  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int MAX_LATENCY = 32;

  typedef struct {
    tx_info_t info;
    line_t    expected;
    int       frame;
    longint   cycle;
  } word_item_t;

  logic clk;
  logic rst_n;
  logic tx_srst;
  tx_info_t framer_encoder_info;
  line_word_t encoder_line_word;

  acf_stc_encoder dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .tx_srst            (tx_srst),
      .framer_encoder_info(framer_encoder_info),
      .encoder_line_word  (encoder_line_word)
  );

  acf_unit_report report;
  acf_unit_random rng;
  acf_bch bch;
  acf_tx_model tx;
  word_item_t pending[$];
  word_item_t flight[$];
  longint cycle;
  int latency;
  int frames_sent;
  int bypass_frames;
  int words_checked;

  acf_unit_clock #(
      .BENCH("tb_stc_encoder"),
      .LIMIT(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  function automatic tx_mode_t mode_of(mode_id_t mode_id);
    tx_mode_t mode;
    mode.fec_bypass = mode_id.fec_bypass;
    mode.cur_chan   = mode_id.cur_chan;
    mode.ann_valid  = mode_id.ann_valid;
    mode.ann_chan   = mode_id.ann_chan;
    mode.ann_left   = 2'(rng.next());
    return mode;
  endfunction

  // Queue one frame of information words with its expected line words
  function automatic void queue_words(const ref frame_info_t info, const ref frame_words_t words,
                                      input tx_mode_t mode);
    word_item_t item;
    for (int k = 0; k < WORDS_PER_FRAME; k++) begin
      item.info.valid = 1'b1;
      item.info.sof = k == 0;
      item.info.word = WORD_IDX_W'(k);
      item.info.mode = mode;
      item.info.info = info[k];
      item.expected = words[k];
      item.frame = frames_sent;
      item.cycle = 0;
      pending.push_back(item);
    end
    frames_sent++;
    if (mode.fec_bypass) bypass_frames++;
  endfunction

  // Build a random frame through the transmit model
  function automatic void queue_model_frame(bit bypass);
    acf_tx_frame  frame;
    frame_info_t  info;
    frame_words_t words;
    frame = new();
    frame.counter = rng.next();
    frame.mode = mode_id_t'(16'(rng.next()));
    frame.mode.fec_bypass = bypass;
    frame.bdi = rng.next() % 2 == 1;
    frame.bei = 16'(rng.next());
    frame.gcc_count = rng.range(0, GCC_BYTES_PER_FRAME);
    foreach (frame.gcc[n]) frame.gcc[n] = 8'(rng.next());
    foreach (frame.slots[j])
    for (int w = 0; w < CLIENT_W / 32; w++) frame.slots[j][32*w+:32] = rng.next();

    // Scramble as the framer does, then encode
    tx.frame_info(frame, info);
    foreach (info[k]) info[k] ^= tx.scramble_mask[k];
    tx.encode_frame(frame, words);
    queue_words(info, words, mode_of(frame.mode));
  endfunction

  // Queue the two galois staircase blocks, which start from B_(-1) zero
  function automatic void queue_galois_blocks();
    block_t blocks[2];
    frame_info_t info;
    frame_words_t words;
    read_stc_blocks({CASE_DIR, "/stc_blocks.hex"}, "tb_stc_encoder", blocks);
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < WORDS_PER_FRAME; k++) begin
        info[k]  = {blocks[b][2*k+1][ROW_INFO_W-1:0], blocks[b][2*k][ROW_INFO_W-1:0]};
        words[k] = {blocks[b][2*k+1], blocks[b][2*k]};
      end
      queue_words(info, words, '0);
    end

    // Continue the model from B_1 as sent
    for (int r = 0; r < ROW_W; r++)
    for (int i = 0; i < ROW_W; i++) tx.previous_cols[r][i] = blocks[1][i][r];
  endfunction

  // Compare the output word with the oldest word in flight
  function automatic void check_output();
    word_item_t item;
    if (!encoder_line_word.valid) return;
    if (flight.size() == 0) begin
      report.check(1'b0, $sformatf(
                   "cycle %0d: line word %0d with no information word in flight",
                   cycle,
                   encoder_line_word.word
                   ));
      return;
    end
    item = flight.pop_front();
    if (latency < 0) begin
      latency = int'(cycle - item.cycle);
      report.note($sformatf("encoder latency %0d cycles", latency));
      report.check(latency <= MAX_LATENCY, $sformatf(
                   "encoder latency %0d above %0d", latency, MAX_LATENCY));
    end
    report.check(int'(cycle - item.cycle) == latency, $sformatf(
                 "cycle %0d: frame %0d word %0d after %0d cycles, expected %0d",
                 cycle,
                 item.frame,
                 item.info.word,
                 cycle - item.cycle,
                 latency
                 ));
    report.check(encoder_line_word.sof == item.info.sof && encoder_line_word.word == item.info.word,
                 $sformatf(
                 "cycle %0d: frame %0d word %0d came out as word %0d sof %b",
                 cycle,
                 item.frame,
                 item.info.word,
                 encoder_line_word.word,
                 encoder_line_word.sof
                 ));
    if (encoder_line_word.data != item.expected) begin
      line_t diff;
      diff = encoder_line_word.data ^ item.expected;
      report.check(1'b0, $sformatf(
                   "cycle %0d: frame %0d word %0d bypass %b, %0d bits differ (info %0d, parity %0d)",
                   cycle,
                   item.frame,
                   item.info.word,
                   item.info.mode.fec_bypass,
                   $countones(
                       diff
                   ),
                   $countones(
                       {diff[ROW_W+:ROW_INFO_W], diff[0+:ROW_INFO_W]}
                   ),
                   $countones(
                       {diff[ROW_W+ROW_INFO_W+:ROW_PAR_W], diff[ROW_INFO_W+:ROW_PAR_W]}
                   )
                   ));
    end else begin
      report.check(1'b1, "");
    end
    words_checked++;
  endfunction

  // Check, then drive one cycle
  task automatic step(bit reset_path, bit reset_all = 1'b0);
    @(negedge clk);
    check_output();
    rst_n <= !reset_all;
    if (reset_path || reset_all) begin
      tx_srst <= 1'b1;
      framer_encoder_info <= '0;
      flight.delete();
    end else begin
      tx_srst <= 1'b0;
      if (pending.size() != 0) begin
        word_item_t item;
        item = pending.pop_front();
        item.cycle = cycle;
        framer_encoder_info <= item.info;
        flight.push_back(item);
      end else begin
        framer_encoder_info <= '0;
      end
    end
  endtask

  task automatic run_pending();
    while (pending.size() != 0) step(1'b0);
  endtask

  task automatic drain();
    repeat (MAX_LATENCY + 2) step(1'b0);
    report.check(flight.size() == 0, $sformatf("%0d information words never came out", flight.size()
                 ));
  endtask

  // Frames with bypass patterns
  task automatic run_frames(int count);
    bit bypass_pattern[$] = '{0, 0, 1, 0, 1, 1, 0};
    for (int f = 0; f < count; f++) begin
      queue_model_frame(f < bypass_pattern.size() ? bypass_pattern[f] : rng.percent(30));
      run_pending();
    end
  endtask

  // Soft reset in the middle of a frame, then restart from B_(-1) zero
  task automatic run_soft_reset(int frames_after);
    int stop_word;
    stop_word = rng.range(1, WORDS_PER_FRAME - 2);
    queue_model_frame(1'b0);
    repeat (stop_word) step(1'b0);
    report.note($sformatf("soft reset at word %0d of frame %0d", stop_word, frames_sent - 1));
    pending.delete();
    repeat (rng.range(1, 6)) step(1'b1);
    tx.restart();
    run_frames(frames_after);
  endtask

  // Pulse rst_n in the middle of a frame, then send a frame in the first cycle after it
  task automatic run_hard_reset(int frames_after);
    int stop_word;
    stop_word = rng.range(1, WORDS_PER_FRAME - 2);
    queue_model_frame(1'b1);
    repeat (stop_word) step(1'b0);
    report.note($sformatf("rst_n at word %0d of frame %0d", stop_word, frames_sent - 1));
    pending.delete();
    repeat (rng.range(1, 4)) step(1'b0, 1'b1);
    tx.restart();
    run_frames(frames_after);
  endtask

  initial begin
    int seed;
    string test;
    report = new("tb_stc_encoder");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "model";
    rng = new(seed);
    latency = -1;
    frames_sent = 0;
    bypass_frames = 0;
    words_checked = 0;
    rst_n = 1'b0;
    tx_srst = 1'b0;
    framer_encoder_info = '0;
    report.note($sformatf("test %s, seed %0d, building code tables", test, seed));
    bch = new();
    tx  = new(bch);

    // Leave reset
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) step(1'b0);

    case (test)
      "model": begin
        run_frames(30);
        report.note($sformatf("%0d frames checked, starting soft reset case", frames_sent));
        run_soft_reset(8);
        run_hard_reset(3);
      end
      "galois": begin
        queue_galois_blocks();
        run_pending();
        report.note("galois blocks B_0 and B_1 sent, continuing with model frames");
        run_frames(3);
      end
      default: $fatal(1, "tb_stc_encoder: unknown test %s", test);
    endcase
    drain();
    report.note($sformatf(
                "%0d frames sent, %0d in bypass, %0d line words checked",
                frames_sent,
                bypass_frames,
                words_checked
                ));
    report.finish();
  end

endmodule
