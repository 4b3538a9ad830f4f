// Monitor, counter and interrupt tests of the top-level testbench

  localparam int MON_SETTLE_FRAMES = 2;
  localparam int MON_GAP_HIGH = 8;
  localparam int MON_PHASE_PERCENT = 30;
  localparam int MON_DRAIN_CYCLES = 3 * FRAME_WORDS;
  // Error ratio past correction, for uncorrectable frames and returned BEI
  localparam real MON_HEAVY_RATIO = 1.2e-2;
  // Single errors of lanes 0 to 5 of issue cycle 1 of a block, all in one forward queue
  localparam int MON_DEFER_ROW = 16;
  localparam int MON_DEFER_COLUMN = 10;
  localparam int MON_DEFER_LANES = 6;

  acf_mon_header mon_header;
  acf_mon_bus mon_bus;
  acf_mon_counter mon_counters[MON_COUNTERS];
  acf_mon_irq mon_irq;
  acf_tb_random mon_random;
  bit mon_sampling;
  bit mon_framed[MON_COUNTERS];
  logic [31:0] mon_align_cfg;
  int mon_frame_cycles[$];
  int mon_record_starts[$];
  gcc_frame_t mon_gcc_frames[$];
  logic [7:0] mon_gcc_bytes[$];
  int mon_gcc_taken[$];
  logic [7:0] mon_gcc_taken_bytes[$];
  mon_read_t mon_polls[$];
  logic [11:0] mon_irq_status;
  logic [11:0] mon_irq_mask;
  logic [11:0] mon_status;
  logic [11:0] mon_rx_cfg;
  logic [11:0] mon_tx_cfg;
  logic [11:0] mon_line_cfg;

  // Compare the register header with the testbench, for every test
  function automatic void mon_check_header();
    acf_mon_header header;
    header = new(env.report);
    header.check_testbench();
  endfunction

  function automatic void mon_init();
    mon_header = new(env.report);
    mon_bus = new(vif, env.log, env.report);
    mon_irq = new(env.report);
    mon_random = new(seed * 17 + 11);
    for (int i = 0; i < MON_COUNTERS; i++)
      mon_counters[i] = new(mon_header.counter_name(i), mon_header.counter_offset(i), env.report,
                            MON_SHOW[i]);
    mon_irq_status = mon_header.offset("IRQ_STATUS");
    mon_irq_mask = mon_header.offset("IRQ_MASK");
    mon_status = mon_header.offset("STATUS");
    mon_rx_cfg = mon_header.offset("RX_CFG");
    mon_tx_cfg = mon_header.offset("TX_CFG");
    mon_line_cfg = mon_header.offset("LINE_CFG");
    mon_sampling = 1'b0;
    mon_align_cfg = ALIGN_CFG_RESET;
    foreach (mon_framed[i]) mon_framed[i] = 1'b0;
  endfunction

  // Sample the counter flops, the interrupt unit and the model frames after every edge
  task automatic mon_sample();
    int frames_seen;
    int bytes_seen;
    frames_seen = 0;
    bytes_seen = 0;
    forever begin
      int cycle;
      @(negedge vif.clk);
      #(CLOCK_PERIOD / 4);
      cycle = vif.cycle;

      // Finished model frames with the start of each, and the GCC bytes of each frame
      if (receive_test && rx_env.predictor.model.deframer.frames.size() > frames_seen) begin
        frames_seen = rx_env.predictor.model.deframer.frames.size();
        mon_frame_cycles.push_back(cycle - 1);
        mon_record_starts.push_back(int'(rx_env.predictor.frame_starts[$]));
      end
      if (receive_test && rx_env.predictor.gcc_all.size() > bytes_seen) begin
        mon_gcc_frames.push_back('{cycle: cycle - 1, first: mon_gcc_bytes.size(),
                                   count: rx_env.predictor.gcc_all.size() - bytes_seen});
        for (int i = bytes_seen; i < rx_env.predictor.gcc_all.size(); i++)
          mon_gcc_bytes.push_back(rx_env.predictor.gcc_all[i]);
        bytes_seen = rx_env.predictor.gcc_all.size();
      end
      if (!mon_sampling) continue;

      // Counter flops and the increments given to them
      for (int i = 0; i < MON_COUNTERS; i++)
        mon_counters[i].sample(cycle, mon_probe.value[i], mon_probe.increment[i]);

      // Interrupt status and pin
      mon_irq.sample(cycle, mon_probe.irq_status, vif.irq);
    end
  endtask

  // Note every byte that m_gcc hands over
  task automatic mon_take_gcc();
    forever begin
      @(posedge vif.clk);
      if (vif.m_gcc_tvalid === 1'b1 && vif.m_gcc_tready === 1'b1) begin
        mon_gcc_taken.push_back(vif.cycle);
        mon_gcc_taken_bytes.push_back(vif.m_gcc_tdata);
      end
    end
  endtask

  // Deposit a value into a counter flop, as test stimulus: saturation cannot be reached by
  // traffic in simulation, so the testbench places the count just below the limit
  task automatic mon_deposit(int index, logic [31:0] value);
    int cycle;
    @(negedge vif.clk);
    cycle = vif.cycle - 1;
    if (index < 0 || index >= MON_COUNTERS) env.abort($sformatf("no counter %0d to deposit into", index));
    mon_probe.deposit_value = value;
    mon_probe.deposit_index = index;
    mon_probe.deposit_request = 1'b1;
    while (mon_probe.deposit_request) #(CLOCK_PERIOD / 16);
    mon_counters[index].deposits[cycle] = value;
    env.report.note($sformatf("cycle %0d: %s deposited at 0x%08h", cycle, mon_counters[index].name,
                              value));
  endtask

  task automatic mon_read(int index, int target);
    logic [31:0] value;
    int cycle;
    mon_bus.access_at(1'b0, mon_counters[index].addr, 32'h0, target, value, cycle);
    mon_counters[index].note_read(cycle, value);
  endtask

  // Read counters at random for a number of cycles. For counters that step once a frame, some
  // reads aim at the frame phase of the last increment, in that cycle or the one after.
  task automatic mon_read_window(int indices[$], int cycles);
    int stop;
    stop = vif.cycle + cycles;
    while (vif.cycle < stop) begin
      int index;
      int target;
      index = indices[mon_random.below(indices.size())];
      if (mon_framed[index] && mon_random.percent(MON_PHASE_PERCENT) &&
          mon_counters[index].last_increment >= 0) begin
        target = mon_counters[index].last_increment + mon_random.below(2);
        while (target < vif.cycle + 3) target += FRAME_WORDS;
      end else begin
        target = vif.cycle + 2 + mon_random.below(MON_GAP_HIGH);
      end
      mon_read(index, target);
    end
  endtask

  task automatic mon_read_all(int indices[$]);
    foreach (indices[i]) mon_read(indices[i], vif.cycle);
  endtask

  // Counters that the test must drive past saturation and reads that must meet an increment.
  // PRBS_ERR steps in every cycle of a framed line, so no read follows an idle cycle.
  function automatic void mon_require(int indices[$], bit saturate, bit meet);
    foreach (indices[i]) begin
      acf_mon_counter counter;
      counter = mon_counters[indices[i]];
      if (saturate)
        env.report.check(counter.saturated_cycles > 0, $sformatf(
                         "%s never reached saturation", counter.name));
      if (meet)
        env.report.check(counter.reads_meeting > 0, $sformatf(
                         "no read of %s met an increment in its cycle", counter.name));
      if (meet && indices[i] != MON_PRBS_ERR)
        env.report.check(counter.reads_after > 0, $sformatf(
                         "no read of %s came in the cycle after an increment", counter.name));
    end
  endfunction

  // PRBS checker errors of the word received in a cycle, predicted from the bits 28 and 31
  // before
  function automatic int mon_prbs_errors(int cycle);
    logic [2*LINE_W-1:0] joined;
    line_t expected;
    if (!line.rx_sent.exists(cycle) || !line.rx_sent.exists(cycle - 1)) return 0;
    joined = {line.rx_sent[cycle], line.rx_sent[cycle-1]};
    expected = joined[LINE_W-28+:LINE_W] ^ joined[LINE_W-31+:LINE_W];
    return $countones(expected ^ line.rx_sent[cycle]);
  endfunction

  function automatic void mon_model_prbs(int first, int last);
    for (int c = first; c <= last; c++) mon_counters[MON_PRBS_ERR].add_model(c, mon_prbs_errors(c));
  endfunction

  // Model steps at the cycle of their event. The model shows the deferred lanes of an
  // acceptance cycle in the cycle after it, so those steps move back by one.
  function automatic void mon_model_steps(int index, count_step_t steps[$], int shift = 0);
    foreach (steps[i]) mon_counters[index].add_model(int'(steps[i].cycle) + shift, steps[i].amount);
  endfunction

  // Writes of the model, drops given to the counter and takes around a cycle
  function automatic void mon_show_gcc_frame(int cycle);
    foreach (mon_gcc_frames[f]) begin
      string text;
      int from;
      int upto;
      from = int'(mon_gcc_frames[f].cycle) + GCC_WRITE_LAT;
      upto = from + mon_gcc_frames[f].count - 1;
      if (upto + FRAME_WORDS < cycle || from > cycle) continue;
      text = "";
      for (int c = from; c <= upto + 4; c++)
        if (mon_counters[MON_GCC_DROP].increment_at(c) != 0) text = {text, $sformatf(" %0d", c)};
      env.report.note($sformatf("GCC frame written in cycles %0d..%0d, drops given to GCC_DROP in cycles%s",
                                from, upto, text));
      text = "";
      foreach (mon_gcc_taken[t])
        if (mon_gcc_taken[t] >= from - 4 && mon_gcc_taken[t] <= upto) text = {text, $sformatf(" %0d", mon_gcc_taken[t])};
      env.report.note($sformatf("m_gcc takes in those cycles:%s", text));
    end
  endfunction

  // Received GCC bytes dropped at a full FIFO, each at the cycle of its write: byte n of a
  // frame is written n + GCC_WRITE_LAT cycles after the row pair that completes the frame's
  // GCC field leaves the decoder
  function automatic void mon_model_gcc_drops(output count_step_t drops[$]);
    logic [7:0] delivered[$];
    bit ok;
    int same;
    ok = replay_gcc_fifo(mon_gcc_frames, mon_gcc_bytes, mon_gcc_taken, delivered, drops);
    env.report.check(ok, "m_gcc handed over a byte that the FIFO model does not hold");
    same = 0;
    while (same < delivered.size() && same < mon_gcc_taken_bytes.size() &&
           delivered[same] == mon_gcc_taken_bytes[same])
      same++;
    env.report.check(same == mon_gcc_taken_bytes.size(), $sformatf(
                     "m_gcc bytes follow the FIFO model for %0d of %0d bytes, first difference in cycle %0d",
                     same, mon_gcc_taken_bytes.size(),
                     same < mon_gcc_taken.size() ? mon_gcc_taken[same] : -1));
    if (same < mon_gcc_taken_bytes.size()) mon_show_gcc_frame(same < mon_gcc_taken.size() ? mon_gcc_taken[same] : 0);
    env.report.note($sformatf("GCC FIFO model: %0d bytes written, %0d delivered, %0d dropped, %0d taken",
                              mon_gcc_bytes.size(), delivered.size(), drops.size(),
                              mon_gcc_taken.size()));
  endfunction

  // Lock the receiver with the PRBS checker counting the framed line
  task automatic mon_start_link(int w, logic [31:0] extra_line_cfg);
    env.tx_reset(1'b1);
    rx_reset(1'b1);
    env.apb.write(mon_rx_cfg, 32'(w));
    env.apb.write(mon_line_cfg, (32'h1 << mon_header.shift("LINE_CFG_PRBS_CHK_EN")) | extra_line_cfg);
    env.apb.write(mon_irq_status, mon_header.get("ACF_IRQ_ALL_MASK"));
    line.channel.offset = rx_env.scenario.offset;
    line.keep_words = 1'b1;
    apply_scenario(rx_env.scenario);
    set_dests(rx_env.scenario.chan);
    rx_env.predicting = 1'b1;
    rx_reset(1'b0);
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.tx_start(2'(rx_env.scenario.chan));
    rx_env.scoreboard.latency_w = w;
    rx_env.scoreboard.gcc_lossy = 1'b1;
    rx_env.gcc_drops_allowed = 1'b1;
  endtask

  // Move the line offset so that the aligner loses frame, and give the last bad marker
  task automatic mon_lose_frame(output int bad_marker);
    int change;
    int n_loss;
    env.wait_phase(150);
    n_loss = int'((mon_align_cfg & mon_header.mask("ALIGN_CFG_N_LOSS")) >>
                  mon_header.shift("ALIGN_CFG_N_LOSS"));
    change = vif.cycle;
    channel.offset = (channel.offset + 397) % LINE_W;
    bad_marker = env.log.t0_online + FRAME_WORDS * ((change - env.log.t0_online) / FRAME_WORDS + n_loss);
    env.wait_cycles(FRAME_WORDS / 2);
    env.report.note($sformatf("cycle %0d: offset moved to %0d, last bad marker due at %0d", change,
                              channel.offset, bad_marker));
  endtask

  // Give rows 16 to 21 of a later transmit frame one error each, in columns 10 + 64 i. The
  // six forward flips of that issue cycle rank 0 to 5 in forward syndrome queue 10, which
  // takes two groups a cycle, so four lanes are deferred in the first decode and two in the
  // second. Forward flips are never closing flips, so the closing store cannot take them.
  function automatic void mon_place_deferrals(int frames_ahead);
    int next_frame;
    next_frame = line.frame_counter < 0 ? 0 : line.frame_counter;
    for (int lane = 0; lane < MON_DEFER_LANES; lane++)
      line.add_row_burst(next_frame + frames_ahead, MON_DEFER_ROW + lane,
                         MON_DEFER_COLUMN + int'(acf_core_pkg::SET_BANKS) * lane, 1);
    env.report.note($sformatf("cycle %0d: %0d errors for one forward queue placed in frame %0d",
                              vif.cycle, MON_DEFER_LANES, next_frame + frames_ahead));
  endfunction

  // Register header against the block: offsets, reset values and field positions
  task automatic test_mon_header();
    string rw_names[$];
    string fields[string][$];
    logic [31:0] value;
    logic [31:0] all_fields;
    int underrun_bit;
    rw_names = '{"CTRL", "TX_CFG", "RX_CFG", "ALIGN_CFG", "LINE_CFG", "ERR_GAP", "ERR_BURST",
                 "IRQ_MASK"};
    fields["CTRL"] = '{"CTRL_TX_SRST", "CTRL_RX_SRST"};
    fields["TX_CFG"] = '{"TX_CFG_CHAN", "TX_CFG_FEC_BYPASS"};
    fields["RX_CFG"] = '{"RX_CFG_W", "RX_CFG_FEC_BYPASS"};
    fields["ALIGN_CFG"] = '{"ALIGN_CFG_T", "ALIGN_CFG_N_LOCK", "ALIGN_CFG_N_LOSS"};
    fields["LINE_CFG"] = '{"LINE_CFG_PRBS_GEN_EN", "LINE_CFG_PRBS_CHK_EN",
                           "LINE_CFG_LINE_LOOPBACK", "LINE_CFG_CLIENT_LOOPBACK",
                           "LINE_CFG_ERR_RATIO_EN", "LINE_CFG_ERR_BURST_EN"};
    fields["ERR_GAP"] = '{"ERR_GAP_G"};
    fields["ERR_BURST"] = '{"ERR_BURST_POS", "ERR_BURST_LEN", "ERR_BURST_WORD"};
    watchdog_cycles = 20 * FRAME_WORDS;

    // Identifier and reset values at the header offsets
    env.report.note("reset values at the header offsets");
    env.apb.read(mon_header.offset("ID"), value);
    env.report.check(value == mon_header.get("ACF_ID_VALUE"), $sformatf("ID read 0x%08h", value));
    foreach (rw_names[i]) begin
      env.apb.read(mon_header.offset(rw_names[i]), value);
      env.report.check(value == mon_header.get({"ACF_", rw_names[i], "_RESET"}), $sformatf(
                       "%s reset value read 0x%08h, header 0x%08h", rw_names[i], value,
                       mon_header.get({"ACF_", rw_names[i], "_RESET"})));
    end
    env.apb.read(mon_status, value);
    env.report.check((value & mon_header.mask("STATUS_ALIGN_STATE")) >>
                     mon_header.shift("STATUS_ALIGN_STATE") == mon_header.get("ACF_ALIGN_HUNT") &&
                     (value & (mon_header.mask("STATUS_IN_FRAME") | mon_header.mask("STATUS_LOF") |
                      mon_header.mask("STATUS_MODE_MISMATCH"))) == 0, $sformatf(
                     "STATUS after reset 0x%08h, expected hunt and no flags", value));

    // Every field alone at its header position
    env.report.note("fields at the header positions");
    env.tx_reset(1'b1);
    foreach (rw_names[i]) begin
      string name;
      name = rw_names[i];
      if (!fields.exists(name)) continue;
      all_fields = '0;
      foreach (fields[name][f]) begin
        logic [31:0] mask;
        mask = mon_header.mask(fields[name][f]);
        all_fields |= mask;
        env.apb.write(mon_header.offset(name), mask);
        env.apb.read(mon_header.offset(name), value);
        env.report.check(value == mask, $sformatf("%s: wrote field %s (0x%08h), read 0x%08h", name,
                                                  fields[name][f], mask, value));
      end
      env.apb.write(mon_header.offset(name), 32'hFFFF_FFFF);
      env.apb.read(mon_header.offset(name), value);
      env.report.check(value == all_fields, $sformatf(
                       "%s: wrote all ones, read 0x%08h, header fields 0x%08h", name, value,
                       all_fields));
      env.apb.write(mon_header.offset(name), name == "CTRL" ? 32'h1 :
                    mon_header.get({"ACF_", name, "_RESET"}));
    end
    env.ctrl = 32'h1;
    env.apb.write(mon_irq_mask, 32'hFFFF_FFFF);
    env.apb.read(mon_irq_mask, value);
    env.report.check(value == mon_header.get("ACF_IRQ_ALL_MASK"), $sformatf(
                     "IRQ_MASK: wrote all ones, read 0x%08h", value));
    env.apb.write(mon_irq_mask, 32'h0);

    // Counters at the header offsets, cleared by their read
    env.report.note("counters at the header offsets");
    for (int i = 0; i < MON_COUNTERS; i++) begin
      mon_read(i, vif.cycle);
      mon_read(i, vif.cycle);
      env.report.check(mon_counters[i].read_value[env.log.apb[$].cycle] == 0, $sformatf(
                       "%s at 0x%03h read %0d right after a read, with the paths idle",
                       mon_counters[i].name, mon_counters[i].addr,
                       mon_counters[i].read_value[env.log.apb[$].cycle]));
    end

    // Fill words count in UNDERRUN0 and set the UNDERRUN interrupt bit
    env.report.note("fill words through the header positions");
    underrun_bit = mon_header.irq_bit(IRQ_UNDERRUN);
    env.apb.write(mon_irq_status, mon_header.get("ACF_IRQ_ALL_MASK"));
    env.wait_phase(150);
    env.apb.write(mon_tx_cfg, mon_header.get("ACF_CHAN_2X200G") << mon_header.shift("TX_CFG_CHAN"));
    env.tx_reset(1'b0);
    env.wait_phase(0);
    env.wait_frames(2);
    env.apb.read(mon_status, value);
    env.report.check((value & mon_header.mask("STATUS_TX_CHAN")) >> mon_header.shift("STATUS_TX_CHAN")
                     == mon_header.get("ACF_CHAN_2X200G"), $sformatf(
                     "STATUS 0x%08h, TX_CHAN is not the 2x200G code of the header", value));
    env.tx_reset(1'b1);
    env.wait_cycles(8);
    mon_read(MON_UNDERRUN_FIRST, vif.cycle);
    env.report.check(mon_counters[MON_UNDERRUN_FIRST].read_value[env.log.apb[$].cycle] != 0,
                     "UNDERRUN0 at its header offset counted no fill word in two frames");
    mon_read(MON_UNDERRUN_FIRST + 2, vif.cycle);
    env.report.check(mon_counters[MON_UNDERRUN_FIRST+2].read_value[env.log.apb[$].cycle] == 0,
                     "UNDERRUN2 at its header offset counted fill words of an inactive channel");
    env.apb.read(mon_irq_status, value);
    env.report.check(value == (32'h1 << underrun_bit), $sformatf(
                     "IRQ_STATUS 0x%08h after fill words, header UNDERRUN bit %0d", value,
                     underrun_bit));
    env.apb.write(mon_irq_mask, 32'h1 << underrun_bit);
    env.wait_cycles(2);
    env.report.check(vif.irq === 1'b1, "irq low with the header UNDERRUN bit set and enabled");
    env.apb.write(mon_irq_status, 32'h1 << underrun_bit);
    env.apb.read(mon_irq_status, value);
    env.report.check(value == 0, $sformatf("IRQ_STATUS 0x%08h after clearing the header UNDERRUN bit",
                                           value));
    env.wait_cycles(2);
    env.report.check(vif.irq === 1'b0, "irq high after the UNDERRUN bit was cleared");

    // Testbench constants
    env.report.note("testbench constants against the header");
    mon_header.check_testbench();
  endtask

  // Receive counters read at random against the model, with deposits near saturation
  task automatic test_mon_rx_counters();
    int indices[$];
    int lof_only[$];
    int required[$];
    int start;
    int last;
    int bad_marker;
    int lof_offset;
    longint gcc_lost;
    longint gcc_counted;
    count_step_t gcc_drops[$];
    watchdog_cycles = 110 * FRAME_WORDS;
    for (int i = 0; i < MON_RX_COUNTERS; i++) indices.push_back(i);
    lof_only.push_back(MON_LOF_EVENTS);
    mon_framed[MON_RX_FRAMES] = 1'b1;
    mon_framed[MON_UNCORR] = 1'b1;
    mon_framed[MON_BEI_ACC] = 1'b1;
    if (rx_env.scenario.randomize() with {
          w == 2;
          ratio_code == 3;
          burst_length == 0;
          gcc_overflow == 1;
        } == 0)
      env.abort("scenario constraints failed");
    mon_sampling = 1'b1;
    mon_start_link(2, 32'h0);
    set_error_ratio(HIGH_RATIO);
    wait_output_frames(MON_SETTLE_FRAMES, 12 * FRAME_WORDS);
    env.wait_cycles(2);
    start = vif.cycle;
    mon_read_all(indices);

    // Random reads in steady traffic, with a few frames beyond correction
    env.report.note($sformatf("cycle %0d: random reads of the receive counters", vif.cycle));
    mon_read_window(indices, 3 * FRAME_WORDS);
    set_error_ratio(MON_HEAVY_RATIO);
    mon_read_window(indices, 2 * FRAME_WORDS);
    set_error_ratio(HIGH_RATIO);
    mon_read_window(indices, 3 * FRAME_WORDS);

    // Deposits below the limit, left unread until traffic has carried them over
    mon_deposit(MON_CORR_ONES, MON_COUNTER_MAX - 200);
    mon_deposit(MON_CORR_ZEROS, MON_COUNTER_MAX - 200);
    mon_deposit(MON_PRBS_ERR, MON_COUNTER_MAX - 3000);
    mon_deposit(MON_DEFERRED, MON_COUNTER_MAX - 1);
    mon_deposit(MON_RX_FRAMES, MON_COUNTER_MAX - 1);
    mon_deposit(MON_UNCORR, MON_COUNTER_MAX - 1);
    mon_deposit(MON_BEI_ACC, MON_COUNTER_MAX - 1);
    mon_deposit(MON_GCC_DROP, MON_COUNTER_MAX - 1);

    // Defer lanes by the port limit of a syndrome queue, on a line left clean for two frames
    // before each pattern, so that no other error reaches the codewords of the pattern
    set_error_ratio(0.0);
    env.wait_phase(150);
    mon_place_deferrals(3);
    mon_place_deferrals(5);
    mon_read_window(lof_only, 7 * FRAME_WORDS);

    // Frames beyond correction again
    set_error_ratio(MON_HEAVY_RATIO);
    mon_read_window(lof_only, FRAME_WORDS);
    set_error_ratio(HIGH_RATIO);
    mon_read_window(lof_only, 3 * FRAME_WORDS);
    mon_read_window(indices, 3 * FRAME_WORDS);

    // Stop the GCC source and drain m_gcc, so that every drop so far is counted. Clean the
    // line and leave frame at the first bad marker, so that no frame with a stale or random
    // BEI is output around a loss of frame, where the model counts no BEI of a cut frame.
    env.gcc.enabled = 1'b0;
    env.gcc_sink.ready_percent = 100;
    set_error_ratio(0.0);
    mon_align_cfg = (ALIGN_CFG_RESET & ~mon_header.mask("ALIGN_CFG_N_LOSS")) |
        (32'h1 << mon_header.shift("ALIGN_CFG_N_LOSS"));
    env.apb.write(mon_header.offset("ALIGN_CFG"), mon_align_cfg);
    mon_read_window(indices, 8 * FRAME_WORDS);
    gcc_lost = longint'(rx_env.predictor.gcc_all.size()) - longint'(rx_env.scoreboard.gcc_out.size());
    gcc_counted = 0;
    foreach (mon_counters[MON_GCC_DROP].increments[i]) gcc_counted += mon_counters[MON_GCC_DROP].increments[i];
    env.report.check(gcc_lost > 0 && gcc_counted == gcc_lost, $sformatf(
                     "GCC_DROP given %0d drops, %0d bytes of the output frames never left m_gcc",
                     gcc_counted, gcc_lost));
    env.report.note($sformatf("GCC_DROP: %0d bytes in the output frames, %0d received, %0d counted",
                              rx_env.predictor.gcc_all.size(), rx_env.scoreboard.gcc_out.size(),
                              gcc_counted));

    // Three losses of frame: the first gives the counting delay, the next two find the counter
    // at the limit and are read in the cycle of the count and in the cycle after it
    lof_offset = 0;
    for (int loss = 0; loss < 3; loss++) begin
      int previous;
      previous = mon_counters[MON_LOF_EVENTS].last_increment;
      mon_lose_frame(bad_marker);
      if (loss != 0) mon_deposit(MON_LOF_EVENTS, MON_COUNTER_MAX);
      if (loss == 0) begin
        while (mon_counters[MON_LOF_EVENTS].last_increment == previous &&
               vif.cycle < bad_marker + 2 * FRAME_WORDS)
          @(negedge vif.clk);
        lof_offset = mon_counters[MON_LOF_EVENTS].last_increment - bad_marker;
        env.report.note($sformatf("LOF_EVENTS counted %0d cycles after the last bad marker",
                                  lof_offset));
      end else begin
        mon_read(MON_LOF_EVENTS, bad_marker + lof_offset + loss - 1);
      end
      mon_read_window(indices, 8 * FRAME_WORDS);
    end

    // Quiet line and closing reads
    set_error_ratio(0.0);
    mon_read_window(indices, 2 * FRAME_WORDS);
    env.wait_cycles(MON_DRAIN_CYCLES);
    mon_read_all(indices);
    mon_read_all(indices);
    last = env.log.apb[$].cycle;

    env.wait_cycles(8);
    rx_env.predicting = 1'b0;

    // Model steps, then every read and every flop value
    mon_model_steps(MON_CORR_ONES, rx_env.predictor.corr_ones);
    mon_model_steps(MON_CORR_ZEROS, rx_env.predictor.corr_zeros);
    mon_model_steps(MON_UNCORR, rx_env.predictor.uncorr);
    mon_model_steps(MON_DEFERRED, rx_env.predictor.deferred, -1);
    mon_model_steps(MON_RX_FRAMES, rx_env.predictor.frames_out);
    mon_model_steps(MON_BEI_ACC, rx_env.predictor.bei);
    mon_model_steps(MON_LOF_EVENTS, rx_env.predictor.aligner.lof_events);
    mon_model_prbs(start - FRAME_WORDS, last);
    mon_model_gcc_drops(gcc_drops);
    mon_model_steps(MON_GCC_DROP, gcc_drops);
    foreach (indices[i]) mon_counters[indices[i]].check(start, last, 1'b1);
    required = '{MON_CORR_ONES, MON_CORR_ZEROS, MON_PRBS_ERR, MON_RX_FRAMES, MON_LOF_EVENTS};
    mon_require(required, 1'b1, 1'b1);
    required = '{MON_DEFERRED, MON_GCC_DROP, MON_UNCORR, MON_BEI_ACC};
    mon_require(required, 1'b1, 1'b0);
    env.report.check(mon_counters[MON_LOF_EVENTS].reads_saturating > 0,
                     "no read of LOF_EVENTS came in the cycle of an increment that would saturate it");
    env.report.note($sformatf("%0d line errors, model: %0d frames, %0d corrected bits, %0d uncorrectable frames",
                              line.channel.errors, rx_env.predictor.frame_ends.size(),
                              rx_env.predictor.corrected_bits, rx_env.predictor.uncorr_frames));
  endtask

  // Transmit counters read at random against the transmit replay
  task automatic test_mon_tx_counters();
    int indices[$];
    int others[$];
    int required[$];
    int start;
    int last;
    int end_cycle;
    epoch_t epochs[$];
    watchdog_cycles = 60 * FRAME_WORDS;
    for (int i = MON_UNDERRUN_FIRST; i < MON_COUNTERS; i++) indices.push_back(i);
    env.client.dests = '{2'd0, 2'd1, 2'd2, 2'd3};
    env.client.valid_percent = 70;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    mon_sampling = 1'b1;
    env.tx_start(CHAN_4X100);
    start = vif.cycle;
    mon_read_all(indices);

    // Four channels with gaps, then two with words still sent for the others
    env.report.note($sformatf("cycle %0d: random reads, 4x100G", vif.cycle));
    mon_read_window(indices, 4 * FRAME_WORDS);
    env.wait_phase(150);
    env.apb.write(mon_tx_cfg, mon_header.get("ACF_CHAN_2X200G") << mon_header.shift("TX_CFG_CHAN"));
    env.report.note($sformatf("cycle %0d: random reads, 2x200G", vif.cycle));
    mon_read_window(indices, 4 * FRAME_WORDS);

    // Deposits below the limit, left unread for two frames
    mon_deposit(MON_UNDERRUN_FIRST, MON_COUNTER_MAX - 20);
    mon_deposit(MON_UNDERRUN_FIRST + 1, MON_COUNTER_MAX - 20);
    mon_deposit(MON_TX_DROP_FIRST + 2, MON_COUNTER_MAX - 3);
    mon_deposit(MON_TX_DROP_FIRST + 3, MON_COUNTER_MAX - 3);
    others = '{MON_UNDERRUN_FIRST + 2, MON_UNDERRUN_FIRST + 3, MON_TX_DROP_FIRST, MON_TX_DROP_FIRST + 1};
    mon_read_window(others, 2 * FRAME_WORDS);
    mon_read_window(indices, 2 * FRAME_WORDS);

    // One channel, with drops of the flushed FIFOs
    env.wait_phase(150);
    env.apb.write(mon_tx_cfg, mon_header.get("ACF_CHAN_1X400G") << mon_header.shift("TX_CFG_CHAN"));
    env.report.note($sformatf("cycle %0d: random reads, 1x400G", vif.cycle));
    mon_read_window(indices, 4 * FRAME_WORDS);

    // Stop under TX_SRST, then replay the transmitter
    env.client.enabled = 1'b0;
    env.gcc.enabled = 1'b0;
    env.wait_phase(160);
    env.tx_reset(1'b1);
    end_cycle = env.log.apb[$].cycle;
    env.wait_cycles(20);
    mon_read_all(indices);
    mon_read_all(indices);
    last = env.log.apb[$].cycle;
    env.report.note("checking the transmit line against the model");
    env.scoreboard.build_epochs(end_cycle, epochs);
    env.scoreboard.check_feedback_epochs(epochs, end_cycle);
    foreach (epochs[e]) begin
      if (epochs[e].t0 < 0) continue;
      env.scoreboard.check_epoch(epochs[e], e);
    end
    foreach (env.scoreboard.underruns[i])
      mon_counters[MON_UNDERRUN_FIRST + env.scoreboard.underruns[i].chan].add_model(
          env.scoreboard.underruns[i].cycle, 1);
    foreach (env.scoreboard.drops[i])
      mon_counters[MON_TX_DROP_FIRST + env.scoreboard.drops[i].chan].add_model(
          env.scoreboard.drops[i].cycle, 1);
    foreach (indices[i]) mon_counters[indices[i]].check(start, last, 1'b1);
    required = '{MON_UNDERRUN_FIRST, MON_UNDERRUN_FIRST + 1, MON_TX_DROP_FIRST + 2,
                 MON_TX_DROP_FIRST + 3};
    mon_require(required, 1'b1, 1'b0);
    required = '{MON_UNDERRUN_FIRST, MON_UNDERRUN_FIRST + 1};
    mon_require(required, 1'b0, 1'b1);
  endtask

  // Write-one-to-clear at random cycles and mask changes while events arrive
  task automatic mon_clear_window(int cycles);
    int stop;
    stop = vif.cycle + cycles;
    while (vif.cycle < stop) begin
      logic [31:0] value;
      logic [31:0] unused;
      int cycle;
      int choice;
      choice = mon_random.below(10);
      if (choice < 6) begin
        value = choice < 3 ? (32'h1 << mon_random.below(IRQ_W)) : (mon_random.next() & 32'h7FF);
        mon_bus.access_at(1'b1, mon_irq_status, value, vif.cycle + 2 + mon_random.below(8), unused,
                          cycle);
        mon_irq.clears[cycle] = value[IRQ_W-1:0];
      end else if (choice < 8) begin
        mon_bus.access_at(1'b0, mon_irq_status, 32'h0, vif.cycle + 2 + mon_random.below(8), value,
                          cycle);
        mon_irq.status_reads[cycle] = value;
      end else begin
        value = mon_random.percent(50) ? 32'h0 : (32'h1 << mon_random.below(IRQ_W));
        mon_irq_write_mask(value);
      end
    end
  endtask

  task automatic mon_irq_write_mask(logic [31:0] value);
    logic [31:0] unused;
    int cycle;
    mon_bus.access_at(1'b1, mon_irq_mask, value, vif.cycle, unused, cycle);
    mon_irq.mask_writes[cycle] = value[IRQ_W-1:0];
  endtask

  task automatic mon_irq_clear(logic [31:0] value);
    logic [31:0] unused;
    int cycle;
    mon_bus.access_at(1'b1, mon_irq_status, value, vif.cycle, unused, cycle);
    mon_irq.clears[cycle] = value[IRQ_W-1:0];
  endtask

  task automatic mon_poll(int cycles);
    int stop;
    stop = vif.cycle + cycles;
    while (vif.cycle < stop) begin
      logic [31:0] value;
      int cycle;
      mon_bus.access_at(1'b0, mon_status, 32'h0, vif.cycle + 1 + mon_random.below(6), value, cycle);
      mon_polls.push_back('{cycle: cycle, value: value});
    end
  endtask

  // Check every bit on its own: off with the mask clear, on with only its mask bit, cleared by
  // its write one unless its event comes again
  task automatic mon_each_bit();
    for (int b = 0; b < IRQ_W; b++) begin
      mon_irq_write_mask(32'h0);
      env.wait_cycles(3);
      mon_irq_write_mask(32'h1 << b);
      env.wait_cycles(3);
      mon_irq_clear(32'h1 << b);
      env.wait_cycles(3);
    end
    mon_irq_write_mask(32'h0);
  endtask

  // Pair the set and clear cycles of a flag into intervals, an open one running to the end
  function automatic void mon_intervals(int sets[$], int clears[$], output int starts[$],
                                        output int stops[$]);
    int next;
    next = 0;
    sets.sort();
    clears.sort();
    foreach (sets[i]) begin
      if (stops.size() != 0 && sets[i] <= stops[$]) continue;
      while (next < clears.size() && clears[next] <= sets[i]) next++;
      starts.push_back(sets[i]);
      stops.push_back(next < clears.size() ? clears[next] : 32'h3FFF_FFFF);
    end
  endfunction

  // Compare the STATUS polls of one flag with the model intervals. A poll must be clear outside
  // every interval widened by the outer slack and set inside every interval narrowed by the inner
  // slack, and each interval must show the flag set in at least one poll.
  function automatic void mon_check_flag(string name, int shift, int sets[$], int clears[$],
                                         int inner, int outer);
    int starts[$];
    int stops[$];
    int seen[$];
    int checked_clear;
    int checked_set;
    int wrong;
    mon_intervals(sets, clears, starts, stops);
    foreach (starts[k]) seen.push_back(0);
    checked_clear = 0;
    checked_set = 0;
    wrong = 0;
    foreach (mon_polls[i]) begin
      int cycle;
      int expected;
      bit flag;
      cycle = mon_polls[i].cycle;
      flag = mon_polls[i].value[shift];
      expected = 0;
      foreach (starts[k]) begin
        if (cycle < starts[k] - outer || cycle > stops[k] + outer) continue;
        expected = -1;
        if (flag) seen[k]++;
        if (cycle >= starts[k] + inner && cycle <= stops[k] - inner) expected = 1;
      end
      if (expected < 0) continue;
      if (expected == 1) checked_set++;
      else checked_clear++;
      if (int'(flag) != expected) begin
        wrong++;
        if (wrong <= 3)
          env.report.note($sformatf("case STATUS.%s cycle %0d: expected %0d, STATUS 0x%08h", name,
                                    cycle, expected, mon_polls[i].value));
      end
    end
    env.report.check(wrong == 0, $sformatf("STATUS.%s differs from the model in %0d polls", name,
                                           wrong));
    env.report.check(starts.size() > 0 && checked_clear > 0, $sformatf(
                     "STATUS.%s: %0d model intervals, %0d polls checked clear", name,
                     starts.size(), checked_clear));
    foreach (starts[k])
      env.report.check(seen[k] > 0, $sformatf(
                       "STATUS.%s never seen set around the model interval %0d..%0d", name,
                       starts[k], stops[k]));
    env.report.note($sformatf("STATUS.%s: %0d model intervals, %0d polls clear and %0d set as in the model",
                              name, starts.size(), checked_clear, checked_set));
  endfunction

  // Model timelines of LOMF and MODE_MISMATCH from the output frames. A mismatch run starts
  // with its first frame and ends with its last, so the flag is not required inside it, where
  // every frame start clears it for a few cycles.
  function automatic void mon_frame_flags(output int lomf_sets[$], output int lomf_clears[$],
                                          output int mismatch_sets[$],
                                          output int mismatch_clears[$]);
    bit lomf_before;
    bit mismatch_before;
    lomf_before = 1'b0;
    mismatch_before = 1'b0;
    foreach (rx_env.predictor.model.deframer.frames[k]) begin
      frame_record_t record;
      int cycle;
      if (k >= mon_frame_cycles.size()) break;
      record = rx_env.predictor.model.deframer.frames[k];
      cycle = mon_frame_cycles[k];
      if (record.lomf && !lomf_before) lomf_sets.push_back(cycle - FRAME_WORDS);
      if (!record.lomf && lomf_before) lomf_clears.push_back(cycle - FRAME_WORDS);
      if (record.mode_mismatch && !mismatch_before) mismatch_sets.push_back(cycle - FRAME_WORDS);
      if (!record.mode_mismatch && mismatch_before) mismatch_clears.push_back(cycle - FRAME_WORDS);
      lomf_before = record.lomf;
      mismatch_before = record.mode_mismatch;
    end
  endfunction

  // Interrupt events of the model, each at the cycle of its event at the ports. LOMF, RX_BDI
  // and MODE_MISMATCH follow the overhead of a frame at its receive boundary, and out of
  // frame LOMF and RX_BDI start again from zero. The PRBS checker counts up to a stop cycle.
  function automatic void mon_model_irq(int first, int prbs_stop);
    bit lomf_before;
    bit bdi_before;
    int lock_before;
    count_step_t gcc_drops[$];
    acf_rx_predictor predictor;
    predictor = rx_env.predictor;
    foreach (predictor.uncorr[i])
      if (predictor.uncorr[i].amount != 0) mon_irq.add_event(IRQ_UNCORR, int'(predictor.uncorr[i].cycle));
    foreach (predictor.deferred[i])
      if (predictor.deferred[i].amount != 0)
        mon_irq.add_event(IRQ_DEFER, int'(predictor.deferred[i].cycle) - 1);
    foreach (env.scoreboard.underruns[i]) mon_irq.add_event(IRQ_UNDERRUN, env.scoreboard.underruns[i].cycle);
    foreach (env.scoreboard.drops[i]) mon_irq.add_event(IRQ_TX_DROP, env.scoreboard.drops[i].cycle);
    mon_model_gcc_drops(gcc_drops);
    foreach (gcc_drops[i]) mon_irq.add_event(IRQ_GCC_DROP, int'(gcc_drops[i].cycle));
    foreach (predictor.aligner.lof_events[i])
      if (predictor.aligner.lof_events[i].amount != 0)
        mon_irq.add_event(IRQ_LOF, int'(predictor.aligner.lof_events[i].cycle));
    foreach (predictor.bei[i])
      if (predictor.bei[i].amount != 0) mon_irq.add_event(IRQ_BEI, int'(predictor.bei[i].cycle));
    for (int c = first - MON_IRQ_SHOW[IRQ_PRBS_ERR]; c <= prbs_stop; c++)
      if (mon_prbs_errors(c) != 0) mon_irq.add_event(IRQ_PRBS_ERR, c);

    // Overhead flags of the finished frames
    lomf_before = 1'b0;
    bdi_before = 1'b0;
    lock_before = -1;
    foreach (predictor.model.deframer.frames[k]) begin
      frame_record_t record;
      int boundary;
      if (k >= mon_record_starts.size()) break;
      record = predictor.model.deframer.frames[k];
      boundary = mon_record_starts[k] + RX_BOUNDARY_LAT;
      if (record.lock != lock_before) begin
        lomf_before = 1'b0;
        bdi_before = 1'b0;
        lock_before = record.lock;
      end
      if (record.lomf && !lomf_before) mon_irq.add_event(IRQ_LOMF, boundary);
      if (record.bdi && !bdi_before) mon_irq.add_event(IRQ_BDI, boundary);
      if (record.mode_mismatch) mon_irq.add_event(IRQ_MODE_MISMATCH, boundary);
      lomf_before = record.lomf;
      bdi_before = record.bdi;
    end
  endfunction

  // Every interrupt event with its mask and clear, and the LOF, LOMF and MODE_MISMATCH flags
  task automatic test_mon_irq();
    int indices[$];
    int start;
    int last;
    int bad_marker;
    int delay;
    int release_write;
    int write_cycle;
    int read_cycle;
    int w;
    int first;
    int line_cfg_write;
    int prbs_stop;
    logic [31:0] value;
    epoch_t epochs[$];
    int lof_sets[$];
    int lof_clears[$];
    int lomf_sets[$];
    int lomf_clears[$];
    int mismatch_sets[$];
    int mismatch_clears[$];
    watchdog_cycles = 90 * FRAME_WORDS;
    read_header();
    w = RESET_TEST_W;
    for (int i = 0; i < MON_RX_COUNTERS; i++) indices.push_back(i);
    if (rx_env.scenario.randomize() with {
          w == RESET_TEST_W;
          ratio_code == 3;
          burst_length == 0;
          gcc_overflow == 1;
          chan == CHAN_2X200;
        } == 0)
      env.abort("scenario constraints failed");
    mon_start_link(w, 32'h0);
    line_t0 = env.log.t0_online;
    set_error_ratio(HIGH_RATIO);

    // Words for an inactive channel are dropped at the transmitter, and gaps send fill words
    env.client.dests.push_back(2'd3);
    env.client.valid_percent = 80;
    wait_output_frames(MON_SETTLE_FRAMES, 14 * FRAME_WORDS);
    mon_sampling = 1'b1;
    env.wait_cycles(2);
    start = vif.cycle;

    // Clear every bit, from which the model predicts the register
    mon_irq_clear(mon_header.get("ACF_IRQ_ALL_MASK"));
    first = env.log.apb[$].cycle;

    // Clears, reads and mask changes at random while events arrive
    env.report.note($sformatf("cycle %0d: random clears under traffic", vif.cycle));
    mon_clear_window(4 * FRAME_WORDS);

    // Frames past correction, left uncleared until BEI has come back from the far end
    set_error_ratio(MON_HEAVY_RATIO);
    mon_poll(2 * FRAME_WORDS);
    set_error_ratio(HIGH_RATIO);
    mon_poll((w + 3) * FRAME_WORDS);
    mon_each_bit();

    // Loss of frame, then BDI returned from the far end after the re-lock
    mon_lose_frame(bad_marker);
    mon_poll(10 * FRAME_WORDS);
    mon_each_bit();

    // Three transmitter restarts where the next marker was due break the frame counter sequence
    release_write = -1;
    foreach (env.log.apb[i])
      if (env.log.apb[i].write && env.log.apb[i].addr == reg_ctrl && env.log.apb[i].cycle < line_t0)
        release_write = env.log.apb[i].cycle;
    delay = line_t0 - release_write;
    for (int restart = 0; restart < 3; restart++) begin
      int marker;
      marker = env.log.t0_online + FRAME_WORDS * ((vif.cycle - env.log.t0_online) / FRAME_WORDS + 1);
      wait_until_cycle(marker - delay - 8);
      env.ctrl[CTRL_TX_SRST] = 1'b1;
      ctrl_write_read(env.ctrl, -1, mon_status, write_cycle, value, read_cycle);
      mon_polls.push_back('{cycle: read_cycle, value: value});
      wait_until_cycle(marker - delay - 2);
      env.log.t0_online = -1;
      env.ctrl[CTRL_TX_SRST] = 1'b0;
      ctrl_write_read(env.ctrl, -1, mon_status, write_cycle, value, read_cycle);
      mon_polls.push_back('{cycle: read_cycle, value: value});
      wait_frame_zero();
    end
    mon_poll((w + 6) * FRAME_WORDS);
    mon_each_bit();

    // Receive FEC bypass against a transmitter without it
    env.apb.write(mon_rx_cfg, 32'(w) | mon_header.mask("RX_CFG_FEC_BYPASS"));
    mon_poll(4 * FRAME_WORDS);
    mon_each_bit();
    env.apb.write(mon_rx_cfg, 32'(w));
    mon_poll(4 * FRAME_WORDS);

    // Quiet sources, then clears and mask changes once more
    set_error_ratio(0.0);
    env.client.valid_percent = 100;
    set_dests(rx_env.scenario.chan);
    env.gcc.enabled = 1'b0;
    env.gcc_sink.ready_percent = 100;
    env.apb.write(mon_line_cfg, 32'h0);
    line_cfg_write = env.log.apb[$].cycle;
    env.wait_cycles(MON_DRAIN_CYCLES + (w + 2) * FRAME_WORDS);
    mon_clear_window(2 * FRAME_WORDS);
    mon_each_bit();
    env.wait_cycles(8);
    last = vif.cycle - 2;
    rx_env.predicting = 1'b0;

    // Transmit events from the replay of the transmitter
    env.report.note("checking the transmit line against the model");
    env.scoreboard.build_epochs(last, epochs);
    env.scoreboard.check_feedback_epochs(epochs, last);
    foreach (epochs[e]) begin
      if (epochs[e].t0 < 0) continue;
      env.scoreboard.check_epoch(epochs[e], e);
    end

    // Status register, pin and the rule of clears against events, predicted from the model
    prbs_stop = last;
    foreach (rx_env.predictor.boundaries[i])
    if (rx_env.predictor.boundaries[i] > line_cfg_write && rx_env.predictor.boundaries[i] < prbs_stop)
      prbs_stop = int'(rx_env.predictor.boundaries[i]);
    mon_model_irq(first, prbs_stop);
    mon_irq.check(first, last);
    for (int b = 0; b < IRQ_W; b++) begin
      env.report.check(mon_irq.model_events[b] > 0, $sformatf("the model gave no %s event",
                                                             MON_EVENT_NAMES[b]));
      env.report.check(mon_irq.enabled_high[b] > 0 && mon_irq.disabled_low[b] > 0, $sformatf(
                       "%s bit: irq seen high with only its mask bit in %0d cycles, low with the mask clear in %0d",
                       MON_EVENT_NAMES[b], mon_irq.enabled_high[b], mon_irq.disabled_low[b]));
      env.report.check(mon_irq.clears_free[b] > 0, $sformatf("%s bit never cleared by a write",
                                                             MON_EVENT_NAMES[b]));
      env.report.note($sformatf("%s bit: %0d model events, %0d clears met an event, %0d cleared it, %0d clears of other bits and %0d mask writes met an event",
                                MON_EVENT_NAMES[b], mon_irq.model_events[b],
                                mon_irq.clears_meeting[b], mon_irq.clears_free[b],
                                mon_irq.clears_other[b], mon_irq.masks_meeting[b]));
    end
    foreach (MON_EVENT_BITS[i])
      if (MON_EVENT_BITS[i] == IRQ_UNDERRUN || MON_EVENT_BITS[i] == IRQ_PRBS_ERR)
        env.report.check(mon_irq.clears_other[MON_EVENT_BITS[i]] > 0, $sformatf(
                         "no IRQ_STATUS write of other bits met a %s event", MON_EVENT_NAMES[i]));
    env.report.check(mon_irq.masks_meeting[IRQ_PRBS_ERR] > 0, "no IRQ_MASK write met a PRBS_ERR event");
    foreach (MON_EVENT_BITS[i])
      if (MON_EVENT_BITS[i] == IRQ_UNDERRUN || MON_EVENT_BITS[i] == IRQ_PRBS_ERR)
        env.report.check(mon_irq.clears_meeting[MON_EVENT_BITS[i]] > 0, $sformatf(
                         "no clear of the %s bit met its event", MON_EVENT_NAMES[i]));

    // Flags against the model
    foreach (rx_env.predictor.aligner.lof_events[i])
      lof_sets.push_back(int'(rx_env.predictor.aligner.lof_events[i].cycle));
    foreach (rx_env.predictor.aligner.sync_cycles[i])
      lof_clears.push_back(int'(rx_env.predictor.aligner.sync_cycles[i]));
    mon_frame_flags(lomf_sets, lomf_clears, mismatch_sets, mismatch_clears);
    mon_check_flag("LOF", mon_header.shift("STATUS_LOF"), lof_sets, lof_clears, STATE_DELAY,
                   STATE_DELAY);
    mon_check_flag("LOMF", mon_header.shift("STATUS_LOMF"), lomf_sets, lomf_clears, FRAME_WORDS,
                   FRAME_WORDS + STATE_DELAY);
    mon_check_flag("MODE_MISMATCH", mon_header.shift("STATUS_MODE_MISMATCH"), mismatch_sets,
                   mismatch_clears, 1 << 20, FRAME_WORDS + STATE_DELAY);
  endtask

  // GCC_DROP against the receive GCC FIFO as the specification writes it, with m_gcc slower
  // than the GCC bytes of the line
  task automatic test_mon_gcc_drop();
    int indices[$];
    int start;
    int last;
    count_step_t drops[$];
    watchdog_cycles = 30 * FRAME_WORDS;
    indices.push_back(MON_GCC_DROP);
    if (rx_env.scenario.randomize() with {
          w == 2;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 1;
        } == 0)
      env.abort("scenario constraints failed");
    mon_sampling = 1'b1;
    mon_start_link(2, 32'h0);
    wait_output_frames(MON_SETTLE_FRAMES, 12 * FRAME_WORDS);
    env.wait_cycles(2);
    start = vif.cycle;
    mon_read_all(indices);

    // Random reads while the FIFO overflows, then a drained FIFO
    env.report.note($sformatf("cycle %0d: random reads of GCC_DROP", vif.cycle));
    mon_read_window(indices, 8 * FRAME_WORDS);
    env.gcc.enabled = 1'b0;
    env.gcc_sink.ready_percent = 100;
    env.wait_cycles(MON_DRAIN_CYCLES);
    mon_read_all(indices);
    mon_read_all(indices);
    last = env.log.apb[$].cycle;
    env.wait_cycles(8);
    rx_env.predicting = 1'b0;

    // Drops of the FIFO model against every read
    mon_model_gcc_drops(drops);
    env.report.check(drops.size() != 0, "no received GCC byte found the FIFO full");
    mon_model_steps(MON_GCC_DROP, drops);
    mon_counters[MON_GCC_DROP].check(start, last, 1'b1);
  endtask

  // Run a monitor test by name
  task automatic run_mon_test(string name);
    mon_init();
    fork
      mon_sample();
      mon_take_gcc();
    join_none
    case (name)
      "mn_header": test_mon_header();
      "mn_rx_counters": test_mon_rx_counters();
      "mn_tx_counters": test_mon_tx_counters();
      "mn_rx_irq": test_mon_irq();
      "mn_rx_gcc_drop": test_mon_gcc_drop();
      default: $fatal(1, "tb_top: unknown test %s", name);
    endcase
  endtask
