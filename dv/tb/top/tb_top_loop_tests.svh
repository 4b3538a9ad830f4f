// Line loopback over the PRBS generator and error insertion

  localparam int LOOP_LEAD_FRAMES = 2;
  localparam int LOOP_FRAMES = 3;
  localparam int LOOP_AFTER_FRAMES = 3;
  localparam int LOOP_SAME_FRAMES = 2;
  localparam int LOOP_SAME_AFTER_FRAMES = 2;

  // Counts of one check of the line loopback run
  typedef struct {
    int looped_words;
    int looped_bad;
    int looped_bursts;
    int prbs_words;
    int prbs_bad;
    int error_bits;
    int after_words;
    int after_error_bits;
    int prbs_moved;
    int errors_moved;
    int first_bad;
  } loop_counts_t;

  // Drive rx_line_data with random words, unrelated to the transmitted line
  task automatic drive_rx_random(acf_tb_random random);
    forever begin
      line_t word;
      @(negedge vif.clk);
      for (int i = 0; i < LINE_W / 32; i++) word[32*i+:32] = random.next();
      vif.rx_line_data = word;
    end
  endtask

  // Pick an odd error gap that is no multiple of 5. It then never divides the bits of
  // a loopback stretch, so the error groups after it land elsewhere than they would if
  // the stretch had not been counted.
  function automatic int loop_gap(acf_tb_random random);
    int gap;
    gap = 101 + 2 * random.below(950);
    if (gap % 5 == 0) gap += 2;
    return gap;
  endfunction

  // Compare every word of the epoch in which the line stage ran the PRBS generator or
  // line loopback with the model. A second pair of models skips the looped words, as a
  // line stage that holds still under loopback would, and must disagree after loopback.
  function automatic void check_loop_words(epoch_t epoch, output loop_counts_t counts);
    acf_line_model stage;
    acf_line_model plain;
    acf_line_model held;
    acf_line_model held_plain;
    line_cfg_t cfgs[];
    bit looped_before;
    int last;
    counts = '{first_bad: -1, default: 0};
    stage = new();
    plain = new();
    held = new();
    held_plain = new();
    cfgs = new[epoch.frames];
    foreach (cfgs[f]) cfgs[f] = env.scoreboard.line_at_frame(epoch, f);
    looped_before = 1'b0;
    last = epoch.t0 + FRAME_WORDS * epoch.frames - 1;
    if (last > epoch.stop) last = epoch.stop;

    for (int c = epoch.t0; c <= last; c++) begin
      int frame;
      int word;
      line_cfg_t cfg;
      line_t looped;
      line_t expected;
      line_t prbs_only;
      line_t held_expected;
      line_t held_prbs_only;
      frame = (c - epoch.t0) / FRAME_WORDS;
      word  = (c - epoch.t0) % FRAME_WORDS;
      cfg   = cfgs[frame];

      // Load the frame settings, the models without errors with errors off
      if (word == 0) begin
        line_cfg_t clean;
        clean = cfg;
        clean.ratio_en = 1'b0;
        clean.burst_en = 1'b0;
        stage.start_frame(cfg);
        plain.start_frame(clean);
        held.start_frame(cfg);
        held_plain.start_frame(clean);
        if (!cfg.prbs_en && !cfg.loopback) looped_before = 1'b0;
      end

      // Step the models
      looped = env.log.rx_words.exists(c - 2) ? env.log.rx_words[c-2] : 'x;
      expected = stage.word('0, looped, word);
      prbs_only = plain.word('0, looped, word);
      if (!cfg.loopback) begin
        held_expected = held.word('0, '0, word);
        held_prbs_only = held_plain.word('0, '0, word);
      end

      // Check the looped words against rx_line_data itself
      if (cfg.loopback) begin
        counts.looped_words++;
        if (cfg.burst_en && word == cfg.burst_word) counts.looped_bursts++;
        if (env.log.tx_words[c] !== looped) begin
          counts.looped_bad++;
          if (counts.first_bad < 0) counts.first_bad = c;
          if (counts.looped_bad <= MAX_DETAILS)
            env.report.note($sformatf(
                            "cycle %0d, word %0d of frame %0d under loopback: %0d bits differ from rx_line_data of cycle %0d",
                            c, word, frame, $countones(env.log.tx_words[c] ^ looped), c - 2));
        end
        looped_before = 1'b1;
        continue;
      end
      if (!cfg.prbs_en) continue;

      // Check the generator and the inserted errors
      counts.prbs_words++;
      counts.error_bits += $countones(expected ^ prbs_only);
      if (env.log.tx_words[c] !== expected) begin
        counts.prbs_bad++;
        if (counts.first_bad < 0) counts.first_bad = c;
        if (counts.prbs_bad <= MAX_DETAILS)
          env.report.note($sformatf(
                          "cycle %0d, word %0d of frame %0d: %0d bits differ from the model, expected errors at%s, got errors at%s",
                          c, word, frame, $countones(env.log.tx_words[c] ^ expected),
                          env.scoreboard.first_ones(expected ^ prbs_only),
                          env.scoreboard.first_ones(env.log.tx_words[c] ^ prbs_only)));
      end
      if (looped_before) begin
        counts.after_words++;
        counts.after_error_bits += $countones(expected ^ prbs_only);
        if (held_prbs_only != prbs_only) counts.prbs_moved++;
        if ((held_expected ^ held_prbs_only) != (expected ^ prbs_only)) counts.errors_moved++;
      end
    end
  endfunction

  // Write LINE_CFG at word 150 of the frame before the one it is meant for
  task automatic line_cfg_from(int frame, logic [31:0] value, string what);
    wait_until_cycle(env.log.t0_online + FRAME_WORDS * (frame - 1) + 150);
    env.apb.write(REG_LINE_CFG, value);
    env.report.note($sformatf("cycle %0d: %s from frame %0d", env.log.apb[$].cycle, what, frame));
  endtask

  // Read UNDERRUN0 at a word of a frame
  task automatic read_underrun(int frame, int word, output logic [31:0] value);
    wait_until_cycle(env.log.t0_online + FRAME_WORDS * frame + word);
    env.apb.read(REG_UNDERRUN, value);
  endtask

  // PRBS generator and error insertion by ratio and burst with line loopback over them,
  // first switched on in mid-stretch, then from the same frame as the generator
  task automatic test_loop_prbs_err();
    acf_tb_random random;
    acf_tb_random rx_random;
    logic [31:0] errors;
    logic [31:0] loop;
    logic [31:0] value;
    int gap;
    int burst_pos;
    int burst_len;
    int burst_word;
    int frame;
    int underruns;
    epoch_t epochs[$];
    loop_counts_t counts;
    random = new(seed);
    rx_random = new(seed * 4 + 5);
    fork
      drive_rx_random(rx_random);
    join_none

    gap = loop_gap(random);
    burst_pos = random.below(LINE_W);
    burst_len = 1 + random.below(300);
    burst_word = random.below(FRAME_WORDS);
    errors = (32'h1 << LINE_PRBS_GEN) | (32'h1 << LINE_ERR_RATIO) | (32'h1 << LINE_ERR_BURST);
    loop = errors | (32'h1 << LINE_LOOPBACK);
    env.report.note($sformatf("error gap %0d, burst of %0d bits from bit %0d of word %0d",
                              gap, burst_len, burst_pos, burst_word));
    env.tx_start(CHAN_1X400);
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.apb.write(REG_ERR_GAP, 32'(gap));
    env.apb.write(REG_ERR_BURST, burst_value(burst_pos, burst_len, burst_word));

    // Loopback over a running generator and error insertion
    frame = 3;
    line_cfg_from(frame, errors, "PRBS generator, error ratio and burst");
    frame += LOOP_LEAD_FRAMES;
    line_cfg_from(frame, loop, "line loopback over them");
    read_underrun(frame, 20, value);
    frame += LOOP_FRAMES;
    read_underrun(frame - 1, 150, value);
    underruns = int'(value);
    line_cfg_from(frame, errors, "line loopback off");
    frame += LOOP_AFTER_FRAMES;
    line_cfg_from(frame, 32'h0, "line stage clean");
    frame += 2;

    // Loopback from the frame in which the generator starts
    line_cfg_from(frame, loop, "PRBS generator, errors and line loopback together");
    read_underrun(frame, 20, value);
    frame += LOOP_SAME_FRAMES;
    read_underrun(frame - 1, 150, value);
    underruns += int'(value);
    line_cfg_from(frame, errors, "line loopback off");
    frame += LOOP_SAME_AFTER_FRAMES;
    line_cfg_from(frame, 32'h0, "line stage clean");
    env.report.note($sformatf("%0d underruns counted under loopback", underruns));
    env.report.check(underruns > 0, "no underrun counted under loopback");
    env.wait_frames(2);
    env.tx_finish();

    // Recheck the line stage frames of the last epoch word by word
    env.scoreboard.build_epochs(env.finish_cycle, epochs);
    if (epochs.size() == 0 || epochs[$].t0 < 0) begin
      env.report.check(1'b0, "no frame 0 found in the last transmit epoch");
      return;
    end
    check_loop_words(epochs[$], counts);
    env.report.note($sformatf(
                    "%0d looped words checked against rx_line_data two cycles earlier, %0d of them burst words",
                    counts.looped_words, counts.looped_bursts));
    env.report.note($sformatf(
                    "%0d PRBS words checked with %0d inserted error bits, %0d words with %0d error bits after loopback",
                    counts.prbs_words, counts.error_bits, counts.after_words,
                    counts.after_error_bits));
    env.report.note($sformatf(
                    "a line stage held under loopback would differ in the PRBS of %0d and the errors of %0d of those words",
                    counts.prbs_moved, counts.errors_moved));
    env.report.check(counts.looped_bad == 0, $sformatf(
                     "%0d looped words differ from rx_line_data, first in cycle %0d",
                     counts.looped_bad, counts.first_bad));
    env.report.check(counts.prbs_bad == 0, $sformatf(
                     "%0d PRBS words differ from the model, first in cycle %0d", counts.prbs_bad,
                     counts.first_bad));
    env.report.check(counts.looped_words == (LOOP_FRAMES + LOOP_SAME_FRAMES) * FRAME_WORDS,
                     $sformatf("%0d looped words, expected %0d", counts.looped_words,
                               (LOOP_FRAMES + LOOP_SAME_FRAMES) * FRAME_WORDS));
    env.report.check(counts.looped_bursts == LOOP_FRAMES + LOOP_SAME_FRAMES, $sformatf(
                     "%0d burst words fell under loopback, expected %0d", counts.looped_bursts,
                     LOOP_FRAMES + LOOP_SAME_FRAMES));
    env.report.check(
        counts.after_words == (LOOP_AFTER_FRAMES + LOOP_SAME_AFTER_FRAMES) * FRAME_WORDS,
        $sformatf("%0d PRBS words after loopback, expected %0d", counts.after_words,
                  (LOOP_AFTER_FRAMES + LOOP_SAME_AFTER_FRAMES) * FRAME_WORDS));
    env.report.check(counts.after_error_bits > 0, "no error inserted after loopback");
    env.report.check(counts.prbs_moved > 0 && counts.errors_moved > 0, $sformatf(
                     "the check cannot tell a held line stage: PRBS differs in %0d words, errors in %0d",
                     counts.prbs_moved, counts.errors_moved));
  endtask

  // Run a line loopback test by name
  task automatic run_loop_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "tx_loop_prbs_err": test_loop_prbs_err();
      default: found = 1'b0;
    endcase
  endtask
