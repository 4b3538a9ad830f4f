// End-to-end tests of the whole block

  localparam int CATCHUP_GAIN = 18;
  localparam int SETTLE_MARGIN = 4;
  localparam int MODE_POLL_FRAMES = 2;
  // Frames a random step may wait beyond the limits of its own waits: one for each of the
  // three rounds of wait_frames to the transmit phase, one for a reset hold and two for the
  // register accesses
  localparam int WATCHDOG_MARGIN_FRAMES = 6;
  localparam int FINAL_LIMIT_FRAMES = 12;
  // Output phase of the final settle, then settle, output phase, traffic stop and transmit
  // finish of finish_top
  localparam int FINISH_FRAMES = 4 + 10 + 4 + 2 + 1;
  localparam int EPOCH_TEST_W = 4;

  acf_tb_top_scenario step;
  int highest_w;
  bit words_intact;
  int gcc_backlog_peak;
  int feedback_lomf_frames;

  function automatic void init_e2e_tests();
    step = top_env.scenario;
    highest_w = 0;
    words_intact = 1'b1;
  endfunction

  function automatic logic [31:0] rx_cfg_of(acf_tb_top_scenario next);
    return {28'h0, next.rx_bypass, 3'(next.w)};
  endfunction

  function automatic logic [31:0] tx_cfg_of(acf_tb_top_scenario next);
    return {29'h0, next.tx_bypass, 2'(next.chan)};
  endfunction

  // Note what a step does to the client words, for the final comparison with s_client
  function automatic void track_step(acf_tb_top_scenario next);
    if (next.w > highest_w) highest_w = next.w;
    if (next.tx_bypass && !next.rx_bypass) words_intact = 1'b0;
    if (next.rx_bypass && (next.ratio_code != 0 || next.high_ratio || next.burst_length != 0))
      words_intact = 1'b0;
  endfunction

  // Traffic, GCC and channel settings of a step
  task automatic apply_step(acf_tb_top_scenario next);
    apply_scenario(next);
    env.report.note(next.describe_top());
    set_error_ratio(next.error_ratio());
    env.gcc.budget = next.gcc_length;
    track_step(next);
  endtask

  // Lock the receiver on the transmitter with the first step, which may be in bypass
  task automatic start_top(acf_tb_top_scenario first);
    env.tx_reset(1'b1);
    rx_reset(1'b1);
    env.apb.write(REG_RX_CFG, rx_cfg_of(first));
    env.apb.write(REG_ALIGN_CFG, ALIGN_CFG_RESET);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    line.channel.offset = first.offset;
    apply_step(first);
    set_dests(first.chan);
    rx_env.predicting = 1'b1;
    rx_reset(1'b0);
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.tx_start(2'(first.chan), first.tx_bypass);
    rx_env.read_counters();
    rx_env.scoreboard.latency_w = first.w;
  endtask

  // Wait for output frames and read the receive counters at a quiet point of the frame
  task automatic settle(int frames, int limit_frames);
    wait_output_frames(frames, limit_frames * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
  endtask

  // Compare everything, then replay the transmit line against the transmit model
  task automatic finish_top(int tail_frames, bit check_tx = 1'b1);
    int drops;
    set_error_ratio(0.0);
    settle(tail_frames, tail_frames + 8);
    env.gcc_sink.ready_percent = 100;
    stop_traffic(drops);
    rx_env.check_counters();

    // Compare with s_client only where the block must deliver the words as sent
    if (!words_intact)
      env.report.note("client words changed by bypass on purpose, compared with the model only");
    else if (rx_env.predictor.uncorr_frames >= rx_env.predictor.frames_out.size())
      env.report.note("every output frame is uncorrectable, client words compared with the model only");
    else rx_env.check_end_to_end(1'b0, drops);
    if (words_intact && rx_env.predictor.uncorr_frames == 0) rx_env.check_gcc_end_to_end();
    else env.report.note("GCC bytes compared with the model only");

    if (highest_w > rx_env.scoreboard.latency_w) rx_env.scoreboard.latency_w = highest_w;
    report_latency();
    env.report.note($sformatf(
                    "%0d line errors, %0d burst bits, %0d uncorrectable frames, scenario coverage %.1f%%",
                    line.channel.errors, line.burst_bits, rx_env.predictor.uncorr_frames,
                    step.top_cg.get_inst_coverage()));
    if (check_tx) begin
      env.tx_finish();
    end else begin
      env.report.note("transmit line not replayed, BDI and BEI checked alone");
      env.scoreboard.check_feedback_only(vif.cycle - 1);
    end
    check_feedback();
  endtask

  // The transmit check compares BDI and BEI of every sent frame with the prediction. Require
  // that it had frames to compare.
  function automatic void check_feedback();
    feedback_lomf_frames = env.scoreboard.feedback_lomf_frames;
    env.report.check(env.scoreboard.feedback_checked > 0, $sformatf(
                     "BDI and BEI checked in %0d transmitted frames", env.scoreboard.feedback_checked));
  endfunction

  // Require the steady port latency of one W over a few frames
  task automatic check_settled_latency(int w, int frames);
    int wrong_before;
    wrong_before = rx_env.scoreboard.latency_wrong;
    rx_env.scoreboard.latency_w = w;
    rx_env.scoreboard.check_latency = 1'b1;
    settle(frames, frames + 4);
    rx_env.scoreboard.check_latency = 1'b0;
    env.report.check(rx_env.scoreboard.latency_wrong == wrong_before, $sformatf(
                     "W %0d settled: %0d client words off the latency 320 W + %0d", w,
                     rx_env.scoreboard.latency_wrong - wrong_before, PORT_LAT_BASE));
  endtask

  // Frames of output until a change of W has settled
  function automatic int settle_frames(int from, int to);
    if (to < from) return (FRAME_WORDS * (from - to) + CATCHUP_GAIN - 1) / CATCHUP_GAIN + SETTLE_MARGIN;
    return to - from + SETTLE_MARGIN;
  endfunction

  // Output frames until the latency reaches the last W, from the highest and lowest windows
  // that can still be in the output: catch-up at 18 cycles a frame, or growth of one block a
  // frame
  function automatic int final_settle_frames(int peak_w, int low_w, int last_w);
    int frames;
    frames = SETTLE_MARGIN;
    if (peak_w > last_w && settle_frames(peak_w, last_w) > frames) frames = settle_frames(peak_w, last_w);
    if (low_w < last_w && settle_frames(low_w, last_w) > frames) frames = settle_frames(low_w, last_w);
    return frames;
  endfunction

  // Limits of the waits of the first random step: transmit start, lock and first output
  function automatic int first_step_frames(acf_tb_top_scenario first);
    return first.w + 8 + 4 + WATCHDOG_MARGIN_FRAMES;
  endfunction

  // Limits of the waits of a later random step: change and reset frames, reset hold, its own
  // frames and the settle after it
  function automatic int random_step_frames(acf_tb_top_scenario next);
    int lead;
    lead = next.reset_frame > next.change_frame ? next.reset_frame : next.change_frame;
    return lead + next.frames + next.w + 10 + 4 + WATCHDOG_MARGIN_FRAMES;
  endfunction

  // Change W in mid-stream through a list of windows
  task automatic test_rx_w_sequence(int windows[$], int code);
    int window;
    int frames;
    frames = 8;
    for (int i = 1; i < windows.size(); i++) frames += settle_frames(windows[i-1], windows[i]) + 4;
    watchdog_cycles = (frames + windows[0] + 24) * FRAME_WORDS;
    window = windows[0];
    if (step.randomize() with {
          w == window;
          ratio_code == code;
          burst_length == 0;
          gcc_overflow == 0;
          tx_bypass == 0;
          rx_bypass == 0;
          high_ratio == 0;
          reset_kind == RESET_NONE;
        } == 0)
      env.abort("scenario constraints failed");
    start_top(step);
    foreach (windows[i]) if (windows[i] > highest_w) highest_w = windows[i];
    rx_env.scoreboard.latency_w = highest_w;
    settle(3, windows[0] + 8);
    check_settled_latency(windows[0], 2);

    for (int i = 1; i < windows.size(); i++) begin
      int catchup_before;
      int expected;
      catchup_before = rx_env.predictor.model.core.catchup_frames;
      env.apb.write(REG_RX_CFG, 32'(windows[i]));
      env.report.note($sformatf("W changed from %0d to %0d in cycle %0d", windows[i-1], windows[i],
                                vif.cycle));
      settle(settle_frames(windows[i-1], windows[i]), settle_frames(windows[i-1], windows[i]) + 8);
      check_settled_latency(windows[i], 2);

      // A decrease gains 18 cycles a frame until the whole 320 cycles a block are made up
      expected = 0;
      if (windows[i] < windows[i-1])
        expected = (FRAME_WORDS * (windows[i-1] - windows[i]) + CATCHUP_GAIN - 1) / CATCHUP_GAIN;
      env.report.check(rx_env.predictor.model.core.catchup_frames - catchup_before == expected,
                       $sformatf("W %0d to %0d: the model caught up in %0d frames, expected %0d",
                                 windows[i-1], windows[i],
                                 rx_env.predictor.model.core.catchup_frames - catchup_before,
                                 expected));
    end
    finish_top(2, 1'b0);
  endtask

  // Random W changes under errors, each change before the last has settled
  task automatic test_rx_w_random();
    int windows[$];
    int frames;
    int window;
    windows.push_back(W_MIN + line_random.below(W_MAX - W_MIN + 1));
    for (int i = 0; i < 4; i++) windows.push_back(W_MIN + line_random.below(W_MAX - W_MIN + 1));
    watchdog_cycles = 200 * FRAME_WORDS;
    window = windows[0];
    if (step.randomize() with {
          w == window;
          ratio_code == 1;
          burst_length == 0;
          gcc_overflow == 0;
          tx_bypass == 0;
          rx_bypass == 0;
          high_ratio == 0;
          reset_kind == RESET_NONE;
        } == 0)
      env.abort("scenario constraints failed");
    start_top(step);
    foreach (windows[i]) if (windows[i] > highest_w) highest_w = windows[i];
    rx_env.scoreboard.latency_w = highest_w;
    settle(3, windows[0] + 8);
    for (int i = 1; i < windows.size(); i++) begin
      frames = 1 + line_random.below(12);
      env.apb.write(REG_RX_CFG, 32'(windows[i]));
      env.report.note($sformatf("W changed from %0d to %0d in cycle %0d, next change after %0d frames",
                                windows[i-1], windows[i], vif.cycle, frames));
      settle(frames, frames + 8);
    end
    settle(settle_frames(W_MAX, W_MIN), settle_frames(W_MAX, W_MIN) + 8);
    check_settled_latency(windows[$], 2);
    finish_top(2, 1'b0);
  endtask

  // Random errors at 4e-3, beyond what the code corrects in every frame
  task automatic test_rx_ratio_high(int w);
    int window;
    window = w;
    watchdog_cycles = (14 + w + 12) * FRAME_WORDS;
    if (step.randomize() with {
          w == window;
          high_ratio == 1;
          burst_length == 0;
          gcc_overflow == 0;
          tx_bypass == 0;
          rx_bypass == 0;
          reset_kind == RESET_NONE;
        } == 0)
      env.abort("scenario constraints failed");
    start_top(step);
    rx_env.scoreboard.check_latency = 1'b1;
    rx_env.predictor.keep_history = 1'b1;
    env.wait_frames(2);
    settle(1, w + 6);
    settle(5, 7);
    finish_top(1);
    check_history_latency(w);
    env.report.note($sformatf("model at 4e-3 and W %0d: %0d corrected bits, %0d uncorrectable frames",
                              w, rx_env.predictor.corrected_bits, rx_env.predictor.uncorr_frames));
  endtask

  // Port latency of every delivered word, also the ones flagged uncorrectable, which the
  // scoreboard leaves out. The model cycles are those of m_client, which were compared.
  function automatic void check_history_latency(int w);
    int low;
    int high;
    int wrong;
    low = 1 << 30;
    high = 0;
    wrong = 0;
    foreach (rx_env.predictor.history[i]) begin
      client_record_t record;
      longint rx_cycle;
      int offset;
      int latency;
      record = rx_env.predictor.history[i];
      if (!rx_env.predictor.word_rx_cycle(record, rx_cycle, offset)) begin
        wrong++;
        continue;
      end
      latency = int'(record.cycle - rx_cycle);
      if (latency < low) low = latency;
      if (latency > high) high = latency;
      if (latency != port_latency(w, record.slot, offset)) begin
        wrong++;
        if (wrong <= 2)
          rx_env.scoreboard.record_failure(record.cycle, $sformatf(
                                           "slot %0d of frame %0d after %0d cycles", record.slot,
                                           record.counter, port_latency(w, record.slot, offset)),
                                           $sformatf("%0d cycles", latency));
      end
    end
    env.report.check(rx_env.predictor.history.size() > 0 && wrong == 0, $sformatf(
                     "%0d of %0d delivered words off the steady latency", wrong,
                     rx_env.predictor.history.size()));
    env.report.note($sformatf("receive latency of all %0d delivered words %0d..%0d cycles",
                              rx_env.predictor.history.size(), low, high));
  endfunction

  // Poll STATUS over output frames and compare MODE_MISMATCH with the flags the model received
  task automatic check_mode_mismatch(bit rx_bypass, string what);
    logic [31:0] value;
    int frames_before;
    int mismatching;
    int matching;
    int reads;
    int reads_set;
    int frame_count;
    frames_before = rx_env.predictor.model.deframer.frames.size();
    env.apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_MODE_MISMATCH);
    reads = 0;
    reads_set = 0;
    repeat (MODE_POLL_FRAMES * FRAME_WORDS / 8) begin
      env.apb.read(REG_STATUS, value);
      reads++;
      if (value[STATUS_MODE_MISMATCH]) reads_set++;
      env.wait_cycles(4);
    end
    mismatching = 0;
    matching = 0;
    frame_count = rx_env.predictor.model.deframer.frames.size();
    for (int i = frames_before; i < frame_count; i++)
    if (rx_env.predictor.model.deframer.frames[i].mode.fec_bypass != rx_bypass) mismatching++;
    else matching++;
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.note($sformatf(
                    "%s: %0d of %0d STATUS reads with MODE_MISMATCH, %0d frames with the other flag, %0d with the same",
                    what, reads_set, reads, mismatching, matching));
    env.report.check(mismatching + matching > 0, $sformatf("%s: no output frame while polling", what));
    if (matching == 0) begin
      env.report.check(reads_set * 10 >= reads * 9, $sformatf(
                       "%s: MODE_MISMATCH in %0d of %0d reads with every frame mismatching", what,
                       reads_set, reads));
      env.report.check(value[IRQ_MODE_MISMATCH], $sformatf(
                       "%s: IRQ_STATUS 0x%08h without the mode mismatch bit", what, value));
    end
    if (mismatching == 0) begin
      env.report.check(reads_set == 0, $sformatf(
                       "%s: MODE_MISMATCH in %0d of %0d reads with no mismatching frame", what,
                       reads_set, reads));
      env.report.check(!value[IRQ_MODE_MISMATCH], $sformatf(
                       "%s: IRQ_STATUS 0x%08h with the mode mismatch bit and no mismatching frame",
                       what, value));
    end
  endtask

  // Bypass on one or both sides in mid-stream, then off again
  task automatic test_rx_bypass(bit tx_side, bit rx_side);
    logic [31:0] value;
    int window;
    watchdog_cycles = 90 * FRAME_WORDS;
    if (step.randomize() with {
          ratio_code == 0;
          high_ratio == 0;
          burst_length == 0;
          gcc_overflow == 0;
          tx_bypass == 0;
          rx_bypass == 0;
          reset_kind == RESET_NONE;
        } == 0)
      env.abort("scenario constraints failed");
    window = step.w;
    start_top(step);
    rx_env.scoreboard.check_latency = 1'b1;
    settle(2, window + 8);
    check_mode_mismatch(1'b0, "before bypass");

    // Bypass on, with the interrupt enabled. With both sides, the receiver goes first and
    // the transmitter waits until the window has drained, so that no frame with zero parity
    // is decoded and delivered.
    env.apb.write(REG_IRQ_MASK, 32'h1 << IRQ_MODE_MISMATCH);
    env.report.note($sformatf("bypass on: TX %0d, RX %0d", tx_side, rx_side));
    if (rx_side) begin
      step.rx_bypass = 1'b1;
      track_step(step);
      env.apb.write(REG_RX_CFG, rx_cfg_of(step));
    end
    if (rx_side && tx_side) settle(window + 3, window + 8);
    if (tx_side) begin
      step.tx_bypass = 1'b1;
      track_step(step);
      env.apb.write(REG_TX_CFG, tx_cfg_of(step));
    end
    settle(window + 4, window + 10);
    check_mode_mismatch(rx_side, "in bypass");
    env.report.check(vif.irq === 1'b1 || tx_side == rx_side, $sformatf(
                     "cycle %0d: irq low with a mode mismatch enabled", vif.cycle));
    env.report.check(vif.irq === 1'b0 || tx_side != rx_side, $sformatf(
                     "cycle %0d: irq high with no mode mismatch", vif.cycle));

    // Bypass off in the opposite order
    env.report.note("bypass off");
    if (tx_side) begin
      step.tx_bypass = 1'b0;
      env.apb.write(REG_TX_CFG, tx_cfg_of(step));
    end
    if (rx_side && tx_side) settle(window + 3, window + 8);
    if (rx_side) begin
      step.rx_bypass = 1'b0;
      env.apb.write(REG_RX_CFG, rx_cfg_of(step));
    end
    settle(window + 4, window + 10);
    check_mode_mismatch(1'b0, "after bypass");
    env.apb.write(REG_IRQ_MASK, 32'h0);
    env.apb.read(REG_STATUS, value);
    env.report.check(!value[STATUS_MODE_MISMATCH], $sformatf(
                     "cycle %0d: STATUS 0x%08h with MODE_MISMATCH after bypass", vif.cycle, value));
    finish_top(1);
  endtask

  // Change the channelization through every ordered pair of modes
  task automatic test_rx_chan_orders();
    int order[$];
    int window;
    order = '{CHAN_1X400, CHAN_2X200, CHAN_4X100, CHAN_1X400, CHAN_4X100, CHAN_2X200, CHAN_1X400};
    watchdog_cycles = (order.size() * 9 + 24) * FRAME_WORDS;
    if (step.randomize() with {
          chan == order[0];
          ratio_code == 1;
          high_ratio == 0;
          burst_length == 0;
          gcc_overflow == 0;
          tx_bypass == 0;
          rx_bypass == 0;
          reset_kind == RESET_NONE;
          frames inside {[4 : 5]};
        } == 0)
      env.abort("scenario constraints failed");
    window = step.w;
    start_top(step);
    rx_env.scoreboard.check_latency = 1'b1;
    settle(2, window + 8);
    for (int i = 1; i < order.size(); i++) begin
      int mode;
      mode = order[i];
      if (step.randomize() with {
            w == window;
            chan == mode;
            ratio_code == 1;
            high_ratio == 0;
            burst_length == 0;
            gcc_overflow == 0;
            tx_bypass == 0;
            rx_bypass == 0;
            reset_kind == RESET_NONE;
            frames inside {[4 : 5]};
          } == 0)
        env.abort("scenario constraints failed");
      apply_step(step);
      set_dests(step.chan);
      env.apb.write(REG_TX_CFG, tx_cfg_of(step));
      env.wait_frames(step.frames);
      settle(1, 4);
    end
    finish_top(3);
  endtask

  // Lock the receiver only after a channelization change was announced, or during it
  task automatic test_rx_chan_late_lock(int hold_frames);
    int window;
    watchdog_cycles = 40 * FRAME_WORDS;
    if (step.randomize() with {
          chan == CHAN_1X400;
          ratio_code == 0;
          high_ratio == 0;
          burst_length == 0;
          gcc_overflow == 0;
          tx_bypass == 0;
          rx_bypass == 0;
          reset_kind == RESET_NONE;
        } == 0)
      env.abort("scenario constraints failed");
    window = step.w;

    // Start the transmitter with the receiver held in reset
    env.tx_reset(1'b1);
    rx_reset(1'b1);
    env.apb.write(REG_RX_CFG, rx_cfg_of(step));
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    line.channel.offset = step.offset;
    apply_step(step);
    env.gcc.budget = -1;
    set_dests(step.chan);
    rx_env.predicting = 1'b1;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.tx_start(CHAN_1X400);
    rx_env.read_counters();
    rx_env.scoreboard.latency_w = window;
    env.wait_frames(2);

    // Announce 4x100G, then release the receiver
    step.chan = CHAN_4X100;
    set_dests(step.chan);
    env.apb.write(REG_TX_CFG, tx_cfg_of(step));
    env.report.note($sformatf("4x100G written in cycle %0d, receiver released after %0d frames",
                              vif.cycle, hold_frames));
    env.wait_frames(hold_frames);
    rx_reset(1'b0);
    rx_env.scoreboard.check_latency = 1'b1;
    settle(4, window + 10);
    finish_top(2);

    // The first delivered frame already uses the channelization sent beside the announcement
    if (rx_env.predictor.model.deframer.frames.size() != 0)
      env.report.check(rx_env.predictor.model.deframer.frames[0].chan == CHAN_4X100, $sformatf(
                       "first frame after lock in channelization %0d, expected 4x100G",
                       rx_env.predictor.model.deframer.frames[0].chan));
    env.report.check(count_dest(3) > 0, "no m_client word on channel 3 after lock on 4x100G");
  endtask

  function automatic int count_dest(int dest);
    int count;
    count = 0;
    foreach (rx_env.scoreboard.out_beats[i]) if (rx_env.scoreboard.out_beats[i].dest == dest) count++;
    return count;
  endfunction

  // Flip one bit of the mode ID of a later transmit frame
  function automatic void flip_mode_bit(int frames_ahead, int field_bit);
    int next_frame;
    int line_bit;
    next_frame = line.frame_counter < 0 ? 0 : line.frame_counter;
    line_bit = line_bit_of(OH_MODE_LSB + field_bit);
    line.add_row_burst(next_frame + frames_ahead, line_bit / int'(ROW_W), line_bit % int'(ROW_W), 1);
    env.report.note($sformatf("mode ID bit %0d flipped in frame %0d", field_bit,
                              next_frame + frames_ahead));
  endfunction

  // Single errors in the mode ID in 4x100G with receive FEC bypass. The transmitter keeps
  // its parity, so that the decoder clears every frame and the words still compare with s_client.
  task automatic test_rx_mode_errors();
    int window;
    int fields[$];
    watchdog_cycles = 48 * FRAME_WORDS;
    if (step.randomize() with {
          chan == CHAN_4X100;
          ratio_code == 0;
          high_ratio == 0;
          burst_length == 0;
          gcc_overflow == 0;
          tx_bypass == 0;
          rx_bypass == 1;
          reset_kind == RESET_NONE;
        } == 0)
      env.abort("scenario constraints failed");
    window = step.w;
    start_top(step);
    rx_env.scoreboard.check_latency = 1'b1;
    settle(2, window + 8);

    // One error in each of the channelization and announcement bits, a frame apart
    fields = '{0, 1, 3, 4, 5, 8, 15};
    foreach (fields[i]) flip_mode_bit(2 + 2 * i, fields[i]);
    settle(2 * fields.size() + 2, 2 * fields.size() + 6);

    // Require every word so far on the channel it was sent on
    env.report.check(count_dest(2) + count_dest(3) > 0, "no word on channels 2 and 3 in 4x100G");
    rx_env.check_end_to_end(1'b1, 0);

    // A change to 2x200G with an error in the middle of its three announcements. The
    // receiver keeps 4x100G until rule 3 switches it two frames late, so the words of those
    // frames go to the old channels and are compared with the model only.
    env.wait_phase(150);
    step.chan = CHAN_2X200;
    flip_mode_bit(2, 3);
    env.apb.write(REG_TX_CFG, tx_cfg_of(step));
    set_dests(step.chan);
    words_intact = 1'b0;
    settle(8, 12);
    finish_top(2);
    check_late_switch(CHAN_2X200, 2);
    env.report.check(line.burst_bits == fields.size() + 1, $sformatf(
                     "%0d mode ID bits flipped, expected %0d", line.burst_bits, fields.size() + 1));
  endtask

  // The first output frame in a new channelization comes a number of frames after the
  // first frame that carries it as CUR_CHAN
  function automatic void check_late_switch(int mode, int frames_late);
    int sent;
    int used;
    sent = -1;
    used = -1;
    foreach (rx_env.predictor.model.deframer.frames[i]) begin
      frame_record_t record;
      record = rx_env.predictor.model.deframer.frames[i];
      if (sent < 0 && record.mode.cur_chan == 2'(mode)) sent = int'(record.counter);
      if (used < 0 && record.chan == mode) used = int'(record.counter);
    end
    env.report.check(sent >= 0 && used == sent + frames_late, $sformatf(
                     "channelization %0d sent from frame %0d, used from frame %0d, expected %0d frames later",
                     mode, sent, used, frames_late));
  endfunction

  // Words for channels that the mode does not carry, across changes
  task automatic test_rx_inactive();
    int window;
    int modes[$];
    watchdog_cycles = 48 * FRAME_WORDS;
    if (step.randomize() with {
          chan == CHAN_2X200;
          ratio_code == 1;
          high_ratio == 0;
          burst_length == 0;
          gcc_overflow == 0;
          tx_bypass == 0;
          rx_bypass == 0;
          reset_kind == RESET_NONE;
          valid_percent >= 90;
        } == 0)
      env.abort("scenario constraints failed");
    window = step.w;
    start_top(step);
    env.client.dests = '{2'd0, 2'd1, 2'd2, 2'd3};
    rx_env.scoreboard.check_latency = 1'b1;
    settle(3, window + 8);
    modes = '{CHAN_1X400, CHAN_4X100, CHAN_2X200};
    foreach (modes[i]) begin
      step.chan = modes[i];
      env.apb.write(REG_TX_CFG, tx_cfg_of(step));
      env.report.note($sformatf("channelization %0d with words for all four channels", modes[i]));
      env.wait_frames(5);
      settle(1, 4);
    end
    finish_top(2);
  endtask

  // Two short steps in 4x100G, W 3 with a 16-bit row burst and no GCC bytes, then W 4 with a
  // 640-bit row burst. GCC bytes start only in the second step, so no byte of an earlier step
  // is in flight when its sink rate is drawn.
  task automatic test_rx_steps_4x100g();
    int lengths[2];
    lengths = '{16, 640};
    watchdog_cycles = 60 * FRAME_WORDS;
    for (int s = 0; s < 2; s++) begin
      int window;
      int length;
      bit silent;
      window = 3 + s;
      length = lengths[s];
      silent = s == 0;
      if (step.randomize() with {
            w == window;
            chan == CHAN_4X100;
            burst_length == length;
            burst_blocks == 1;
            silent -> gcc_length == 0;
            !silent -> gcc_length != 0;
            gcc_overflow == 0;
            tx_bypass == 0;
            rx_bypass == 0;
            high_ratio == 0;
            reset_kind == RESET_NONE;
            frames == 3;
          } == 0)
        env.abort("scenario constraints failed");
      if (s == 0) begin
        start_top(step);
        settle(2, step.w + 8);
      end else begin
        apply_step(step);
        env.apb.write(REG_RX_CFG, rx_cfg_of(step));
      end
      place_bursts(step);
      env.wait_frames(step.frames);
    end

    // Let the growth to W 4 settle and require its steady latency
    settle(settle_frames(3, 4), settle_frames(3, 4) + 8);
    check_settled_latency(4, 2);
    finish_top(2);
    env.report.check(line.burst_bits == lengths[0] + lengths[1], $sformatf(
                     "%0d burst bits sent, expected %0d", line.burst_bits, lengths[0] + lengths[1]));
    env.report.check(rx_env.predictor.uncorr_frames == 0 && rx_env.predictor.deferred.size() == 0,
                     "the model left a burst uncorrected or deferred a lane");
  endtask

  // Track the bytes the model expects on m_gcc and has not seen taken yet
  task automatic watch_gcc_backlog();
    forever begin
      @(negedge vif.clk);
      if (rx_env.predictor.gcc.size() > gcc_backlog_peak) gcc_backlog_peak = rx_env.predictor.gcc.size();
    end
  endtask

  // Random scenario steps, each drawn once. With slow_gcc every later step asks for an m_gcc
  // sink below 50% ready, which the GCC rules of the scenario refuse while too many bytes are
  // still on their way, and for a GCC input below 40%, so that a later step can have one.
  task automatic test_rx_random(bit with_resets, bit slow_gcc = 1'b0);
    int steps;
    int total;
    int peak_w;
    int low_w;
    int final_frames;
    int slow_steps;
    if (!$value$plusargs("STEPS=%d", steps)) steps = slow_gcc ? 8 : 6;
    if (step.randomize() with {
          reset_kind == RESET_NONE;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    watchdog_after(first_step_frames(step) * FRAME_WORDS);
    start_top(step);
    place_bursts(step);
    settle(2, step.w + 8);
    peak_w = step.w;
    low_w  = step.w;
    total  = 0;
    slow_steps = 0;
    gcc_backlog_peak = 0;
    if (slow_gcc) begin
      fork
        watch_gcc_backlog();
      join_none
    end
    for (int s = 1; s < steps; s++) begin
      bit allow_reset;
      bit drawn;
      allow_reset = with_resets;
      if (slow_gcc)
        drawn = step.randomize() with {
          allow_reset || reset_kind == RESET_NONE;
          gcc_overflow == 0;
          soft gcc_valid_percent < 40;
          soft gcc_ready_percent < 50;
        };
      else
        drawn = step.randomize() with {
          allow_reset || reset_kind == RESET_NONE;
          gcc_overflow == 0;
        };
      if (!drawn) env.abort("scenario constraints failed");
      if (step.gcc_ready_percent < 50) slow_steps++;
      watchdog_after(random_step_frames(step) * FRAME_WORDS);
      env.wait_frames(step.change_frame);
      apply_step(step);
      set_dests(step.chan);
      env.apb.write(REG_TX_CFG, tx_cfg_of(step));
      env.apb.write(REG_RX_CFG, rx_cfg_of(step));
      place_bursts(step);

      // Track the windows whose latency can still be in the output
      if (step.reset_kind == RESET_RX) begin
        peak_w = step.w;
        low_w  = step.w;
      end else begin
        if (step.w > peak_w) peak_w = step.w;
        if (step.w < low_w) low_w = step.w;
      end

      if (step.reset_frame > step.change_frame) env.wait_frames(step.reset_frame - step.change_frame);
      if (step.reset_kind == RESET_RX) begin
        rx_reset(1'b1);
        env.wait_cycles(50 + line_random.below(FRAME_WORDS));
        rx_reset(1'b0);
        env.report.note($sformatf("RX_SRST released in cycle %0d", vif.cycle));
      end else if (step.reset_kind == RESET_TX) begin
        env.tx_reset(1'b1);
        env.wait_cycles(50 + line_random.below(FRAME_WORDS));
        env.tx_reset(1'b0);
        env.report.note($sformatf("TX_SRST released in cycle %0d", vif.cycle));
      end
      env.wait_frames(step.frames);
      settle(1, step.w + 10);
      total += step.frames;
    end

    // Settle for as long as the windows still in the output take to reach the last W
    final_frames = final_settle_frames(peak_w, low_w, step.w);
    env.report.note($sformatf("final settle of %0d frames from W %0d..%0d to W %0d", final_frames,
                              low_w, peak_w, step.w));
    watchdog_after((final_frames + FINAL_LIMIT_FRAMES + FINISH_FRAMES + WATCHDOG_MARGIN_FRAMES) *
                   FRAME_WORDS);
    settle(final_frames, final_frames + FINAL_LIMIT_FRAMES);
    finish_top(2);
    env.report.note($sformatf("%0d steps over %0d frames, %0d later steps with m_gcc below 50%% ready",
                              steps, total, slow_steps));
    if (slow_gcc) begin
      env.report.note($sformatf("up to %0d GCC bytes of the model waiting for m_gcc", gcc_backlog_peak));
      env.report.check(slow_steps > 0, "no later step drew an m_gcc sink below 50% ready");
    end
  endtask

  // Restart the transmitter so that frame 0 of the next epoch starts where the marker of
  // frame count of this epoch was due, which keeps the receiver in frame
  task automatic restart_on_marker(int count, int release_lead);
    int marker;
    int write_cycle;
    int read_cycle;
    logic [31:0] value;
    marker = env.log.t0_online + FRAME_WORDS * count;
    if (vif.cycle + 4 > marker - release_lead - 8)
      env.abort($sformatf("cycle %0d: too late to restart at the marker in cycle %0d", vif.cycle,
                          marker));
    wait_until_cycle(marker - release_lead - 8);
    env.ctrl[CTRL_TX_SRST] = 1'b1;
    ctrl_write_read(env.ctrl, -1, reg_status, write_cycle, value, read_cycle);
    wait_until_cycle(marker - release_lead - 2);
    env.log.t0_online = -1;
    env.ctrl[CTRL_TX_SRST] = 1'b0;
    ctrl_write_read(env.ctrl, -1, reg_status, write_cycle, value, read_cycle);
    wait_frame_zero();
    env.report.check(env.log.t0_online == marker, $sformatf(
                     "frame 0 after the restart in cycle %0d, marker due in %0d",
                     env.log.t0_online, marker));
    env.report.note($sformatf("cycle %0d: transmitter restarted after %0d frames, frame 0 in cycle %0d",
                              write_cycle, count, env.log.t0_online));
  endtask

  // Every delivered word came from the transmitted frame that starts its own block, also where
  // the last transmitted frame with its counter was another one at the time of its output
  function automatic void check_epoch_lookup();
    int wrong;
    int bypassed;
    wrong = 0;
    bypassed = 0;
    foreach (rx_env.predictor.history[i]) begin
      client_record_t record;
      longint key;
      longint start;
      int offset;
      record = rx_env.predictor.history[i];
      key = acf_rx_predictor::block_key(record.lock, record.frame);
      if (rx_env.predictor.bypass_out_of_sequence.exists(key) &&
          rx_env.predictor.bypass_out_of_sequence[key])
        bypassed++;
      if (rx_env.predictor.frame_rx_start(record, start, offset) &&
          line.counter_at.exists(int'(start)) && line.counter_at[int'(start)] == int'(record.counter) &&
          offset == line.channel.offset)
        continue;
      wrong++;
      if (wrong <= 2)
        rx_env.scoreboard.record_failure(record.cycle, $sformatf(
                                         "slot %0d from transmit frame %0d", record.slot,
                                         record.counter), $sformatf(
                                         "block start in cycle %0d at offset %0d", start, offset));
    end
    env.report.check(wrong == 0, $sformatf(
                     "%0d of %0d delivered words timed from a block that starts at no transmit frame of their counter",
                     wrong, rx_env.predictor.history.size()));
    env.report.check(rx_env.predictor.counter_lookup_misses > 0, $sformatf(
                     "no delivered word whose counter names a frame of a later epoch, %0d words",
                     rx_env.predictor.history.size()));
    env.report.check(bypassed > 0, "no word of a bypassed frame with its counter out of sequence");
    env.report.note($sformatf(
                    "%0d delivered words timed by their block, %0d of them with a counter that names a later frame, %0d from bypassed frames out of sequence",
                    rx_env.predictor.history.size(), rx_env.predictor.counter_lookup_misses,
                    bypassed));
  endfunction

  // Transmit epochs shorter than W, kept on the marker grid so that the receiver stays in
  // frame: three one-frame epochs that declare loss of multiframe, then epochs of two frames
  // and one frame in receive bypass
  task automatic test_rx_short_epochs();
    int release_write;
    int release_lead;
    int rises;
    watchdog_cycles = 80 * FRAME_WORDS;
    read_header();
    if (step.randomize() with {
          w == EPOCH_TEST_W;
          ratio_code == 0;
          high_ratio == 0;
          burst_length == 0;
          gcc_overflow == 0;
          tx_bypass == 0;
          rx_bypass == 0;
          reset_kind == RESET_NONE;
        } == 0)
      env.abort("scenario constraints failed");
    start_top(step);
    words_intact = 1'b0;
    rx_env.scoreboard.check_latency = 1'b1;
    rx_env.predictor.keep_history = 1'b1;
    settle(2, EPOCH_TEST_W + 8);

    // Measure the lead of frame 0 over the release of TX_SRST
    release_write = -1;
    foreach (env.log.apb[i])
      if (env.log.apb[i].write && env.log.apb[i].addr == REG_CTRL &&
          env.log.apb[i].cycle < env.log.t0_online)
        release_write = env.log.apb[i].cycle;
    release_lead = env.log.t0_online - release_write;
    env.report.note($sformatf("frame 0 follows the TX_SRST release by %0d cycles", release_lead));

    // Three one-frame epochs
    restart_on_marker((vif.cycle - env.log.t0_online) / FRAME_WORDS + 2, release_lead);
    repeat (3) restart_on_marker(1, release_lead);
    settle(EPOCH_TEST_W + 3, EPOCH_TEST_W + 10);

    // Epochs of two frames and one frame in receive bypass
    step.rx_bypass = 1'b1;
    env.apb.write(REG_RX_CFG, rx_cfg_of(step));
    settle(2, 8);
    restart_on_marker((vif.cycle - env.log.t0_online) / FRAME_WORDS + 2, release_lead);
    restart_on_marker(2, release_lead);
    restart_on_marker(1, release_lead);
    settle(EPOCH_TEST_W + 3, EPOCH_TEST_W + 10);
    step.rx_bypass = 1'b0;
    env.apb.write(REG_RX_CFG, rx_cfg_of(step));
    settle(2, 8);

    // Ports, counters, latency of every word, and BDI against loss of multiframe
    finish_top(2);
    check_history_latency(EPOCH_TEST_W);
    check_epoch_lookup();
    rises = 0;
    foreach (rx_env.predictor.lomf_changes[i]) if (rx_env.predictor.lomf_changes[i].amount != 0) rises++;
    env.report.check(rises > 0 && feedback_lomf_frames > 0, $sformatf(
                     "loss of multiframe entered %0d times, BDI sent for it alone in %0d frames",
                     rises, feedback_lomf_frames));
  endtask

  // Run an end-to-end test of the whole block by name, returning zero for an unknown name
  task automatic run_e2e_test(string name, output bit found);
    found = 1'b1;
    init_e2e_tests();
    case (name)
      "rx_w_change_2_6": test_rx_w_sequence('{2, 6}, 0);
      "rx_w_change_6_5_6": test_rx_w_sequence('{6, 5, 6}, 0);
      "rx_w_change_4_2_3": test_rx_w_sequence('{4, 2, 3}, 0);
      "rx_w_change_random": test_rx_w_random();
      "rx_ratio_4e-3_w2": test_rx_ratio_high(2);
      "rx_ratio_4e-3_w3": test_rx_ratio_high(3);
      "rx_ratio_4e-3_w4": test_rx_ratio_high(4);
      "rx_ratio_4e-3_w5": test_rx_ratio_high(5);
      "rx_ratio_4e-3_w6": test_rx_ratio_high(6);
      "rx_bypass_tx": test_rx_bypass(1'b1, 1'b0);
      "rx_bypass_rx": test_rx_bypass(1'b0, 1'b1);
      "rx_bypass_both": test_rx_bypass(1'b1, 1'b1);
      "rx_chan_orders": test_rx_chan_orders();
      "rx_chan_lock_after": test_rx_chan_late_lock(5);
      "rx_chan_lock_during": test_rx_chan_late_lock(1);
      "rx_chan_mode_errors": test_rx_mode_errors();
      "rx_chan_inactive": test_rx_inactive();
      "rx_steps_4x100g": test_rx_steps_4x100g();
      "rx_random_steps": test_rx_random(1'b0);
      "rx_random_resets": test_rx_random(1'b1);
      "rx_random_gcc_slow": test_rx_random(1'b0, 1'b1);
      "rx_short_epochs": test_rx_short_epochs();
      default: found = 1'b0;
    endcase
  endtask
