// GCC, loopback and far-end tests of the top-level testbench

  localparam int GL_WINDOW = 2;
  localparam int GCC_PHASES = 4;
  localparam int GCC_PHASE_FRAMES = 4;
  localparam int LOOP_SWITCHES = 3;
  localparam int SWITCH_PHASE_MIN = 20;
  localparam int SWITCH_PHASE_SPAN = 260;
  // A transmit write applies from frame f when it completes before T(f) - 12
  localparam int TX_WRITE_LEAD = 12;
  localparam int LOOP_EDGE_MARGIN = 12;
  localparam int POLL_PHASE = 150;
  localparam int FAR_SINK_READY = 95;
  localparam int LINE_CLIENT_LOOPBACK = 3;
  localparam logic [31:0] ALIGN_CFG_FAST_LOSS = 32'h0001_0208;
  localparam int LOOP_POLLS = 11;
  localparam int FAR_POLLS = 12;

  typedef struct {
    int status_cycle;
    logic [31:0] status;
    int irq_cycle;
    logic [31:0] irq_status;
    int clear_cycle;
  } feedback_poll_t;

  acf_far_end far_end;
  acf_gcc_ready_pattern ready_pattern;
  bit pattern_driving;
  bit own_predicting;
  bit loop_filter;
  gcc_frame_t gcc_frames_out[$];
  logic [7:0] gcc_frame_bytes[$];
  int gcc_taken_cycles[$];
  logic [7:0] gcc_taken_bytes[$];
  frame_start_t output_starts[$];
  bit output_looped[$];
  client_beat_t loop_beats[$];
  bit loop_users[$];
  int suppressed_words;
  feedback_poll_t feedback_polls[$];
  int far_switch_cycle;
  int edge_reads_bei;
  int edge_reads_frames;

  // Follow the receive model after each of its steps
  task automatic watch_model();
    int bytes_seen;
    int starts_seen;
    bytes_seen = 0;
    starts_seen = 0;
    forever begin
      acf_rx_predictor predictor;
      @(negedge vif.clk);
      #(CLOCK_PERIOD / 4);
      predictor = rx_env.predictor;

      // Note the GCC bytes of a frame as its row pair 1 leaves the window
      if (predictor.gcc_all.size() > bytes_seen) begin
        gcc_frames_out.push_back('{cycle: predictor.gcc[$].cycle, first: gcc_frame_bytes.size(),
                                   count: predictor.gcc_all.size() - bytes_seen});
        for (int i = bytes_seen; i < predictor.gcc_all.size(); i++)
          gcc_frame_bytes.push_back(predictor.gcc_all[i]);
        bytes_seen = predictor.gcc_all.size();
      end

      // Note each frame start with the overhead of its row pair 0
      if (predictor.frame_starts.size() > starts_seen) begin
        frame_start_t start;
        logic [31:0] line_cfg;
        starts_seen = predictor.frame_starts.size();
        start.cycle = predictor.frame_starts[$];
        start.block = predictor.model.deframer.block;
        start.counter = predictor.model.deframer.frame_counter;
        start.bdi = acf_deframer_model::field(predictor.model.deframer.info, OH_BDI_LSB, 1) != 0;
        start.bei = int'(acf_deframer_model::field(predictor.model.deframer.info, OH_BEI_LSB,
                                                   OH_BEI_W));
        output_starts.push_back(start);
        line_cfg = rx_env.reg_before(REG_LINE_CFG, int'(start.cycle) + RX_BOUNDARY_LAT);
        output_looped.push_back(line_cfg[LINE_CLIENT_LOOPBACK]);
      end

      // Look again until the writes before the boundary of the last start are all logged
      if (output_starts.size() != 0 &&
          vif.cycle <= output_starts[$].cycle + RX_BOUNDARY_LAT) begin
        logic [31:0] line_cfg;
        line_cfg = rx_env.reg_before(REG_LINE_CFG, int'(output_starts[$].cycle) + RX_BOUNDARY_LAT);
        output_looped[output_looped.size()-1] = line_cfg[LINE_CLIENT_LOOPBACK];
      end
      if (loop_filter) drop_looped_frames();
    end
  endtask

  // Client loopback state of the output frame of a block
  function automatic bit looped_block(int block);
    for (int i = output_starts.size() - 1; i >= 0; i--)
      if (output_starts[i].block == block) return output_looped[i];
    return 1'b0;
  endfunction

  // Keep the model words of frames output under client loopback from the scoreboard
  function automatic void drop_looped_frames();
    client_record_t kept[$];
    foreach (rx_env.predictor.clients[i]) begin
      if (looped_block(rx_env.predictor.clients[i].frame)) suppressed_words++;
      else kept.push_back(rx_env.predictor.clients[i]);
    end
    rx_env.predictor.clients = kept;
  endfunction

  // Step the receive model for the tests that sort m_client themselves
  task automatic run_own_predictor();
    logic [31:0] rx_cfg;
    logic [31:0] align_cfg;
    logic [31:0] ctrl;
    logic [31:0] ctrl_next;
    int seen;
    rx_cfg = reset_value(REG_RX_CFG);
    align_cfg = ALIGN_CFG_RESET;
    ctrl = '0;
    seen = 0;
    forever begin
      int cycle;
      @(negedge vif.clk);
      cycle = vif.cycle - 1;
      while (seen < env.log.apb.size() && env.log.apb[seen].cycle < cycle) begin
        apb_access_t access;
        access = env.log.apb[seen];
        seen++;
        if (!access.write || access.slverr) continue;
        if (access.addr == REG_RX_CFG)
          rx_cfg = merge_write(rx_cfg, access.data, access.strb, write_mask(REG_RX_CFG));
        if (access.addr == REG_ALIGN_CFG)
          align_cfg = merge_write(align_cfg, access.data, access.strb, write_mask(REG_ALIGN_CFG));
        if (access.addr == REG_CTRL)
          ctrl = merge_write(ctrl, access.data, access.strb, write_mask(REG_CTRL));
      end
      // Look ahead at a CTRL write that completes in this cycle, as the predictor does
      ctrl_next = ctrl;
      for (int i = seen; i < env.log.apb.size() && env.log.apb[i].cycle == cycle; i++) begin
        apb_access_t access;
        access = env.log.apb[i];
        if (access.write && !access.slverr && access.addr == REG_CTRL)
          ctrl_next = merge_write(ctrl_next, access.data, access.strb, write_mask(REG_CTRL));
      end
      if (own_predicting)
        rx_env.predictor.step(cycle, line, ctrl[CTRL_RX_SRST] || cycle < env.log.reset_release,
                              ctrl_next[CTRL_RX_SRST], rx_cfg, align_cfg);
    end
  endtask

  // Compare decoded words with the model and keep every other word for the loopback check
  task automatic run_own_monitor();
    forever begin
      int cycle;
      bit decoded;
      @(posedge vif.clk);
      rx_env.scoreboard.watch_gcc(vif.cycle, vif.m_gcc_tvalid === 1'b1, vif.m_gcc_tready === 1'b1,
                                  vif.m_gcc_tdata);
      if (!own_predicting) continue;
      cycle = vif.cycle;
      decoded = rx_env.predictor.clients.size() != 0 && rx_env.predictor.clients[0].cycle == cycle;
      if (vif.m_client_tvalid === 1'b1 && !decoded) begin
        loop_beats.push_back('{cycle: cycle, data: vif.m_client_tdata, dest: vif.m_client_tdest});
        loop_users.push_back(vif.m_client_tuser === 1'b1);
        rx_env.scoreboard.sample_client(cycle, 1'b0, '0, 0, 1'b0);
      end else begin
        rx_env.scoreboard.sample_client(cycle, vif.m_client_tvalid === 1'b1, vif.m_client_tdata,
                                        int'(vif.m_client_tdest), vif.m_client_tuser === 1'b1);
      end
      if (vif.m_gcc_tvalid === 1'b1 && vif.m_gcc_tready === 1'b1)
        rx_env.scoreboard.sample_gcc(cycle, vif.m_gcc_tdata);
    end
  endtask

  // Drive m_gcc_tready from the pattern after the plain sink has set it
  task automatic drive_ready_pattern();
    forever begin
      @(negedge vif.clk);
      #(CLOCK_PERIOD / 8);
      if (pattern_driving) vif.m_gcc_tready = ready_pattern.next();
    end
  endtask

  task automatic record_m_gcc();
    forever begin
      @(posedge vif.clk);
      if (vif.m_gcc_tvalid === 1'b1 && vif.m_gcc_tready === 1'b1) begin
        gcc_taken_cycles.push_back(vif.cycle);
        gcc_taken_bytes.push_back(vif.m_gcc_tdata);
      end
    end
  endtask

  task automatic set_ready_pattern(bit fall_behind);
    if (ready_pattern.randomize() with {overflow == fall_behind;} == 0)
      env.abort("ready pattern constraints failed");
    env.report.note($sformatf("cycle %0d: m_gcc %s", vif.cycle, ready_pattern.describe()));
  endtask

  // Start the far end at an offset, then lock the receiver on it
  task automatic start_far_run(acf_tb_scenario step, bit own_model, int window = GL_WINDOW);
    far_end.shifter.offset = step.offset;
    far_end.chan = 2'(line_random.below(3));
    far_end.enabled = 1'b1;
    far_switch_cycle = vif.cycle;
    line.keep_words = 1'b1;
    env.report.note($sformatf("far end on with channelization %0d at offset %0d", far_end.chan,
                              step.offset));
    env.tx_reset(1'b1);
    rx_reset(1'b1);
    env.apb.write(REG_RX_CFG, 32'(window));
    env.apb.write(REG_ALIGN_CFG, ALIGN_CFG_RESET);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    apply_scenario(step);
    env.gcc_sink.ready_percent = FAR_SINK_READY;
    set_dests(step.chan);
    if (own_model) own_predicting = 1'b1;
    else rx_env.predicting = 1'b1;
    rx_reset(1'b0);
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.tx_start(2'(step.chan));
    rx_env.read_counters();
  endtask

  // Stop the traffic and let the receive output run out. The model keeps stepping, because
  // the transmitted frames up to the final TX_SRST report its state.
  task automatic drain_receive();
    wait_output_phase(POLL_PHASE);
    rx_env.read_counters();
    env.client.enabled = 1'b0;
    env.gcc.enabled = 1'b0;
    pattern_driving = 1'b0;
    env.gcc_sink.ready_percent = 100;
    env.wait_cycles(2 * FRAME_WORDS);
  endtask

  // Client words lost on the transmit side, which end to end checks allow
  task automatic read_tx_drops(output int drops);
    logic [31:0] value;
    drops = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      env.apb.read(REG_TX_DROP + 12'(4 * ch), value);
      drops += int'(value);
    end
  endtask

  // Transmit epoch of the run, cut to its whole frames before a cycle
  function automatic bit run_epoch(int end_cycle, output epoch_t epoch);
    epoch_t epochs[$];
    env.scoreboard.build_epochs(end_cycle, epochs);
    if (epochs.size() == 0 || epochs[$].t0 < 0) begin
      env.report.check(1'b0, "no transmit frame 0 found for the run");
      return 1'b0;
    end
    env.scoreboard.clear_feedback();
    env.scoreboard.find_sent_frames(epochs);
    epoch = epochs[$];
    epoch.frames = (end_cycle - epoch.t0) / FRAME_WORDS;

    // End before the first slot of the next frame leaves its FIFO, which the replay does not model
    epoch.stop = epoch.t0 + FRAME_WORDS * epoch.frames + slot_word(0) - L_TX - 1;
    return 1'b1;
  endfunction

  function automatic void frame_words_at(int start, output frame_words_t words);
    foreach (words[k]) words[k] = env.log.tx_words.exists(start + k) ? env.log.tx_words[start+k] : '0;
  endfunction

  // GCC count of the transmitted frame starting in a cycle
  function automatic int tx_gcc_count(int start);
    line_t word;
    word = env.log.tx_words[start];
    return int'(word[OH_GCC_CNT_LSB+:OH_GCC_CNT_W] ^
                env.model.scramble_mask[0][OH_GCC_CNT_LSB+:OH_GCC_CNT_W]);
  endfunction

  function automatic int tx_bei(int start);
    line_t word;
    word = env.log.tx_words[start];
    return int'(word[OH_BEI_LSB+:OH_BEI_W] ^ env.model.scramble_mask[0][OH_BEI_LSB+:OH_BEI_W]);
  endfunction

  // Replay the receive GCC FIFO with its writes at the specified cycles against m_gcc, and
  // GCC_DROP against the drops of the replay
  function automatic void check_gcc_fifo();
    logic [7:0] delivered[$];
    count_step_t drops[$];
    bit ok;
    int same;
    ok = replay_gcc_fifo(gcc_frames_out, gcc_frame_bytes, gcc_taken_cycles, delivered, drops);
    same = 0;
    while (same < delivered.size() && same < gcc_taken_bytes.size() &&
           delivered[same] == gcc_taken_bytes[same])
      same++;
    env.report.check(ok && same == delivered.size() && same == gcc_taken_bytes.size(), $sformatf(
                     "m_gcc follows the 512-byte FIFO with writes at D(f, 1) + %0d + n for %0d of %0d bytes, the replay delivers %0d%s",
                     GCC_WRITE_LAT, same, gcc_taken_bytes.size(), delivered.size(),
                     ok ? "" : " and runs empty on a take"));
    if (same < gcc_taken_bytes.size())
      rx_env.scoreboard.record_failure(gcc_taken_cycles[same], $sformatf(
                                       "m_gcc %02h", same < delivered.size() ? delivered[same] : 8'h0),
                                       $sformatf("m_gcc %02h", gcc_taken_bytes[same]));
    else if (same < delivered.size())
      rx_env.scoreboard.record_failure(vif.cycle, $sformatf("m_gcc %02h", delivered[same]),
                                       "no byte");
    env.report.check(drops.size() != 0, "no received GCC byte found the FIFO full");
    rx_env.check_counter("GCC_DROP", REG_GCC_DROP, drops, SHOW_GCC_DROP);
    env.report.note($sformatf(
                    "GCC FIFO: %0d bytes in the output frames, %0d delivered in order, %0d dropped",
                    gcc_frame_bytes.size(), delivered.size(), drops.size()));
  endfunction

  // The bytes of the output frames are the s_gcc stream, independent of the model
  function automatic void check_gcc_source();
    int start;
    int wrong;
    start = -1;
    for (int k = 0; k + 16 <= env.log.gcc_beats.size() && start < 0; k++) begin
      bit same;
      same = 1'b1;
      for (int n = 0; n < 16 && n < gcc_frame_bytes.size() && same; n++)
        same = env.log.gcc_beats[k+n].data == gcc_frame_bytes[n];
      if (same) start = k;
    end
    env.report.check(start >= 0, "the bytes of the first output frame are not in the s_gcc stream");
    if (start < 0) return;
    wrong = 0;
    foreach (gcc_frame_bytes[n])
      if (start + n >= env.log.gcc_beats.size() ||
          env.log.gcc_beats[start+n].data != gcc_frame_bytes[n])
        wrong++;
    env.report.check(wrong == 0, $sformatf(
                     "%0d of %0d bytes of the output frames differ from s_gcc from byte %0d on",
                     wrong, gcc_frame_bytes.size(), start));
    env.report.note($sformatf("output frames carry s_gcc bytes %0d..%0d", start,
                              start + gcc_frame_bytes.size() - 1));
  endfunction

  // GCC at 256 bytes a frame through the line, with m_gcc falling behind at times
  task automatic test_gcc_full();
    int stop_cycle;
    int full_frames;
    int drops;
    logic [31:0] value;
    watchdog_cycles = 48 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == GL_WINDOW;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
          gcc_valid_percent == 100;
        } == 0)
      env.abort("scenario constraints failed");
    rx_env.scoreboard.gcc_lossy = 1'b1;
    rx_env.gcc_drops_allowed = 1'b1;
    set_ready_pattern(1'b0);
    pattern_driving = 1'b1;
    start_e2e(rx_env.scenario, GL_WINDOW);
    wait_output_frames(2, (GL_WINDOW + 8) * FRAME_WORDS);

    // Alternate patterns that fall behind and keep up, reading GCC_DROP at random
    for (int phase = 0; phase < GCC_PHASES; phase++) begin
      int target;
      set_ready_pattern(phase % 2 == 0);
      target = frames_out() + GCC_PHASE_FRAMES;
      while (frames_out() < target) begin
        env.wait_cycles(1 + line_random.below(FRAME_WORDS));
        rx_env.read_counter(REG_GCC_DROP);
      end
    end
    wait_output_phase(POLL_PHASE);
    rx_env.read_counters();

    // Stop the source and drain m_gcc
    env.gcc.enabled = 1'b0;
    stop_cycle = vif.cycle;
    pattern_driving = 1'b0;
    env.gcc_sink.ready_percent = 100;
    env.report.note($sformatf("cycle %0d: s_gcc stopped, m_gcc always ready", stop_cycle));
    wait_output_frames(GL_WINDOW + 4, (GL_WINDOW + 8) * FRAME_WORDS);
    env.wait_cycles(2 * GCC_FIFO_BYTES);
    wait_output_phase(POLL_PHASE);
    rx_env.read_counters();
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check(value[irq_bit["GCC_DROP"]], $sformatf(
                     "cycle %0d: IRQ_STATUS 0x%08h without the GCC drop bit", last_access(), value));
    env.apb.write(REG_IRQ_STATUS, 32'h1 << irq_bit["GCC_DROP"]);
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check(!value[irq_bit["GCC_DROP"]], $sformatf(
                     "cycle %0d: IRQ_STATUS 0x%08h, GCC drop bit set again with m_gcc drained",
                     last_access(), value));
    read_tx_drops(drops);
    drain_receive();

    // Every frame sent while s_gcc ran carries 256 bytes
    full_frames = 0;
    for (int f = 1; env.log.t0_online + FRAME_WORDS * (f + 1) - L_GCC < stop_cycle; f++) begin
      int count;
      count = tx_gcc_count(env.log.t0_online + FRAME_WORDS * f);
      env.report.check(count == GCC_BYTES_PER_FRAME, $sformatf(
                       "transmit frame %0d carries %0d GCC bytes with s_gcc always valid", f, count));
      full_frames++;
    end
    env.report.note($sformatf("%0d transmit frames with 256 GCC bytes", full_frames));

    // Receive side against the model, the FIFO replay and s_gcc
    rx_env.check_ports();
    rx_env.check_counters();
    rx_env.check_end_to_end(1'b1, drops);
    check_gcc_fifo();
    check_gcc_source();
    env.tx_finish();
    check_feedback();
  endtask

  // LINE_CFG value in force for transmit frame f
  function automatic logic [31:0] tx_line_cfg(int t0, int frame);
    logic [31:0] value;
    value = reset_value(REG_LINE_CFG);
    foreach (env.log.apb[i]) begin
      apb_access_t access;
      access = env.log.apb[i];
      if (!access.write || access.slverr || access.addr != REG_LINE_CFG) continue;
      if (access.cycle >= t0 + FRAME_WORDS * frame - TX_WRITE_LEAD) continue;
      value = merge_write(value, access.data, access.strb, write_mask(REG_LINE_CFG));
    end
    return value;
  endfunction

  // Looped frames against rx_line_data, own frames against the transmit model
  function automatic void check_line_loop_frames(int end_cycle);
    epoch_t epoch;
    acf_tx_model reference;
    acf_mode_seq sequencer;
    mode_id_t modes[];
    acf_tx_frame observed[];
    acf_tx_frame none[];
    bit looped[];
    frame_words_t previous;
    int loop_frames;
    int own_frames;
    int parity_frames;
    int changes;
    int wrong;
    if (!run_epoch(end_cycle, epoch)) return;
    reference = new(env.bch);
    sequencer = new();
    modes = new[epoch.frames];
    observed = new[epoch.frames];
    looped = new[epoch.frames];
    env.scoreboard.observed_slots = new[epoch.frames];
    loop_frames = 0;
    own_frames = 0;
    parity_frames = 0;
    changes = 0;
    for (int f = 0; f < epoch.frames; f++) begin
      logic [31:0] tx_cfg;
      logic [31:0] line_cfg;
      tx_cfg = env.scoreboard.reg_at_frame(epoch, f, REG_TX_CFG);
      modes[f] = sequencer.next_frame(32'(f), tx_cfg[1:0], tx_cfg[2], f == 0);
      line_cfg = tx_line_cfg(epoch.t0, f);
      looped[f] = line_cfg[LINE_LOOPBACK];
      if (f > 0 && looped[f] != looped[f-1]) changes++;
    end

    for (int f = 0; f < epoch.frames; f++) begin
      int start;
      start = epoch.t0 + FRAME_WORDS * f;
      observed[f] = null;
      env.scoreboard.observed_slots[f] = 0;

      // Looped frame, word for word two cycles after rx_line_data
      if (looped[f]) begin
        int bad;
        int first_bad;
        bad = loop_mismatches(start, start + FRAME_WORDS - 1, first_bad);
        env.report.check(bad == 0, $sformatf(
                         "looped transmit frame %0d: %0d words differ from rx_line_data two cycles before, first in cycle %0d",
                         f, bad, first_bad));
        if (bad != 0)
          rx_env.scoreboard.record_failure(first_bad, "rx_line_data of two cycles before",
                                           "another tx_line_data word");
        loop_frames++;
        continue;
      end

      // Own frame with its fields, and its parity when the block before it was sent
      begin
        frame_words_t words;
        frame_words_t expected;
        logic [OH_MARKER_W-1:0] marker;
        frame_words_at(start, words);
        observed[f] = new();
        env.model.parse_frame(words, observed[f], marker);
        env.scoreboard.observed_slots[f] = FRAME_SLOTS;
        env.report.check(marker == MARKER && observed[f].counter == OH_FC_W'(f) &&
                         observed[f].mode == modes[f], $sformatf(
                         "own transmit frame %0d at cycle %0d: marker %0s, counter %0d, mode 0x%04h, expected mode 0x%04h",
                         f, start, marker == MARKER ? "good" : "bad", observed[f].counter,
                         observed[f].mode, modes[f]));
        if (f == 0 || !looped[f-1]) begin
          if (f == 0) begin
            reference.restart();
          end else begin
            for (int r = 0; r < ROW_W; r++)
            for (int i = 0; i < ROW_W; i++)
            reference.previous_cols[r][i] = previous[i/2][ROW_W*(i%2)+r];
          end
          reference.encode_frame(observed[f], expected);
          wrong = 0;
          foreach (words[k]) if (words[k] != expected[k]) wrong++;
          env.report.check(wrong == 0, $sformatf(
                           "own transmit frame %0d: %0d words differ from the fields re-encoded on the block before",
                           f, wrong));
          parity_frames++;
        end
        env.scoreboard.check_feedback_frame(start);
        previous = words;
        own_frames++;
      end
    end
    env.report.check(changes == 2 * LOOP_SWITCHES, $sformatf(
                     "line loopback changed %0d times between frames, expected %0d", changes,
                     2 * LOOP_SWITCHES));

    // Slots and GCC bytes of the own frames from s_client and s_gcc
    wrong = env.scoreboard.replay_client(epoch, L_TX, modes, none, observed, 1'b1);
    env.report.check(wrong == 0, $sformatf("%0d client slots of own frames differ from s_client",
                                           wrong));
    wrong = env.scoreboard.replay_gcc(epoch, L_GCC, none, observed, 1'b1);
    env.report.check(wrong == 0, $sformatf("%0d GCC fields of own frames differ from s_gcc", wrong));
    env.report.note($sformatf(
                    "transmit frames 0..%0d: %0d looped, %0d own, %0d own frames re-encoded",
                    epoch.frames - 1, loop_frames, own_frames, parity_frames));
    env.scoreboard.report_feedback();
  endfunction

  // Line loopback on and off, with client traffic and far-end frames on the receiver
  task automatic test_line_loopback_far();
    int end_cycle;
    watchdog_cycles = 40 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == GL_WINDOW;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_far_run(rx_env.scenario, 1'b0);
    wait_output_frames(2, (GL_WINDOW + 8) * FRAME_WORDS);

    // Switch at random points of the transmit frame, away from the write deadline
    for (int s = 0; s < 2 * LOOP_SWITCHES; s++) begin
      env.wait_frames(1 + line_random.below(2),
                      SWITCH_PHASE_MIN + line_random.below(SWITCH_PHASE_SPAN));
      env.apb.write(REG_LINE_CFG, s % 2 == 0 ? 32'h1 << LINE_LOOPBACK : 32'h0);
      env.report.note($sformatf("cycle %0d: line loopback %s", last_access(),
                                s % 2 == 0 ? "on" : "off"));
    end
    env.wait_frames(2, POLL_PHASE);
    end_cycle = vif.cycle;
    drain_receive();
    rx_env.check_ports();
    rx_env.check_counters();
    check_line_loop_frames(end_cycle);
    check_feedback();
  endtask

  // Looped m_client words against the slot stream of the transmitted frames
  function automatic void check_looped_words();
    epoch_t epoch;
    client_t slot_data[int];
    int slot_dest[int];
    int latency;
    int wrong;
    int missing;
    int stray;
    int intervals;
    int first_offsets[$];
    int last_offsets[$];
    if (!run_epoch(vif.cycle - 1, epoch)) return;

    // Slot stream by FIFO exit cycle
    for (int f = 0; f < epoch.frames; f++) begin
      frame_words_t words;
      acf_tx_frame frame;
      logic [OH_MARKER_W-1:0] marker;
      int start;
      start = epoch.t0 + FRAME_WORDS * f;
      frame_words_at(start, words);
      frame = new();
      env.model.parse_frame(words, frame, marker);
      for (int j = 0; j < FRAME_SLOTS; j++) begin
        slot_data[start+slot_word(j)-L_TX] = frame.slots[j];
        slot_dest[start+slot_word(j)-L_TX] = j % chan_number(frame.mode.cur_chan);
      end
    end

    // One latency from the first looped client word
    latency = -1;
    foreach (loop_beats[i]) begin
      if (loop_beats[i].data == '0) continue;
      foreach (slot_data[leave])
        if (slot_data[leave] == loop_beats[i].data) latency = loop_beats[i].cycle - leave;
      break;
    end
    env.report.check(loop_beats.size() != 0 && latency >= 0, $sformatf(
                     "%0d m_client words outside the decoded frames, none found in the slot stream",
                     loop_beats.size()));
    if (latency < 0) return;

    // Each word as its slot left the FIFO, with the slot channel and tuser low
    wrong = 0;
    foreach (loop_beats[i]) begin
      int leave;
      leave = loop_beats[i].cycle - latency;
      if (slot_data.exists(leave) && slot_data[leave] == loop_beats[i].data &&
          slot_dest[leave] == int'(loop_beats[i].dest) && !loop_users[i])
        continue;
      wrong++;
      if (wrong <= 2) begin
        $display("tb_top: FAIL m_client cycle %0d: word %08h.. tdest %0d tuser %0d, slot leaving in cycle %0d has %08h.. channel %0d",
                 loop_beats[i].cycle, loop_beats[i].data[31:0], loop_beats[i].dest, loop_users[i],
                 leave, slot_data.exists(leave) ? slot_data[leave][31:0] : 32'h0,
                 slot_dest.exists(leave) ? slot_dest[leave] : -1);
        rx_env.scoreboard.record_failure(loop_beats[i].cycle, "looped slot word or decoded word",
                                         $sformatf("word %08h..", loop_beats[i].data[31:0]));
      end
    end
    env.report.check(wrong == 0, $sformatf(
                     "%0d of %0d m_client words are neither decoded words of the model nor the slot stream at %0d cycles",
                     wrong, loop_beats.size(), latency));

    // Looped stretches start and stop at the receive frame boundaries
    intervals = 0;
    missing = 0;
    stray = loop_beats.size();
    for (int i = 0; i < output_starts.size(); i++) begin
      longint on_cycle;
      longint off_cycle;
      int first;
      int last;
      int count;
      if (!output_looped[i] || (i > 0 && output_looped[i-1])) continue;
      on_cycle = output_starts[i].cycle;
      off_cycle = -1;
      for (int k = i + 1; k < output_starts.size() && off_cycle < 0; k++)
        if (!output_looped[k]) off_cycle = output_starts[k].cycle;
      if (off_cycle < 0) continue;
      intervals++;
      first = -1;
      last = -1;
      count = 0;
      foreach (loop_beats[b]) begin
        if (loop_beats[b].cycle < on_cycle - LOOP_EDGE_MARGIN ||
            loop_beats[b].cycle > off_cycle + LOOP_EDGE_MARGIN)
          continue;
        if (first < 0) first = loop_beats[b].cycle;
        last = loop_beats[b].cycle;
        count++;
      end
      stray -= count;
      if (first < 0) begin
        env.report.check(1'b0, $sformatf("no looped word between frame starts %0d and %0d",
                                         on_cycle, off_cycle));
        continue;
      end
      for (int c = first; c <= last; c++) begin
        bit seen;
        if (!slot_data.exists(c - latency)) continue;
        seen = 1'b0;
        foreach (loop_beats[b]) if (loop_beats[b].cycle == c) seen = 1'b1;
        if (!seen) missing++;
      end
      first_offsets.push_back(first - int'(on_cycle));
      last_offsets.push_back(last - int'(off_cycle));
      env.report.note($sformatf(
                      "client loopback from output frame start %0d to %0d: %0d words, first at %0d, last at %0d",
                      on_cycle, off_cycle, count, first - int'(on_cycle), last - int'(off_cycle)));
    end
    env.report.check(intervals == LOOP_SWITCHES, $sformatf(
                     "%0d client loopback stretches, expected %0d", intervals, LOOP_SWITCHES));
    env.report.check(missing == 0, $sformatf("%0d slots missing inside the looped stretches",
                                             missing));
    env.report.check(stray == 0, $sformatf("%0d looped words outside the loopback frames", stray));
    foreach (first_offsets[i]) begin
      env.report.check(first_offsets[i] >= 0 && first_offsets[i] <= LOOP_EDGE_MARGIN &&
                       last_offsets[i] >= -LOOP_EDGE_MARGIN && last_offsets[i] <= LOOP_EDGE_MARGIN,
                       $sformatf("looped stretch %0d starts %0d and ends %0d cycles from its frame starts",
                                 i, first_offsets[i], last_offsets[i]));
      env.report.check(first_offsets[i] - first_offsets[0] <= 2 &&
                       first_offsets[0] - first_offsets[i] <= 2, $sformatf(
                       "looped stretch %0d starts %0d cycles after its frame start, the first %0d",
                       i, first_offsets[i], first_offsets[0]));
    end
    env.report.note($sformatf(
                    "%0d looped words at %0d cycles after their slot left the FIFO, %0d decoded words of looped frames withheld",
                    loop_beats.size(), latency, suppressed_words));
  endfunction

  // Client loopback on and off, with far-end frames decoded underneath
  task automatic test_client_loopback_far();
    watchdog_cycles = 40 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == GL_WINDOW;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
          valid_percent == 100;
        } == 0)
      env.abort("scenario constraints failed");
    loop_filter = 1'b1;
    start_far_run(rx_env.scenario, 1'b1);
    wait_output_frames(2, (GL_WINDOW + 8) * FRAME_WORDS);

    // Switch at random points of the output frame
    for (int s = 0; s < 2 * LOOP_SWITCHES; s++) begin
      wait_output_frames(1 + line_random.below(2), 4 * FRAME_WORDS);
      wait_output_phase(SWITCH_PHASE_MIN + line_random.below(SWITCH_PHASE_SPAN));
      env.apb.write(REG_LINE_CFG, s % 2 == 0 ? 32'h1 << LINE_CLIENT_LOOPBACK : 32'h0);
      env.report.note($sformatf("cycle %0d: client loopback %s", last_access(),
                                s % 2 == 0 ? "on" : "off"));
    end
    wait_output_frames(2, 4 * FRAME_WORDS);
    drain_receive();
    loop_filter = 1'b0;
    rx_env.check_ports();
    rx_env.check_counters();
    check_looped_words();
    env.tx_finish();
    check_feedback();
  endtask

  // Read a receive counter in a chosen cycle and keep the value for the final comparison
  task automatic read_counter_at(logic [11:0] addr, longint target);
    logic [31:0] value;
    int cycle;
    mon_bus.access_at(1'b0, addr, 32'h0, int'(target), value, cycle);
    rx_env.note_counter_read(addr, value, cycle);
  endtask

  // Read STATUS, IRQ_STATUS and BEI_ACC once per output frame, clearing the BDI and BEI bits.
  // BEI_ACC is also read in the cycle before or the cycle in which it shows the frame's BEI,
  // and RX_FRAMES in the cycle before or the cycle in which it shows the frame's end, so that
  // a count one cycle early or late fails.
  task automatic poll_feedback(int count);
    longint start;
    start = rx_env.predictor.frame_starts.size() != 0 ? rx_env.predictor.frame_starts[$] : -1;
    for (int p = 0; p < count; p++) begin
      feedback_poll_t poll;
      int stop;
      stop = vif.cycle + 4 * FRAME_WORDS;
      while ((rx_env.predictor.frame_starts.size() == 0 || rx_env.predictor.frame_starts[$] <= start) &&
             vif.cycle < stop)
        @(negedge vif.clk);
      env.report.check(rx_env.predictor.frame_starts.size() != 0 &&
                       rx_env.predictor.frame_starts[$] > start, $sformatf(
                       "cycle %0d: no output frame started for the poll", vif.cycle));
      start = rx_env.predictor.frame_starts[$];
      read_counter_at(REG_BEI_ACC, start + SHOW_BEI - 1 + p % 2);
      if (p % 2 == 1 && rx_env.predictor.bei.size() != 0 && rx_env.predictor.bei[$].cycle == start)
        edge_reads_bei++;
      wait_output_phase(POLL_PHASE);
      env.apb.read(REG_STATUS, poll.status);
      poll.status_cycle = last_access();
      env.apb.read(REG_IRQ_STATUS, poll.irq_status);
      poll.irq_cycle = last_access();
      env.apb.write(REG_IRQ_STATUS, (32'h1 << irq_bit["BDI"]) | (32'h1 << irq_bit["BEI"]));
      poll.clear_cycle = last_access();
      rx_env.read_counter(REG_BEI_ACC);
      feedback_polls.push_back(poll);
      read_counter_at(REG_RX_FRAMES, start + FRAME_WORDS - 1 + SHOW_FRAME_END - 1 + p % 2);
      if (p % 2 == 1 && rx_env.predictor.frame_ends.size() != 0 &&
          rx_env.predictor.frame_ends[$] == start + FRAME_WORDS - 1)
        edge_reads_frames++;
    end
  endtask

  // Output frame whose row pair 0 left last before a cycle
  function automatic int start_before(longint cycle);
    int found;
    found = -1;
    foreach (output_starts[i]) if (output_starts[i].cycle < cycle) found = i;
    return found;
  endfunction

  // Whether the model kept an uncorrectable codeword in the frame of a block, or cut it
  function automatic bit block_damaged(int block);
    foreach (rx_env.predictor.model.deframer.frames[k])
      if (rx_env.predictor.model.deframer.frames[k].block == block)
        return rx_env.predictor.model.deframer.frames[k].uncorr;
    return 1'b1;
  endfunction

  // BEI_ACC, its interrupt and the BEI sources, taken as row pair 0 leaves the window
  function automatic void check_bei_readback(int first_clear);
    count_step_t steps[$];
    int previous_clear;
    int wrong;
    int checked;
    int loop_nonzero;
    int far_nonzero;
    foreach (output_starts[i])
      if (output_starts[i].bei != 0)
        steps.push_back('{cycle: output_starts[i].cycle, amount: output_starts[i].bei});
    rx_env.check_counter("BEI_ACC", REG_BEI_ACC, steps, SHOW_BEI);

    // Interrupt bit 8 for a nonzero BEI since the last clear
    wrong = 0;
    previous_clear = first_clear;
    foreach (feedback_polls[p]) begin
      bit expected;
      expected = 1'b0;
      foreach (steps[s])
        if (steps[s].cycle + SHOW_BEI > previous_clear &&
            steps[s].cycle + SHOW_BEI <= feedback_polls[p].irq_cycle)
          expected = 1'b1;
      if (feedback_polls[p].irq_status[irq_bit["BEI"]] != expected) begin
        wrong++;
        if (wrong <= 2)
          rx_env.scoreboard.record_failure(feedback_polls[p].irq_cycle, $sformatf(
                                           "IRQ_STATUS BEI bit %0d", expected), $sformatf(
                                           "0x%08h", feedback_polls[p].irq_status));
      end
      previous_clear = feedback_polls[p].clear_cycle;
    end
    env.report.check(wrong == 0, $sformatf(
                     "IRQ_STATUS BEI bit wrong in %0d of %0d polls", wrong, feedback_polls.size()));

    // Received values against what the near and the far end sent, on clean frames
    wrong = 0;
    checked = 0;
    loop_nonzero = 0;
    far_nonzero = 0;
    foreach (output_starts[i]) begin
      frame_start_t start;
      int sent;
      start = output_starts[i];
      if (block_damaged(start.block)) continue;
      if (start.cycle < far_switch_cycle) begin
        int tx_cycle;
        tx_cycle = env.log.t0_online + FRAME_WORDS * int'(start.counter);
        if (!env.log.tx_words.exists(tx_cycle)) continue;
        sent = tx_bei(tx_cycle);
        if (sent != 0) loop_nonzero++;
      end else begin
        if (!far_end.bei_of.exists(int'(start.counter))) continue;
        sent = far_end.bei_of[int'(start.counter)];
        if (sent != 0) far_nonzero++;
      end
      checked++;
      if (start.bei != sent) begin
        wrong++;
        if (wrong <= 2)
          $display("tb_top: FAIL output frame %0d at cycle %0d: model BEI %0d, sent %0d",
                   start.counter, start.cycle, start.bei, sent);
      end
    end
    env.report.check(wrong == 0, $sformatf("%0d of %0d clean frames hold a BEI that was not sent",
                                           wrong, checked));
    env.report.check(loop_nonzero > 0 && far_nonzero > 0, $sformatf(
                     "nonzero BEI received in %0d looped and %0d far-end frames, expected both",
                     loop_nonzero, far_nonzero));
    env.report.note($sformatf("BEI: %0d clean frames checked, %0d nonzero from the own transmitter, %0d from the far end",
                              checked, loop_nonzero, far_nonzero));
  endfunction

  // STATUS.RX_BDI against the received BDI, and its interrupt on each rise. Both take the BDI
  // of a frame at its receive boundary and show it from B(f) + 3, well before the poll.
  function automatic void check_bdi_readback();
    int eligible;
    int same;
    int highs;
    int lows;
    int wrong;
    int index[$];
    eligible = 0;
    same = 0;
    highs = 0;
    lows = 0;
    foreach (feedback_polls[p]) begin
      int i;
      bit status;
      i = start_before(feedback_polls[p].status_cycle);
      index.push_back(-1);
      if (i < 1 || feedback_polls[p].status_cycle < far_switch_cycle) continue;
      if (output_starts[i-1].cycle != output_starts[i].cycle - FRAME_WORDS) continue;
      index[p] = i;
      status = feedback_polls[p].status[status_rx_bdi];
      eligible++;
      if (status == output_starts[i].bdi) begin
        same++;
      end else if (eligible - same <= 2) begin
        rx_env.scoreboard.record_failure(feedback_polls[p].status_cycle, $sformatf(
                                         "STATUS.RX_BDI %0d of the frame output from cycle %0d",
                                         output_starts[i].bdi, output_starts[i].cycle), $sformatf(
                                         "0x%08h", feedback_polls[p].status));
      end
      if (status) highs++;
      else lows++;
    end
    env.report.check(eligible > 0 && same == eligible, $sformatf(
                     "STATUS.RX_BDI follows the BDI of the frame being output in %0d of %0d polls",
                     same, eligible));
    env.report.check(highs > 0 && lows > 0, $sformatf(
                     "STATUS.RX_BDI high in %0d and low in %0d far-end polls, expected both", highs,
                     lows));

    // The BDI interrupt bit marks a rise since the previous poll
    wrong = 0;
    foreach (feedback_polls[p]) begin
      bit now;
      bit earlier;
      if (p == 0 || index[p] < 0 || index[p-1] != index[p] - 1) continue;
      now = output_starts[index[p]].bdi;
      earlier = output_starts[index[p]-1].bdi;
      if (feedback_polls[p].irq_status[irq_bit["BDI"]] != (now && !earlier)) begin
        wrong++;
        if (wrong <= 2)
          rx_env.scoreboard.record_failure(feedback_polls[p].irq_cycle, $sformatf(
                                           "IRQ_STATUS BDI bit %0d", now && !earlier), $sformatf(
                                           "0x%08h", feedback_polls[p].irq_status));
      end
    end
    env.report.check(wrong == 0, $sformatf("IRQ_STATUS BDI bit wrong in %0d polls", wrong));
    env.report.note($sformatf("RX_BDI: %0d polls, high in %0d, follows the frame being output",
                              eligible, highs));
  endfunction

  // BEI through the line loop, then BDI and BEI from a far end, with the local
  // loss of frame and uncorrectable counts checked on tx_line_data
  task automatic test_bdi_bei();
    int first_clear;
    int start_frame;
    int locks;
    watchdog_cycles = 56 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == GL_WINDOW;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
          offset == 0;
        } == 0)
      env.abort("scenario constraints failed");
    far_end.damage_loop = 1'b1;
    start_e2e(rx_env.scenario, GL_WINDOW);
    wait_output_frames(1, (GL_WINDOW + 8) * FRAME_WORDS);

    // Uncorrectable frames on the loop, whose counts come back as BEI
    start_frame = line.frame_counter + 2;
    far_end.add_loop_squares(start_frame);
    far_end.add_loop_squares(start_frame + 2);
    env.report.note($sformatf("squares on looped frames %0d and %0d", start_frame,
                              start_frame + 2));
    wait_output_phase(POLL_PHASE);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    first_clear = last_access();
    poll_feedback(LOOP_POLLS);

    // Far end from here, and loss of frame at the first bad marker
    env.apb.write(REG_ALIGN_CFG, ALIGN_CFG_FAST_LOSS);
    wait_output_frames(1, 4 * FRAME_WORDS);
    far_end.bdi_plan = '{0, 0, 0, 0, 0, 1, 1, 1, 0, 0, 0, 1, 1, 1, 1, 0, 0, 0};
    for (int f = 0; f < 24; f++) begin
      int kind;
      kind = line_random.below(100);
      far_end.bei_plan.push_back(kind < 50 ? 0 : kind < 85 ? 1 + line_random.below(4095) : 65535);
    end
    far_end.square_counters.push_back(int'(far_end.counter + 9));
    locks = rx_env.predictor.aligner.sync_cycles.size();
    far_end.shifter.offset = line_random.below(LINE_W);
    far_end.enabled = 1'b1;
    far_switch_cycle = vif.cycle;
    env.report.note($sformatf("cycle %0d: far end on at offset %0d", far_switch_cycle,
                              far_end.shifter.offset));
    wait_model_lock(locks, 8 * FRAME_WORDS);
    wait_output_frames(1, (GL_WINDOW + 6) * FRAME_WORDS);
    poll_feedback(FAR_POLLS);

    // Receive side against the model
    drain_receive();
    rx_env.check_ports();
    rx_env.check_counter("CORR_ONES", REG_CORR_ONES, rx_env.predictor.corr_ones, SHOW_CORR);
    rx_env.check_counter("CORR_ZEROS", REG_CORR_ZEROS, rx_env.predictor.corr_zeros, SHOW_CORR);
    rx_env.check_counter("UNCORR", REG_UNCORR, rx_env.predictor.uncorr, SHOW_FRAME_END);
    rx_env.check_counter("RX_FRAMES", REG_RX_FRAMES, rx_env.predictor.frames_out, SHOW_FRAME_END);
    rx_env.check_counter("LOF_EVENTS", REG_LOF_EVENTS, rx_env.predictor.aligner.lof_events, SHOW_LOF);
    env.report.check(rx_env.predictor.uncorr_frames > 0 &&
                     rx_env.predictor.aligner.lof_events.size() > 0, $sformatf(
                     "the model saw %0d uncorrectable frames and %0d losses of frame, expected both",
                     rx_env.predictor.uncorr_frames, rx_env.predictor.aligner.lof_events.size()));
    check_bei_readback(first_clear);
    check_bdi_readback();
    env.report.check(edge_reads_bei > 0 && edge_reads_frames > 0, $sformatf(
                     "%0d BEI_ACC and %0d RX_FRAMES reads in the first cycle that shows their event",
                     edge_reads_bei, edge_reads_frames));

    // Local loss of frame and uncorrectable counts in the transmitted overhead
    env.tx_finish();
    check_feedback();
  endtask

  // Start the helpers and run a test by name
  task automatic run_gl_test(string name);
    read_header();
    far_end = new(vif, line, env.bch, seed * 9 + 4, 0);
    ready_pattern = new(seed * 3 + 1);
    pattern_driving = 1'b0;
    own_predicting = 1'b0;
    loop_filter = 1'b0;
    suppressed_words = 0;
    far_switch_cycle = 1 << 30;
    edge_reads_bei = 0;
    edge_reads_frames = 0;
    mon_bus = new(vif, env.log, env.report);
    fork
      far_end.run();
      drive_ready_pattern();
      watch_model();
      record_m_gcc();
      run_own_predictor();
      run_own_monitor();
    join_none
    case (name)
      "gl_gcc_full": test_gcc_full();
      "gl_line_loopback": test_line_loopback_far();
      "gl_client_loopback": test_client_loopback_far();
      "gl_bdi_bei": test_bdi_bei();
      default: begin
        bit found;
        run_bei_sum_test(name, found);
        if (!found) $fatal(1, "tb_top: unknown test %s", name);
      end
    endcase
  endtask
