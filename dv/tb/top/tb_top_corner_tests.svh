// Corner tests of the top-level testbench

  localparam int HOLD_FRAMES = 210;
  localparam real HOLD_RATIO = 1.0e-2;
  localparam int OFFSET_REPORT_STEP = 128;
  localparam int REPLAY_FRAMES = 6;

  acf_align_model lock_aligner;

  // Lock and decode at offset 1,279, where the marker starts in the last bit of a word
  task automatic test_cn_marker_1279();
    int lock_cycle;
    watchdog_cycles = 40 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == 3;
          offset == LINE_W - 1;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, 3);
    rx_env.scoreboard.check_latency = 1'b1;
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    check_lock("offset 1279", env.log.t0_online, lock_cycle);

    // Clean frames first, then random errors at 1e-3
    wait_output_frames(2, 12 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    set_error_ratio(1.0e-3);
    env.report.note($sformatf("errors at 1e-3 from cycle %0d", vif.cycle));
    wait_output_frames(5, 8 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_e2e(1'b0, 2);
    env.report.check(rx_env.predictor.aligner.offset == LINE_W - 1, $sformatf(
                     "the aligner model locked at offset %0d", rx_env.predictor.aligner.offset));
    env.report.check(rx_env.predictor.corrected_bits > 0, "the model corrected no bit");
  endtask

  // Marker errors while in sync: up to T they are hits, above T fewer than N_LOSS in a row
  task automatic test_cn_marker_errors();
    int flips[$];
    int lock_cycle;
    int loss_polls;
    int polls_done;
    int out_of_frame;
    logic [31:0] status;
    logic [31:0] value;
    flips = '{8, 8, 9, 8, 12, 12, 12, 8, 16, 16, 16, 7, 3, 9, 0};
    watchdog_cycles = 60 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == 2;
          offset == 1200;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, 2);
    rx_env.scoreboard.check_latency = 1'b1;
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    check_lock("offset 1200", env.log.t0_online, lock_cycle);
    wait_output_frames(1, 8 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();

    // Set the errors of each marker before it is sent and poll STATUS in between
    loss_polls = 0;
    polls_done = 0;
    out_of_frame = 0;
    foreach (flips[i]) begin
      int markers;
      markers = line.marker_cycles.size();
      line.marker_flips = flips[i];
      while (line.marker_cycles.size() == markers) begin
        env.apb.read(REG_STATUS, status);
        polls_done++;
        if (!status[STATUS_IN_FRAME] || status[STATUS_LOF]) out_of_frame++;
        if (status[1:0] == ALIGN_LOSS) loss_polls++;
      end
      env.report.note($sformatf("marker at cycle %0d sent with %0d errors", line.marker_cycles[$],
                                flips[i]));
    end
    line.marker_flips = 0;

    // Let the last bad marker pass through the aligner before the final status
    env.wait_frames(2);
    env.report.note($sformatf("%0d STATUS polls, %0d in loss, %0d out of frame", polls_done,
                              loss_polls, out_of_frame));
    env.report.check(out_of_frame == 0, $sformatf(
                     "%0d STATUS polls out of frame while the marker errors ran", out_of_frame));
    env.report.check(loss_polls > 0, "STATUS never showed the loss state after a marker above T");
    env.report.check(rx_env.predictor.aligner.lof_events.size() == 0,
                     "the aligner model lost the frame");
    env.apb.read(REG_STATUS, status);
    env.report.check(status[1:0] == ALIGN_SYNC && status[STATUS_IN_FRAME], $sformatf(
                     "cycle %0d: STATUS 0x%08h after the marker errors, expected sync", last_access(),
                     status));
    finish_e2e(1'b1, 2);
    env.apb.read(REG_LOF_EVENTS, value);
    env.report.check(value == 0, $sformatf("LOF_EVENTS %0d after the marker errors", value));
  endtask

  // Step an aligner model of its own, with RX_SRST as the completed register writes set it
  task automatic run_lock_aligner();
    logic [31:0] ctrl;
    int seen;
    lock_aligner = new();
    lock_aligner.configure(ALIGN_CFG_RESET);
    ctrl = '0;
    seen = 0;
    forever begin
      int cycle;
      line_word_t pair;
      bit primer;
      @(negedge vif.clk);
      cycle = vif.cycle - 1;
      while (seen < env.log.apb.size() && env.log.apb[seen].cycle < cycle) begin
        apb_access_t access;
        access = env.log.apb[seen];
        seen++;
        if (access.write && !access.slverr && access.addr == REG_CTRL)
          ctrl = merge_write(ctrl, access.data, access.strb, write_mask(REG_CTRL));
      end
      lock_aligner.step(cycle, line, ctrl[CTRL_RX_SRST], pair, primer);
    end
  endtask

  // Lock from every offset of a range, each after a receive soft reset. A marker
  // that reaches the aligner just after the release counts, so the sync cycle is
  // taken from the aligner model rather than from the markers sent after the release.
  task automatic test_cn_lock_all_offsets();
    int first;
    int count;
    int slowest;
    int slowest_offset;
    int early;
    if (!$value$plusargs("FIRST=%d", first)) first = 0;
    if (!$value$plusargs("COUNT=%d", count)) count = LINE_W;
    if (first < 0 || count < 1 || first + count > LINE_W) env.abort("offset range outside the word");
    watchdog_cycles = (count + 10) * 4 * FRAME_WORDS;
    env.report.note($sformatf("offsets %0d to %0d", first, first + count - 1));
    fork
      run_lock_aligner();
    join_none
    start_link(first, 0.0);
    slowest = 0;
    slowest_offset = first;
    early = 0;
    for (int offset = first + 1; offset < first + count; offset++) begin
      int release_cycle;
      int lock_cycle;
      int marker;
      int syncs_before;
      int model_sync;
      rx_reset(1'b1);
      channel.offset = offset;
      env.wait_cycles(line_random.below(FRAME_WORDS));
      syncs_before = lock_aligner.sync_cycles.size();
      rx_reset(1'b0);
      release_cycle = last_access();
      wait_lock(6 * FRAME_WORDS, lock_cycle);
      marker = first_marker_from(release_cycle + 1);

      // Sync within four frames, and seen on STATUS once the model is in sync
      model_sync = lock_aligner.sync_cycles.size() > syncs_before ?
          int'(lock_aligner.sync_cycles[syncs_before]) : -1;
      env.report.check(lock_cycle >= 0 && lock_cycle <= marker + LOCK_FRAMES * FRAME_WORDS,
                       $sformatf(
                       "offset %0d: lock seen at cycle %0d, first marker after the release at %0d",
                       offset, lock_cycle, marker));
      env.report.check(model_sync >= 0 && lock_cycle >= model_sync &&
                       lock_cycle <= model_sync + STATE_DELAY, $sformatf(
                       "offset %0d: lock seen at cycle %0d, the aligner model in sync at %0d",
                       offset, lock_cycle, model_sync));
      if (model_sync >= 0 && model_sync < marker + FRAME_WORDS) early++;
      if (lock_cycle - marker > slowest) begin
        slowest = lock_cycle - marker;
        slowest_offset = offset;
      end
      if ((offset - first) % OFFSET_REPORT_STEP == 0)
        $display("tb_top: offset %0d locked at cycle %0d", offset, lock_cycle);
    end
    env.report.note($sformatf(
                    "%0d offsets locked, slowest %0d cycles after the first marker (offset %0d), %0d locks on a marker sent before the release, %0d cycles in all",
                    count, slowest, slowest_offset, early, vif.cycle));
  endtask

  // Lock held for over 200 frames at an input error ratio of 1e-2
  task automatic test_cn_lock_hold();
    int start;
    int polls_done;
    int out_of_frame;
    int lof_before;
    int next_note;
    logic [31:0] status;
    logic [31:0] value;
    watchdog_cycles = (HOLD_FRAMES + 20) * FRAME_WORDS;
    fork
      run_lock_aligner();
    join_none
    start_link(line_random.below(LINE_W), 0.0);
    env.apb.read(REG_LOF_EVENTS, value);

    // Poll STATUS through the noisy frames
    set_error_ratio(HOLD_RATIO);
    start = vif.cycle;
    lof_before = lock_aligner.lof_events.size();
    env.report.note($sformatf("errors at %.0e from cycle %0d for %0d frames", HOLD_RATIO, start,
                              HOLD_FRAMES));
    polls_done = 0;
    out_of_frame = 0;
    next_note = start + 50 * FRAME_WORDS;
    while (vif.cycle < start + HOLD_FRAMES * FRAME_WORDS) begin
      env.apb.read(REG_STATUS, status);
      polls_done++;
      if ((status[1:0] != ALIGN_SYNC && status[1:0] != ALIGN_LOSS) || !status[STATUS_IN_FRAME])
        out_of_frame++;
      if (vif.cycle >= next_note) begin
        $display("tb_top: cycle %0d, %0d line errors so far", vif.cycle, channel.errors);
        next_note += 50 * FRAME_WORDS;
      end
    end
    set_error_ratio(0.0);

    env.report.note($sformatf("%0d line errors, %0d STATUS polls, %0d out of frame",
                              channel.errors, polls_done, out_of_frame));
    env.report.check(out_of_frame == 0, $sformatf(
                     "%0d STATUS polls out of frame at %.0e", out_of_frame, HOLD_RATIO));
    env.report.check(lock_aligner.lof_events.size() == lof_before && lock_aligner.in_frame(),
                     "the aligner model lost the frame");
    env.apb.read(REG_LOF_EVENTS, value);
    env.report.check(value == 0, $sformatf("LOF_EVENTS %0d after the noisy frames", value));
    env.apb.read(REG_STATUS, status);
    env.report.check(!status[STATUS_LOF] && status[STATUS_IN_FRAME], $sformatf(
                     "cycle %0d: STATUS 0x%08h after the noisy frames", last_access(), status));
  endtask

  // Lock after rst_n with the marker in the last word ignored in reset or in the first
  // word searched. The block leaves reset in cycle R, so the word of cycle R - 1 is the
  // first searched and a marker starting in R - 2 is ignored, even where it runs on into
  // R - 1. Every case expects sync at the second marker from R - 1 on.
  task automatic test_cn_lock_rst_n_edge();
    int leads[$];
    int offsets[$];
    int recorded;
    line_t frames[$];
    leads = '{0, 0, 0, 1, 1, 1};
    offsets = '{0, LINE_W - OH_MARKER_W, LINE_W - OH_MARKER_W + 1 + line_random.below(OH_MARKER_W - 1),
                0, line_random.below(LINE_W - OH_MARKER_W + 1), LINE_W - 1};
    watchdog_cycles = (leads.size() * 4 + 16) * FRAME_WORDS;
    start_link(line_random.below(LINE_W), 0.0);

    // Record the transmitted line from the word before a marker on
    line.keep_words = 1'b1;
    env.wait_frames(REPLAY_FRAMES + 2);
    line.keep_words = 1'b0;
    recorded = -1;
    foreach (line.marker_cycles[i]) begin
      int marker;
      marker = line.marker_cycles[i];
      if (recorded < 0 && line.tx_seen.exists(marker - 1) &&
          line.tx_seen.exists(marker + REPLAY_FRAMES * FRAME_WORDS - 1))
        recorded = marker;
    end
    if (recorded < 0) env.abort("no marker with six recorded frames behind it");
    for (int c = recorded - 1; c < recorded + REPLAY_FRAMES * FRAME_WORDS; c++)
      frames.push_back(line.tx_seen[c]);
    line.tx_seen.delete();
    line.rx_sent.delete();

    foreach (leads[i]) begin
      int released;
      int placed;
      int first;
      int lock_cycle;
      int stop;
      int out_of_frame;
      string what;
      logic [31:0] status;

      // Pulse rst_n and queue the recorded frames from the first word after it
      @(posedge vif.clk);
      env.clock_reset.reset(3 + line_random.below(8));
      channel.offset = offsets[i];
      line.replay = frames;
      if (leads[i] == 0) void'(line.replay.pop_front());
      released = env.log.reset_release;
      placed = released - 2 + leads[i];
      what = $sformatf("marker in the word of cycle %0d at offset %0d, block out of reset in %0d",
                       placed, offsets[i], released);
      env.ctrl = '0;
      wait_until_cycle(released);
      env.report.check(line.marker_cycles[$] == placed, $sformatf(
                       "%s: the marker was sent in cycle %0d", what, line.marker_cycles[$]));

      // Sync at the second marker searched, within four frames. The markers are taken
      // after the lock, since the line records each one only as it is sent.
      wait_lock(6 * FRAME_WORDS, lock_cycle);
      first = first_marker_from(released - 1);
      env.report.check(lock_cycle >= first + FRAME_WORDS &&
                       lock_cycle <= first + FRAME_WORDS + STATE_DELAY, $sformatf(
                       "%s: sync seen at cycle %0d, expected at the marker of cycle %0d",
                       what, lock_cycle, first + FRAME_WORDS));
      env.report.check(lock_cycle >= 0 && lock_cycle <= first + LOCK_FRAMES * FRAME_WORDS,
                       $sformatf("%s: no sync within %0d frames", what, LOCK_FRAMES));
      env.report.note($sformatf("%s: first marker searched in cycle %0d, sync seen at %0d", what,
                                first, lock_cycle));

      // Hold sync over the next marker
      stop = vif.cycle + FRAME_WORDS + STATE_DELAY;
      out_of_frame = 0;
      while (vif.cycle < stop) begin
        env.apb.read(REG_STATUS, status);
        if (status[1:0] != ALIGN_SYNC || !status[STATUS_IN_FRAME] || status[STATUS_LOF])
          out_of_frame++;
      end
      env.report.check(out_of_frame == 0, $sformatf(
                       "%s: %0d STATUS polls out of sync in the frame after the lock", what,
                       out_of_frame));
    end
  endtask

  // Run a corner test by name
  task automatic run_corner_test(string name);
    case (name)
      "cn_marker_1279": test_cn_marker_1279();
      "cn_marker_errors": test_cn_marker_errors();
      "cn_lock_all_offsets": test_cn_lock_all_offsets();
      "cn_lock_hold_1e-2": test_cn_lock_hold();
      "cn_lock_rst_n_edge": test_cn_lock_rst_n_edge();
      default: $fatal(1, "tb_top: unknown test %s", name);
    endcase
  endtask
