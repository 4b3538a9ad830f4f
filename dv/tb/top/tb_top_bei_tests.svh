// BEI sum tests of the top-level testbench

  localparam int BEI_SATURATE_HOLD_LIMIT = 300;
  localparam int BEI_SATURATE_MARGIN = 2000;

  acf_bei_sum_plan bei_plan;
  int bei_forced_phase = -1;
  int bei_next_start;
  int bei_take_starts[$];
  int bei_looped_starts[$];

  // Pick the plan, with the W values of the test
  task automatic bei_sum_plan(int first_w, int second_w, int squares_low, int squares_high,
                              int percent_low);
    int forced;
    forced = bei_forced_phase;
    if (bei_plan.randomize() with {
          forced >= 0 -> far_phase == forced;
          window == first_w;
          window_after == second_w;
          squares >= squares_low;
          squares <= squares_high;
          damage_percent >= percent_low;
        } == 0)
      env.abort("BEI sum plan constraints failed");
    env.report.note($sformatf("BEI sum plan: %s", bei_plan.describe()));
  endtask

  // Lock the receiver on the far end, with squares on the planned far-end frames
  task automatic bei_sum_start();
    int window;
    window = bei_plan.window;
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    // Start the far end inside a frame, which moves the output frame ends against the takes
    far_end.word = bei_plan.far_phase;
    far_end.squares = bei_plan.squares;
    foreach (bei_plan.damaged[i])
      far_end.square_counters.push_back(int'(far_end.counter) + bei_plan.damaged[i]);
    start_far_run(rx_env.scenario, 1'b0, window);
    bei_take_starts.delete();
    bei_looped_starts.delete();
    bei_next_start = env.log.t0_online + FRAME_WORDS;
    env.report.note($sformatf("cycle %0d: far end on with W %0d, UNCORR read at each take from the frame at cycle %0d",
                              vif.cycle, window, bei_next_start));
  endtask

  // Read UNCORR in the cycle after the BEI take of the next transmit frame. The frames are
  // counted on from frame 0 of the running epoch, also while TX_SRST holds.
  task automatic bei_read_take();
    logic [31:0] value;
    int cycle;
    int target;
    while (bei_next_start - L_BACK + 1 <= vif.cycle + 1) bei_next_start += FRAME_WORDS;
    target = bei_next_start - L_BACK + 1;
    mon_bus.access_at(1'b0, REG_UNCORR, 32'h0, target, value, cycle);
    rx_env.note_counter_read(REG_UNCORR, value, cycle);
    env.report.check(cycle == target, $sformatf(
                     "UNCORR read for the take of the frame at cycle %0d completed in cycle %0d, due in %0d",
                     bei_next_start, cycle, target));
    bei_take_starts.push_back(bei_next_start);
    bei_next_start += FRAME_WORDS;
  endtask

  task automatic bei_read_takes(int count);
    repeat (count) bei_read_take();
  endtask

  // Word 0 of the transmit frame whose take was read last
  function automatic int bei_last_start();
    return bei_take_starts[$];
  endfunction

  // Write a register so that the access completes in a chosen cycle
  task automatic bei_write_at(logic [11:0] addr, logic [31:0] data, int target);
    logic [31:0] value;
    int cycle;
    if (target < vif.cycle + 2) target = vif.cycle + 2;
    mon_bus.access_at(1'b1, addr, data, target, value, cycle);
    env.report.check(cycle == target, $sformatf(
                     "write of 0x%08h to 0x%03h completed in cycle %0d, due in %0d", data, addr,
                     cycle, target));
  endtask

  // Set or clear TX_SRST in a chosen cycle. A release starts frame 0 twelve cycles later.
  task automatic bei_tx_reset_at(bit on, int target);
    env.ctrl[CTRL_TX_SRST] = on;
    if (!on) env.log.t0_online = -1;
    bei_write_at(REG_CTRL, env.ctrl, target);
    if (!on) bei_next_start = last_access() + FRAME0_AFTER_SRST;
    env.report.note($sformatf("cycle %0d: TX_SRST %0d", last_access(), on));
  endtask

  task automatic bei_rx_reset_at(bit on, int target);
    env.ctrl[CTRL_RX_SRST] = on;
    bei_write_at(REG_CTRL, env.ctrl, target);
    env.report.note($sformatf("cycle %0d: RX_SRST %0d", last_access(), on));
  endtask

  // Sum of the UNCORR reads completed after one cycle and up to another
  function automatic longint uncorr_read_between(int after, int upto);
    longint total;
    total = 0;
    foreach (env.log.apb[i]) begin
      apb_access_t access;
      access = env.log.apb[i];
      if (access.write || access.slverr || access.addr != REG_UNCORR) continue;
      if (access.cycle > after && access.cycle <= upto) total += longint'(access.data);
    end
    return total;
  endfunction

  function automatic bit bei_took(int start);
    foreach (bei_take_starts[i]) if (bei_take_starts[i] == start) return 1'b1;
    return 1'b0;
  endfunction

  // The BEI of every sent frame whose take and the take of the frame sent before it were both
  // read is the UNCORR increase between the two reads, saturated. The transmit check must have
  // listed the frames sent.
  function automatic void check_bei_sum(int saturated_needed);
    int frames;
    int wrong;
    int saturated;
    int nonzero;
    longint sent_total;
    longint uncorr_total;
    frames = 0;
    wrong = 0;
    saturated = 0;
    nonzero = 0;
    sent_total = 0;
    uncorr_total = 0;
    for (int i = 1; i < env.scoreboard.sent_starts.size(); i++) begin
      int start;
      int previous;
      longint increase;
      longint expected;
      bit bdi;
      int bei;
      start = env.scoreboard.sent_starts[i];
      previous = env.scoreboard.sent_starts[i-1];
      if (!bei_took(start) || !bei_took(previous)) continue;
      increase = uncorr_read_between(previous - L_BACK + 1, start - L_BACK + 1);
      expected = increase > BEI_MAX ? BEI_MAX : increase;
      env.scoreboard.decode_feedback(start, bdi, bei);
      frames++;
      sent_total += bei;
      uncorr_total += increase;
      if (increase > BEI_MAX) saturated++;
      if (bei != 0) nonzero++;
      if (longint'(bei) != expected) begin
        wrong++;
        if (wrong <= 4)
          rx_env.scoreboard.record_failure(start, $sformatf(
                                           "BEI %0d, the UNCORR increase read in cycles %0d..%0d",
                                           expected, previous - L_BACK + 2, start - L_BACK + 1),
                                           $sformatf("BEI %0d", bei));
      end
    end
    env.report.check(frames > 0 && nonzero > 0, $sformatf(
                     "BEI sum: %0d sent frames between UNCORR reads at their takes, %0d with nonzero BEI",
                     frames, nonzero));
    env.report.check(wrong == 0, $sformatf(
                     "BEI sum: %0d of %0d sent frames carry a BEI other than the UNCORR increase read over their window",
                     wrong, frames));
    if (saturated == 0)
      env.report.check(sent_total == uncorr_total, $sformatf(
                       "BEI sum: %0d counts sent, UNCORR rose by %0d over the same frames",
                       sent_total, uncorr_total));
    env.report.check(saturated >= saturated_needed, $sformatf(
                     "BEI sum: %0d frames with an UNCORR increase above 65,535, %0d needed",
                     saturated, saturated_needed));
    env.report.note($sformatf(
                    "BEI sum: %0d sent frames, %0d counts sent, UNCORR increase %0d, %0d saturated, %0d UNCORR reads at takes",
                    frames, sent_total, uncorr_total, saturated, bei_take_starts.size()));
  endfunction

  // Let the output run out, compare the receive side, then the transmit line and the sums
  task automatic bei_sum_finish(bit replay, int saturated_needed);
    drain_receive();
    rx_env.check_ports();
    rx_env.check_counters();
    if (replay) begin
      env.report.note("checking the transmit line, BDI and BEI against the model");
      env.tx_finish();
    end else begin
      int end_cycle;
      env.wait_phase(160);
      env.tx_reset(1'b1);
      end_cycle = last_access();
      env.report.note("checking BDI and BEI of the transmit line against the model");
      env.scoreboard.check_feedback_only(end_cycle);
    end
    check_bei_sum(saturated_needed);
    env.report.check(env.scoreboard.feedback_nonzero > 0, $sformatf(
                     "%0d transmitted frames with a nonzero BEI predicted", env.scoreboard.feedback_nonzero));
  endtask

  // Uncorrectable frames output from the first lock on, across a loss of frame by damaged
  // markers and the next lock
  task automatic test_bei_sum_lock();
    int locks;
    watchdog_cycles = 120 * FRAME_WORDS;
    bei_sum_plan(GL_WINDOW + 1 + line_random.below(2), GL_WINDOW, 2, 6, 80);
    bei_sum_start();
    bei_read_takes(bei_plan.lead_frames + bei_plan.window + 4);
    env.report.check(rx_env.predictor.aligner.sync_cycles.size() > 0,
                     "the model did not lock on the far end");

    // Four bad markers in a row, which the default N_LOSS declares as loss of frame
    far_end.marker_damage = 4;
    env.report.note($sformatf("cycle %0d: four far-end markers damaged", vif.cycle));
    locks = rx_env.predictor.aligner.sync_cycles.size();
    bei_read_takes(bei_plan.hold_frames + 8 + bei_plan.window + bei_plan.tail_frames);
    env.report.check(rx_env.predictor.aligner.lof_events.size() > 0 &&
                     rx_env.predictor.aligner.sync_cycles.size() > locks, $sformatf(
                     "the model saw %0d losses of frame and %0d locks after the damaged markers",
                     rx_env.predictor.aligner.lof_events.size(),
                     rx_env.predictor.aligner.sync_cycles.size() - locks));
    bei_sum_finish(1'b1, 0);
  endtask

  // Uncorrectable frames that finish output in the BEI take cycle of a transmit frame. The far
  // end starts at the word given by +BEI_FAR_PHASE, which puts the frame ends of this flow
  // in the take cycles, and the test fails unless the model shows such frames.
  task automatic test_bei_sum_take_cycle();
    int hits;
    int offsets[int];
    string offset_list;
    watchdog_cycles = 120 * FRAME_WORDS;
    if (!$value$plusargs("BEI_FAR_PHASE=%d", bei_forced_phase))
      env.abort("gl_bei_sum_take_cycle needs +BEI_FAR_PHASE");
    bei_sum_plan(GL_WINDOW + 1, GL_WINDOW + 1, 2, 6, 80);
    bei_sum_start();
    bei_read_takes(bei_plan.lead_frames + bei_plan.window + 16);

    // Count the uncorrectable frames that end in a take cycle, and list where the others end
    hits = 0;
    foreach (rx_env.predictor.uncorr[i]) begin
      longint cycle;
      cycle = rx_env.predictor.uncorr[i].cycle;
      if (rx_env.predictor.uncorr[i].amount == 0) continue;
      foreach (bei_take_starts[k]) begin
        if (cycle == bei_take_starts[k] - L_BACK + 1) hits++;
        if (cycle > bei_take_starts[k] - FRAME_WORDS && cycle <= bei_take_starts[k])
          offsets[int'(cycle - bei_take_starts[k])] = 1;
      end
    end
    offset_list = "";
    foreach (offsets[o]) offset_list = {offset_list, $sformatf(" %0d", o)};
    env.report.note($sformatf("uncorrectable frames end at these cycles from word 0 of a transmit frame:%s",
                              offset_list));
    env.report.check(hits > 0, $sformatf(
                     "%0d uncorrectable frames end in a BEI take cycle (word 0 - %0d)", hits,
                     L_BACK - 1));
    bei_sum_finish(1'b1, 0);
  endtask

  // A change of W with uncorrectable frames before, during and after the pause or catch-up
  task automatic test_bei_sum_w(int from, int to);
    int settle;
    settle = to > from ? to - from + 4 : (FRAME_WORDS * (from - to) + 17) / 18 / 2;
    watchdog_cycles = (60 + from + settle) * FRAME_WORDS;
    bei_sum_plan(from, to, 1, 5, 40);
    bei_sum_start();
    bei_read_takes(bei_plan.lead_frames + from + 4);
    bei_write_at(REG_RX_CFG, 32'(to), bei_last_start() + bei_plan.event_phase);
    env.report.note($sformatf("cycle %0d: W from %0d to %0d", last_access(), from, to));
    bei_read_takes(settle + bei_plan.tail_frames);
    env.report.check(rx_env.predictor.highest_w >= (from > to ? from : to), $sformatf(
                     "the window reached %0d, expected %0d", rx_env.predictor.highest_w,
                     from > to ? from : to));
    bei_sum_finish(1'b1, 0);
  endtask

  // Loss of frame at a single bad marker with uncorrectable frames in the window
  task automatic test_bei_sum_lof();
    int lost;
    watchdog_cycles = 100 * FRAME_WORDS;
    bei_sum_plan(GL_WINDOW + 1, GL_WINDOW + 1, 2, 6, 60);
    bei_sum_start();
    env.apb.write(REG_ALIGN_CFG, ALIGN_CFG_FAST_LOSS);
    bei_read_takes(bei_plan.lead_frames + bei_plan.window + 4);
    lost = rx_env.predictor.aligner.lof_events.size();
    far_end.marker_damage = 1;
    env.report.note($sformatf("cycle %0d: next far-end marker damaged", vif.cycle));
    bei_read_takes(8 + bei_plan.window + bei_plan.tail_frames);
    env.report.check(rx_env.predictor.aligner.lof_events.size() > lost, $sformatf(
                     "the model declared %0d losses of frame after the damaged marker",
                     rx_env.predictor.aligner.lof_events.size() - lost));
    bei_sum_finish(1'b1, 0);
  endtask

  // RX_SRST written in the cycle in which an uncorrectable frame finishes output, so that the
  // reset holds before the next take, with more such frames in flight, held over a few frames
  task automatic test_bei_sum_rx_srst();
    int start;
    int finish;
    watchdog_cycles = 120 * FRAME_WORDS;
    bei_sum_plan(GL_WINDOW + 1, GL_WINDOW + 1, 2, 6, 60);
    bei_plan.damaged.delete();
    for (int f = 0; f < BEI_SUM_FAR_FRAMES; f++) bei_plan.damaged.push_back(f);
    env.report.note("every far-end frame damaged");
    bei_sum_start();
    bei_read_takes(bei_plan.lead_frames + bei_plan.window + 4);

    // Output frames end every 320 cycles at a steady W
    env.report.check(frames_out() > 0, "no output frame before the receive reset");
    finish = int'(rx_env.predictor.frame_ends[$]) + FRAME_WORDS;
    while (finish < vif.cycle + 4) finish += FRAME_WORDS;
    while (bei_next_start - L_BACK + 1 < finish - 3) bei_read_take();
    bei_rx_reset_at(1'b1, finish);
    env.report.note($sformatf("RX_SRST written in cycle %0d, the expected end of an output frame, next take in cycle %0d",
                              finish, bei_next_start - L_BACK + 1));
    bei_read_takes(bei_plan.hold_frames);
    bei_rx_reset_at(1'b0, bei_last_start() + bei_plan.release_phase);
    bei_read_takes(6 + bei_plan.window + bei_plan.tail_frames);
    start = rx_env.predictor.aligner.sync_cycles.size();
    env.report.check(start >= 2, $sformatf("the model locked %0d times, expected a lock after the reset",
                                           start));
    bei_sum_finish(1'b1, 0);
  endtask

  // Many uncorrectable frames while TX_SRST holds, so that frame 0 after the release carries
  // a saturated sum
  task automatic test_bei_sum_saturate();
    int held;
    int taken;
    longint pending;
    watchdog_cycles = (BEI_SATURATE_HOLD_LIMIT + 80) * FRAME_WORDS;
    bei_sum_plan(GL_WINDOW, GL_WINDOW, 1, 1, 90);
    bei_plan.squares = 60;
    bei_plan.damaged.delete();
    for (int f = 0; f < BEI_SUM_FAR_FRAMES; f++) bei_plan.damaged.push_back(f);
    env.report.note("every far-end frame damaged with 60 squares");
    bei_sum_start();
    bei_read_takes(bei_plan.lead_frames + bei_plan.window + 4);

    // Frame f at the last take is sent, because TX_SRST is set after its word 0
    taken = bei_last_start() - L_BACK;
    bei_tx_reset_at(1'b1, bei_last_start() + bei_plan.event_phase);
    held = 0;
    pending = 0;
    while (pending <= BEI_MAX + BEI_SATURATE_MARGIN && held < BEI_SATURATE_HOLD_LIMIT) begin
      bei_read_take();
      held++;
      pending = rx_env.feedback.uncorr_between(taken, vif.cycle - 1);
      if (held % 20 == 0)
        env.report.note($sformatf("cycle %0d: %0d frames under TX_SRST, %0d uncorrectable codewords since the last take",
                                  vif.cycle, held, pending));
    end
    env.report.check(pending > BEI_MAX, $sformatf(
                     "%0d uncorrectable codewords in %0d frames under TX_SRST, the test needs over 65,535",
                     pending, held));
    bei_tx_reset_at(1'b0, bei_last_start() + bei_plan.release_phase);
    bei_read_takes(bei_plan.tail_frames);
    bei_sum_finish(1'b1, 1);
    env.report.check(env.scoreboard.feedback_saturated > 0, $sformatf(
                     "%0d transmitted frames with BEI 65,535 predicted", env.scoreboard.feedback_saturated));
  endtask

  // TX_SRST set between the take and word 0 of a frame, which is then not sent, and later in
  // the cycle of word 0 of a frame, which is sent. Both times frame 0 after the release
  // carries the counts from the take of the last frame sent.
  task automatic test_bei_sum_tx_srst();
    int start;
    watchdog_cycles = 100 * FRAME_WORDS;
    bei_sum_plan(GL_WINDOW, GL_WINDOW, 2, 6, 60);
    bei_sum_start();
    bei_read_takes(bei_plan.lead_frames + bei_plan.window + 4);
    start = bei_last_start();
    bei_tx_reset_at(1'b1, start - 1 - bei_plan.random.below(4));
    env.report.note($sformatf("TX_SRST set %0d cycles before word 0 of the frame at cycle %0d",
                              start - last_access(), start));
    bei_read_takes(bei_plan.hold_frames);
    bei_tx_reset_at(1'b0, bei_last_start() + bei_plan.release_phase);
    bei_read_takes(bei_plan.tail_frames);
    start = bei_last_start();
    bei_tx_reset_at(1'b1, start);
    env.report.note($sformatf("TX_SRST set in the cycle of word 0 of the frame at cycle %0d", start));
    bei_read_takes(bei_plan.hold_frames);
    bei_tx_reset_at(1'b0, bei_last_start() + bei_plan.release_phase);
    bei_read_takes(bei_plan.tail_frames);
    bei_sum_finish(1'b1, 0);
  endtask

  // Switch a LINE_CFG setting for some frames, the write placed before the transmit boundary
  // of the frame after the last take
  task automatic bei_line_episode(logic [31:0] setting, string name);
    int first;
    bei_write_at(REG_LINE_CFG, setting, bei_last_start() + bei_plan.event_phase % (FRAME_WORDS - 20));
    first = bei_last_start() + FRAME_WORDS;
    env.report.note($sformatf("cycle %0d: %s on from the frame at cycle %0d", last_access(), name,
                              first));
    bei_read_takes(bei_plan.hold_frames + 1);
    bei_write_at(REG_LINE_CFG, 32'h0, bei_last_start() + bei_plan.release_phase % (FRAME_WORDS - 20));
    for (int start = first; start <= bei_last_start(); start += FRAME_WORDS)
      if (setting[LINE_LOOPBACK]) bei_looped_starts.push_back(start);
    env.report.note($sformatf("cycle %0d: %s off from the frame at cycle %0d", last_access(), name,
                              bei_last_start() + FRAME_WORDS));
  endtask

  // PRBS_GEN_EN and then LINE_LOOPBACK for some frames, with the counts of the frames not sent
  // carried by the next frame sent. Looped frames carry the far-end line, so the transmit
  // line is checked frame by frame instead of replayed.
  task automatic test_bei_sum_loopback();
    int bad;
    int first_bad;
    int looped_bad;
    watchdog_cycles = 100 * FRAME_WORDS;
    bei_sum_plan(GL_WINDOW, GL_WINDOW, 2, 6, 60);
    bei_sum_start();
    bei_read_takes(bei_plan.lead_frames + bei_plan.window + 4);
    bei_line_episode(32'h1 << LINE_PRBS_GEN, "PRBS generator");
    bei_read_takes(bei_plan.tail_frames);
    bei_line_episode(32'h1 << LINE_LOOPBACK, "line loopback");
    bei_read_takes(bei_plan.tail_frames);
    bei_sum_finish(1'b0, 0);

    // Looped frames are rx_line_data two cycles late
    looped_bad = 0;
    foreach (bei_looped_starts[i]) begin
      bad = loop_mismatches(bei_looped_starts[i], bei_looped_starts[i] + FRAME_WORDS - 1, first_bad);
      if (bad != 0) begin
        looped_bad++;
        if (looped_bad <= 2)
          rx_env.scoreboard.record_failure(first_bad, "rx_line_data of two cycles before",
                                           "another tx_line_data word");
      end
    end
    env.report.check(bei_looped_starts.size() > 0 && looped_bad == 0, $sformatf(
                     "%0d of %0d looped transmit frames differ from rx_line_data", looped_bad,
                     bei_looped_starts.size()));
    env.report.check(env.scoreboard.sent_starts.size() > 0, "no sent frame listed");
  endtask

  // Run a BEI sum test by name, returning zero for an unknown name
  task automatic run_bei_sum_test(string name, output bit found);
    found = 1'b1;
    bei_plan = new(seed * 11 + 5);
    case (name)
      "gl_bei_sum_lock": test_bei_sum_lock();
      "gl_bei_sum_take_cycle": test_bei_sum_take_cycle();
      "gl_bei_sum_w2_6": test_bei_sum_w(2, 6);
      "gl_bei_sum_w6_2": test_bei_sum_w(6, 2);
      "gl_bei_sum_lof": test_bei_sum_lof();
      "gl_bei_sum_rx_srst": test_bei_sum_rx_srst();
      "gl_bei_sum_saturate": test_bei_sum_saturate();
      "gl_bei_sum_tx_srst": test_bei_sum_tx_srst();
      "gl_bei_sum_loopback": test_bei_sum_loopback();
      default: found = 1'b0;
    endcase
  endtask
