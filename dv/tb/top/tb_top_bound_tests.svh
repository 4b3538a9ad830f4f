// Receive frame boundary tests of the top-level testbench

  localparam int BOUND_W = 2;
  localparam int BOUND_POLL_PHASE = 150;
  localparam int BOUND_SPACING = 3;
  localparam int BOUND_TAIL_FRAMES = 3;
  localparam int BOUND_FLIP_ROWS[3] = '{101, 301, 501};
  localparam int BOUND_OFFSETS[7] = '{-4, -3, -2, -1, 0, 1, 2};
  localparam int BOUND_PRBS_FRAMES = 5;
  localparam int BOUND_PRBS_SHIFT = 4;
  localparam int BOUND_FIRST_FLIPS[5][2] = '{'{0, 301}, '{1, 377}, '{1, 455}, '{2, 512}, '{3, 600}};
  localparam int BOUND_NEXT_FLIPS[3][2] = '{'{0, 333}, '{2, 421}, '{3, 590}};
  localparam int BOUND_HELD_WINDOWS = 6;
  localparam int BOUND_HELD_SETTLE = 12;

  typedef struct {
    int index;
    int counter;
    logic [31:0] status;
    logic [31:0] irq_status;
  } bound_poll_t;

  // A write made while frame index is output, completing at offset from the boundary of
  // the next frame
  typedef struct {
    int index;
    int offset;
    int cycle;
    logic [11:0] addr;
    logic [31:0] data;
  } bound_write_t;

  int bound_lead;
  bound_poll_t bound_polls[$];
  bound_write_t bound_done[$];

  // Boundary of the frame with a start index, as the specification places it
  function automatic int bound_boundary(int index);
    return int'(rx_env.predictor.frame_starts[index]) + RX_BOUNDARY_LAT;
  endfunction

  // Measure how many cycles an APB write takes from a call after a falling edge
  task automatic bound_calibrate();
    int called;
    @(negedge vif.clk);
    called = vif.cycle;
    env.apb.write(REG_IRQ_MASK, 32'h0);
    bound_lead = last_access() - called;
    env.report.note($sformatf("an APB write completes %0d cycles after its call", bound_lead));
  endtask

  // Complete each access in its planned cycle. Accesses two cycles apart run back to back
  // with psel held, the closest spacing that APB allows.
  task automatic timed_accesses(timed_access_t plan[$], output timed_access_t done[$]);
    foreach (plan[i]) begin
      timed_access_t entry;
      bit chained;
      entry = plan[i];
      chained = i > 0 && plan[i].cycle == plan[i-1].cycle + 2;
      if (!chained) begin
        env.report.check(vif.cycle < entry.cycle - 1, $sformatf(
                         "cycle %0d: too late for an access in cycle %0d", vif.cycle, entry.cycle));
        do @(negedge vif.clk); while (vif.cycle < entry.cycle - 1);
      end

      // Drive the setup and access phases
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = entry.write;
      vif.paddr = entry.addr;
      vif.pwdata = entry.write ? entry.data : 32'h0;
      vif.pstrb = entry.write ? 4'hF : 4'h0;
      vif.pprot = 3'b010;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      @(posedge vif.clk);
      env.report.check(vif.pready === 1'b1 && vif.pslverr === 1'b0, $sformatf(
                       "cycle %0d: access to 0x%03h with pready %b pslverr %b", vif.cycle,
                       entry.addr, vif.pready, vif.pslverr));
      env.report.check(vif.cycle == entry.cycle, $sformatf(
                       "access to 0x%03h completed in cycle %0d, planned for %0d", entry.addr,
                       vif.cycle, entry.cycle));
      entry.cycle = vif.cycle;
      if (!entry.write) entry.data = vif.prdata;
      env.log.apb.push_back('{cycle: entry.cycle, addr: entry.addr, data: entry.data,
                              strb: entry.write ? 4'hF : 4'h0, write: entry.write,
                              slverr: vif.pslverr});
      done.push_back(entry);

      // Idle unless the next access follows at once
      @(negedge vif.clk);
      if (i + 1 >= plan.size() || plan[i+1].cycle != entry.cycle + 2) env.apb.idle();
    end
  endtask

  function automatic timed_access_t timed_read(int cycle, logic [11:0] addr, string what);
    return '{cycle: cycle, write: 1'b0, addr: addr, data: 32'h0, what: what};
  endfunction

  function automatic timed_access_t timed_write(int cycle, logic [11:0] addr, logic [31:0] data,
                                               string what);
    return '{cycle: cycle, write: 1'b1, addr: addr, data: data, what: what};
  endfunction

  // Complete a write in the planned cycle
  task automatic bound_write_at(bound_write_t entry);
    env.report.check(vif.cycle < entry.cycle - bound_lead, $sformatf(
                     "cycle %0d: too late for a write completing in cycle %0d", vif.cycle,
                     entry.cycle));
    wait_until_cycle(entry.cycle - bound_lead);
    env.apb.write(entry.addr, entry.data);
    env.report.check(last_access() == entry.cycle, $sformatf(
                     "write of 0x%03h completed in cycle %0d, planned for %0d", entry.addr,
                     last_access(), entry.cycle));
    entry.cycle = last_access();
    bound_done.push_back(entry);
    env.report.note($sformatf("cycle %0d: 0x%08h written to 0x%03h, %0d cycles from the boundary in cycle %0d",
                              entry.cycle, entry.data, entry.addr, entry.offset,
                              entry.cycle - entry.offset));
  endtask

  // Read STATUS and IRQ_STATUS in the middle of the frame being output, then clear the
  // mode mismatch bit
  task automatic bound_poll(output bound_poll_t poll);
    wait_output_phase(BOUND_POLL_PHASE);
    poll.index = rx_env.predictor.frame_starts.size() - 1;
    poll.counter = int'(rx_env.predictor.model.deframer.frame_counter);
    env.apb.read(REG_STATUS, poll.status);
    env.apb.read(REG_IRQ_STATUS, poll.irq_status);
    env.apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_MODE_MISMATCH);
    bound_polls.push_back(poll);
  endtask

  // Single flips in three payload rows of every transmit frame from a counter on
  function automatic void bound_place_flips(int from, int count);
    for (int f = from; f < from + count; f++)
    foreach (BOUND_FLIP_ROWS[r])
    line.add_row_burst(f, BOUND_FLIP_ROWS[r], line_random.below(ROW_INFO_W), 1);
  endfunction

  // Lock at W = 2 on a line that is clean except for placed flips
  task automatic bound_start();
    if (rx_env.scenario.randomize() with {
          w == BOUND_W;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    line.keep_words = 1'b1;
    rx_env.predictor.keep_history = 1'b1;
    start_e2e(rx_env.scenario, BOUND_W);
    rx_env.scoreboard.check_latency = 1'b1;
    bound_calibrate();
  endtask

  // Frames output while the planned writes are made, polled in each frame
  task automatic bound_run(bound_write_t plan[$], int frames);
    int last;
    int stop;
    bound_poll_t poll;
    last = -1;
    foreach (plan[i]) if (plan[i].index > last) last = plan[i].index;
    last += frames;
    stop = vif.cycle + (last + 8) * FRAME_WORDS;
    poll.index = -1;
    while (poll.index < last && vif.cycle < stop) begin
      int earlier;
      earlier = poll.index;
      bound_poll(poll);
      env.report.check(earlier < 0 || poll.index == earlier + 1, $sformatf(
                       "cycle %0d: polled output frame %0d after frame %0d", vif.cycle, poll.index,
                       earlier));
      foreach (plan[i]) begin
        bound_write_t entry;
        if (plan[i].index != poll.index) continue;
        entry = plan[i];
        entry.cycle = bound_boundary(poll.index) + FRAME_WORDS + entry.offset;
        bound_write_at(entry);
      end
    end
    env.report.check(poll.index >= last, $sformatf("cycle %0d: output stopped at frame %0d of %0d",
                                                   vif.cycle, poll.index, last));
    foreach (plan[i]) begin
      bit made;
      made = 1'b0;
      foreach (bound_done[k]) made |= bound_done[k].index == plan[i].index && bound_done[k].addr == plan[i].addr;
      env.report.check(made, $sformatf("write planned in output frame %0d never made", plan[i].index));
    end
  endtask

  // Every write fell at its planned offset from the boundary that followed
  function automatic void bound_check_offsets();
    foreach (bound_done[i]) begin
      int boundary;
      if (bound_done[i].index + 1 >= rx_env.predictor.frame_starts.size()) continue;
      boundary = bound_boundary(bound_done[i].index + 1);
      env.report.check(bound_done[i].cycle - boundary == bound_done[i].offset, $sformatf(
                       "write in cycle %0d is %0d cycles from the boundary in cycle %0d, planned %0d",
                       bound_done[i].cycle, bound_done[i].cycle - boundary, boundary,
                       bound_done[i].offset));
    end
  endfunction

  // First frame index that uses a receive write: loaded at the next boundary when it completes
  // before it, else at the boundary after, and in use from the frame after the load
  function automatic int bound_first_frame(bound_write_t entry);
    return entry.index + (entry.offset < 0 ? 2 : 3);
  endfunction

  // FEC_BYPASS in use for a frame index by the specification, from the writes made
  function automatic bit bound_bypass_of(int index);
    bit value;
    int from;
    value = 1'b0;
    from = -1;
    foreach (bound_done[i]) begin
      if (bound_done[i].addr != REG_RX_CFG) continue;
      if (bound_first_frame(bound_done[i]) <= index && bound_first_frame(bound_done[i]) > from) begin
        value = bound_done[i].data[3];
        from = bound_first_frame(bound_done[i]);
      end
    end
    return value;
  endfunction

  // Frames whose client words left uncorrected, in the model and on m_client, by counter
  function automatic void bound_raw_frames(output bit model_raw[int], output bit port_raw[int],
                                           output int words[int]);
    int beat_at[int];
    foreach (rx_env.scoreboard.out_beats[i]) beat_at[int'(rx_env.scoreboard.out_beats[i].cycle)] = i;
    foreach (rx_env.predictor.history[i]) begin
      client_record_t record;
      client_t sent;
      int counter;
      record = rx_env.predictor.history[i];
      counter = int'(record.counter);
      if (!line.frame_start.exists(counter)) continue;
      sent = sent_slot(counter, record.slot);
      if (!words.exists(counter)) begin
        words[counter] = 0;
        model_raw[counter] = 1'b0;
        port_raw[counter] = 1'b0;
      end
      words[counter]++;
      if (record.data != sent) model_raw[counter] = 1'b1;
      if (beat_at.exists(int'(record.cycle)) &&
          rx_env.scoreboard.out_beats[beat_at[int'(record.cycle)]].data != sent)
        port_raw[counter] = 1'b1;
    end
  endfunction

  // Mode mismatch flag of a model frame by counter, or -1
  function automatic int bound_model_mismatch(int counter);
    foreach (rx_env.predictor.model.deframer.frames[k])
    if (int'(rx_env.predictor.model.deframer.frames[k].counter) == counter)
      return rx_env.predictor.model.deframer.frames[k].mode_mismatch;
    return -1;
  endfunction

  // Each polled frame against the specification: uncorrected output, STATUS.MODE_MISMATCH
  // and its interrupt bit, which a frame that follows a mismatching one may also show
  function automatic void bound_check_frames(string what);
    bit model_raw[int];
    bit port_raw[int];
    int words[int];
    int wrong_model;
    int wrong_port;
    int checked;
    bound_raw_frames(model_raw, port_raw, words);
    wrong_model = 0;
    wrong_port = 0;
    checked = 0;
    foreach (bound_polls[p]) begin
      bound_poll_t poll;
      bit expected;
      bit earlier;
      bit status;
      bit irq;
      int mismatch;
      poll = bound_polls[p];
      if (!words.exists(poll.counter) || words[poll.counter] != FRAME_SLOTS) continue;
      expected = bound_bypass_of(poll.index);
      earlier = bound_bypass_of(poll.index - 1);
      status = poll.status[STATUS_MODE_MISMATCH];
      irq = poll.irq_status[IRQ_MODE_MISMATCH];
      mismatch = bound_model_mismatch(poll.counter);
      checked++;
      env.report.note($sformatf(
                      "%s: frame %0d (counter %0d) bypass %0d by the specification; model output %0s, MODE_MISMATCH %0d; design output %0s, STATUS.MODE_MISMATCH %0d, IRQ bit %0d",
                      what, poll.index, poll.counter, expected,
                      model_raw[poll.counter] ? "raw" : "corrected", mismatch,
                      port_raw[poll.counter] ? "raw" : "corrected", status, irq));

      // The model against the specification
      if (model_raw[poll.counter] != expected || mismatch != int'(expected)) begin
        wrong_model++;
        env.report.check(1'b0, $sformatf(
                         "%s: model frame %0d (counter %0d) output %0s with MODE_MISMATCH %0d, the specification gives bypass %0d",
                         what, poll.index, poll.counter,
                         model_raw[poll.counter] ? "raw" : "corrected", mismatch, expected));
      end

      // The design against the specification
      if (port_raw[poll.counter] != expected) begin
        wrong_port++;
        env.report.check(1'b0, $sformatf(
                         "%s: frame %0d (counter %0d) left m_client %0s, expected %0s", what,
                         poll.index, poll.counter, port_raw[poll.counter] ? "uncorrected" : "corrected",
                         expected ? "uncorrected" : "corrected"));
        rx_env.scoreboard.record_failure(rx_env.predictor.frame_starts[poll.index], $sformatf(
                                         "frame counter %0d output %0s", poll.counter,
                                         expected ? "uncorrected" : "corrected"), $sformatf(
                                         "%0s", port_raw[poll.counter] ? "uncorrected" : "corrected"));
      end
      if (status != expected) begin
        wrong_port++;
        env.report.check(1'b0, $sformatf(
                         "%s: STATUS 0x%08h in frame %0d (counter %0d), MODE_MISMATCH expected %0d",
                         what, poll.status, poll.index, poll.counter, expected));
        rx_env.scoreboard.record_failure(rx_env.predictor.frame_starts[poll.index] + BOUND_POLL_PHASE,
                                         $sformatf("STATUS.MODE_MISMATCH %0d in frame counter %0d", expected,
                                                   poll.counter), $sformatf("%0d", status));
      end
      if ((expected && !irq) || (!expected && !earlier && irq)) begin
        wrong_port++;
        env.report.check(1'b0, $sformatf(
                         "%s: IRQ_STATUS 0x%08h in frame %0d (counter %0d), mode mismatch bit expected %0d",
                         what, poll.irq_status, poll.index, poll.counter, expected));
        rx_env.scoreboard.record_failure(rx_env.predictor.frame_starts[poll.index] + BOUND_POLL_PHASE,
                                         $sformatf("IRQ_STATUS bit 9 %0d in frame counter %0d", expected,
                                                   poll.counter), $sformatf("%0d", irq));
      end
    end
    env.report.check(checked >= bound_polls.size() - 2 && checked > 0, $sformatf(
                     "%s: %0d of %0d polled frames had all their words compared", what, checked,
                     bound_polls.size()));
    env.report.note($sformatf("%s: %0d frames checked, %0d model and %0d design differences from the specification",
                              what, checked, wrong_model, wrong_port));
  endfunction

  // A write planned while frame index is output
  function automatic bound_write_t bound_entry(int index, int offset, logic [11:0] addr,
                                               logic [31:0] data);
    bound_write_t entry;
    entry.index = index;
    entry.offset = offset;
    entry.cycle = -1;
    entry.addr = addr;
    entry.data = data;
    return entry;
  endfunction

  // RX_CFG.FEC_BYPASS set in the middle of one frame and cleared four frames later, against
  // a far end that sends FEC_BYPASS 0
  task automatic test_bound_bypass();
    bound_write_t plan[$];
    int first;
    watchdog_cycles = 40 * FRAME_WORDS;
    bound_start();
    bound_place_flips(0, 40);
    wait_output_frames(2, (BOUND_W + 10) * FRAME_WORDS);
    first = rx_env.predictor.frame_starts.size() + 1;
    plan.push_back(bound_entry(first, -(FRAME_WORDS + RX_BOUNDARY_LAT) + 170 + line_random.below(120),
                               REG_RX_CFG, 32'(BOUND_W) | 32'h8));
    plan.push_back(bound_entry(first + 4, -(FRAME_WORDS + RX_BOUNDARY_LAT) + 170 + line_random.below(120),
                               REG_RX_CFG, 32'(BOUND_W)));
    env.apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_MODE_MISMATCH);
    bound_run(plan, BOUND_TAIL_FRAMES);
    finish_e2e(1'b0, 2);
    bound_check_offsets();
    bound_check_frames("FEC_BYPASS set and cleared");
  endtask

  // PRBS checker errors of the word on rx_line_data in a cycle, predicted from the bits
  // before it, or -1 when a word was not kept
  function automatic longint bound_prbs_errors(int cycle);
    logic [30:0] history;
    line_t previous;
    line_t word;
    longint errors;
    if (!line.rx_sent.exists(cycle - 1) || !line.rx_sent.exists(cycle)) return -1;
    previous = line.rx_sent[cycle-1];
    word = line.rx_sent[cycle];
    for (int j = 0; j < 31; j++) history[j] = previous[LINE_W-1-j];
    errors = 0;
    for (int i = 0; i < LINE_W; i++) begin
      if (word[i] != (history[27] ^ history[30])) errors++;
      history = {history[29:0], word[i]};
    end
    return errors;
  endfunction

  // PRBS checker errors of the words in cycles after one cycle up to and with another
  function automatic longint bound_prbs_window(int after, int upto);
    longint total;
    total = 0;
    for (int cycle = after + 1; cycle <= upto; cycle++) begin
      longint errors;
      errors = bound_prbs_errors(cycle);
      if (errors < 0) return -1;
      total += errors;
    end
    return total;
  endfunction

  // PRBS_CHK_EN switched on and off at each offset from a boundary. The count covers the words
  // from the cycle after the boundary that loads the enable to the boundary that loads the
  // disable.
  task automatic bound_prbs_sweep();
    foreach (BOUND_OFFSETS[k]) begin
      bound_write_t plan[$];
      bound_poll_t poll;
      logic [31:0] value;
      int offset;
      int on_index;
      int on_boundary;
      int off_boundary;
      longint expected;
      string others;
      offset = BOUND_OFFSETS[k];

      // Clear PRBS_ERR while the checker is off, then switch it on and off two frames apart
      bound_poll(poll);
      env.apb.read(REG_PRBS_ERR, value);
      on_index = poll.index;
      plan.push_back(bound_entry(on_index, offset, REG_LINE_CFG, 32'h1 << LINE_PRBS_CHK));
      plan.push_back(bound_entry(on_index + 2, offset, REG_LINE_CFG, 32'h0));
      begin
        bound_write_t entry;
        entry = plan[0];
        entry.cycle = bound_boundary(on_index) + FRAME_WORDS + offset;
        bound_write_at(entry);
      end
      for (int n = 0; n < BOUND_PRBS_FRAMES - 1; n++) begin
        bound_poll(poll);
        if (poll.index == on_index + 2) begin
          bound_write_t entry;
          entry = plan[1];
          entry.cycle = bound_boundary(poll.index) + FRAME_WORDS + offset;
          bound_write_at(entry);
        end
      end
      env.apb.read(REG_PRBS_ERR, value);

      // Expected window by the specification
      on_boundary = bound_boundary(on_index + (offset < 0 ? 1 : 2));
      off_boundary = bound_boundary(on_index + (offset < 0 ? 3 : 4));
      expected = bound_prbs_window(on_boundary, off_boundary);
      env.report.check(expected >= 0, $sformatf(
                       "PRBS offset %0d: line words of cycles %0d..%0d not kept", offset,
                       on_boundary + 1, off_boundary));

      // Name the shifted windows that would give the value read, for the failure case
      others = "";
      if (longint'(value) != expected)
      for (int shift = -BOUND_PRBS_SHIFT; shift <= BOUND_PRBS_SHIFT; shift++) begin
        for (int frame_shift = -1; frame_shift <= 1; frame_shift++) begin
          longint candidate;
          int from;
          int upto;
          if (shift == 0 && frame_shift == 0) continue;
          from = on_boundary + shift + FRAME_WORDS * frame_shift;
          upto = off_boundary + shift + FRAME_WORDS * frame_shift;
          candidate = bound_prbs_window(from, upto);
          if (candidate == longint'(value))
            others = {others, $sformatf(" cycles %0d..%0d (boundaries moved by %0d cycles and %0d frames)",
                                        from + 1, upto, shift, frame_shift)};
        end
      end
      env.report.check(longint'(value) == expected, $sformatf(
                       "PRBS offset %0d: PRBS_ERR %0d, expected %0d for the words of cycles %0d..%0d%s",
                       offset, value, expected, on_boundary + 1, off_boundary,
                       others == "" ? "" : {", the value read fits", others}));
      if (longint'(value) != expected)
        rx_env.scoreboard.record_failure(off_boundary, $sformatf(
                                         "PRBS_ERR %0d for the words of cycles %0d..%0d", expected,
                                         on_boundary + 1, off_boundary), $sformatf(
                                         "%0d%s", value, others));
      env.report.note($sformatf(
                      "PRBS offset %0d: PRBS_ERR %0d, the words of cycles %0d..%0d give %0d", offset,
                      value, on_boundary + 1, off_boundary, expected));
    end
  endtask

  // Receive shadow writes in each cycle around the boundary: FEC_BYPASS toggled with the
  // write completing at each offset, then PRBS_CHK_EN on and off at each offset
  task automatic test_bound_shadow();
    bound_write_t plan[$];
    int first;
    bit value;
    watchdog_cycles = (BOUND_W + 40 + BOUND_SPACING * $size(BOUND_OFFSETS) +
                       BOUND_PRBS_FRAMES * $size(BOUND_OFFSETS)) * FRAME_WORDS;
    bound_start();
    bound_place_flips(0, 90);
    wait_output_frames(2, (BOUND_W + 10) * FRAME_WORDS);
    first = rx_env.predictor.frame_starts.size() + 1;
    value = 1'b0;
    foreach (BOUND_OFFSETS[k]) begin
      value = !value;
      plan.push_back(bound_entry(first + BOUND_SPACING * k, BOUND_OFFSETS[k], REG_RX_CFG,
                                 32'(BOUND_W) | (32'(value) << 3)));
    end
    if (value)
      plan.push_back(bound_entry(first + BOUND_SPACING * $size(BOUND_OFFSETS), -150, REG_RX_CFG,
                                 32'(BOUND_W)));
    env.apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_MODE_MISMATCH);
    bound_run(plan, BOUND_TAIL_FRAMES);
    bound_prbs_sweep();
    finish_e2e(1'b0, 2);
    bound_check_offsets();
    bound_check_frames("FEC_BYPASS at each offset");
  endtask

  // Corrected bits of one output frame in the model
  function automatic longint bound_frame_corrected(int index);
    return model_corrected(index, index);
  endfunction

  // PRE_FEC over the first run after lock, with flips only in row pairs 0 and 1 of the first
  // frame of the run and of the frame after it
  task automatic test_bound_pre_fec();
    int primer;
    int first;
    int stop;
    int first_count;
    int next_count;
    logic [31:0] value;
    longint expected;
    longint model_run;
    read_header();
    watchdog_cycles = (pre_fec_run + BOUND_W + 24) * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == BOUND_W;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, BOUND_W);
    rx_env.scoreboard.check_latency = 1'b1;

    // Find the primer at sync, so that the flips land in frames not yet sent
    stop = vif.cycle + 12 * FRAME_WORDS;
    while (rx_env.predictor.aligner.sync_cycles.size() == 0 && vif.cycle < stop) @(posedge vif.clk);
    env.report.check(rx_env.predictor.aligner.sync_cycles.size() != 0, "the model never locked");
    if (rx_env.predictor.aligner.sync_cycles.size() == 0) return;
    primer = -1;
    foreach (line.frame_start[counter])
    if (line.frame_start[counter] <= rx_env.predictor.aligner.sync_cycles[0] &&
        (primer < 0 || line.frame_start[counter] > line.frame_start[primer]))
      primer = counter;
    first = primer + 1;
    env.report.check(primer >= 0 && (!line.frame_start.exists(first) ||
                     line.frame_start[first] < line.frame_start[primer]), $sformatf(
                     "cycle %0d: frame %0d after the primer %0d already sent", vif.cycle, first,
                     primer));
    foreach (BOUND_FIRST_FLIPS[i])
      line.add_row_burst(first, BOUND_FIRST_FLIPS[i][0], BOUND_FIRST_FLIPS[i][1], 1);
    foreach (BOUND_NEXT_FLIPS[i])
      line.add_row_burst(first + pre_fec_run, BOUND_NEXT_FLIPS[i][0], BOUND_NEXT_FLIPS[i][1], 1);
    first_count = $size(BOUND_FIRST_FLIPS);
    next_count = $size(BOUND_NEXT_FLIPS);
    env.report.note($sformatf(
                    "sync on frame %0d: %0d flips in row pairs 0 and 1 of frame %0d, %0d in those of frame %0d",
                    primer, first_count, first, next_count, first + pre_fec_run));

    // Before the run completes PRE_FEC holds zero
    wait_output_frames(pre_fec_run - 1, (pre_fec_run + BOUND_W + 8) * FRAME_WORDS);
    wait_output_phase(BOUND_POLL_PHASE);
    rx_env.read_counters();
    env.apb.read(reg_pre_fec, value);
    env.report.check(value == 0, $sformatf("cycle %0d: PRE_FEC %0d in output frame %0d, expected 0",
                                           last_access(), value, frames_out()));

    // In the frame after the run, PRE_FEC is the run
    wait_output_frames(1, 4 * FRAME_WORDS);
    wait_output_phase(BOUND_POLL_PHASE);
    env.report.check(rx_env.predictor.frame_starts.size() == pre_fec_run + 1, $sformatf(
                     "cycle %0d: %0d output frames started, expected %0d", vif.cycle,
                     rx_env.predictor.frame_starts.size(), pre_fec_run + 1));
    env.apb.read(reg_pre_fec, value);
    model_run = model_corrected(0, pre_fec_run - 1);
    expected = first_count;
    env.report.check(longint'(value) == expected, $sformatf(
                     "cycle %0d: PRE_FEC %0d after the first run, expected %0d (flips of frame %0d), %0d flips in row pairs 0 and 1 of frame %0d",
                     last_access(), value, expected, first, next_count, first + pre_fec_run));
    if (longint'(value) != expected)
      rx_env.scoreboard.record_failure(last_access(), $sformatf("PRE_FEC %0d", expected),
                                       $sformatf("PRE_FEC %0d", value));
    env.report.note($sformatf("PRE_FEC %0d after the first run, model %0d", value, model_run));
    finish_e2e(1'b1, 2);

    // The model corrects exactly the flips placed
    env.report.check(model_run == expected && bound_frame_corrected(0) == first_count &&
                     bound_frame_corrected(pre_fec_run) == next_count, $sformatf(
                     "model: %0d corrected bits in the first run, %0d in its first frame and %0d in the frame after it, %0d and %0d flipped",
                     model_run, bound_frame_corrected(0), bound_frame_corrected(pre_fec_run),
                     first_count, next_count));
  endtask

  // PRBS_CHK_EN switched on and off while the receive path is held in RX_SRST, then while it
  // hunts on a random line, where the receive shadow loads in every cycle. Each window counts
  // the words from the second cycle after the enabling write to the cycle after the disabling
  // one.
  task automatic test_bound_held();
    acf_tb_held_window window;
    int chained;
    logic [31:0] cleared;
    read_header();
    watchdog_cycles = 40 * FRAME_WORDS;
    window = new(seed);
    chained = 0;
    line.random_source = 1'b1;
    line.keep_words = 1'b1;
    rx_reset(1'b1);
    env.apb.write(REG_LINE_CFG, 32'h0);
    env.apb.read(REG_PRBS_ERR, cleared);
    env.report.note($sformatf("cycle %0d: random line, receive path held in RX_SRST", vif.cycle));
    for (int k = 0; k < 2 * BOUND_HELD_WINDOWS; k++) begin
      timed_access_t plan[$];
      timed_access_t done[$];
      logic [31:0] value;
      logic [31:0] status;
      int on;
      int off;
      longint expected;
      string others;
      string held;
      held = k < BOUND_HELD_WINDOWS ? "in RX_SRST" : "out of frame";

      // Release the receive path half way, so that it hunts on the random line
      if (k == BOUND_HELD_WINDOWS) begin
        rx_reset(1'b0);
        env.wait_cycles(2 * FRAME_WORDS);
        env.report.note($sformatf("cycle %0d: RX_SRST released", vif.cycle));
      end
      if (k % BOUND_HELD_WINDOWS == 0) begin
        if (window.randomize() with {span == 2;} == 0) env.abort("held window constraints failed");
      end else if (window.randomize() == 0) begin
        env.abort("held window constraints failed");
      end

      // Check that PRBS_ERR stays at zero while the checker is off
      env.apb.read(REG_PRBS_ERR, value);
      env.report.check(value == 0, $sformatf("cycle %0d, %s: PRBS_ERR %0d with the checker off",
                                             last_access(), held, value));
      env.apb.read(REG_STATUS, status);
      env.report.check(!status[STATUS_IN_FRAME], $sformatf(
                       "cycle %0d, %s: STATUS 0x%08h in frame on a random line", last_access(),
                       held, status));

      // Switch the checker on and off in the drawn cycles
      on = vif.cycle + 2 + window.lead;
      off = on + window.span;
      if (window.span == 2) chained++;
      plan.push_back(timed_write(on, REG_LINE_CFG, 32'h1 << LINE_PRBS_CHK, "checker on"));
      plan.push_back(timed_write(off, REG_LINE_CFG, 32'h0, "checker off"));
      timed_accesses(plan, done);
      env.wait_cycles(BOUND_HELD_SETTLE);
      env.apb.read(REG_PRBS_ERR, value);

      // Compare with the words counted, naming the shifted windows that fit the value read
      expected = bound_prbs_window(on + 1, off + 1);
      env.report.check(expected > 0, $sformatf(
                       "%s: line words of cycles %0d..%0d not kept or free of PRBS errors", held,
                       on + 2, off + 1));
      others = "";
      if (longint'(value) != expected)
      for (int shift = -BOUND_PRBS_SHIFT; shift <= BOUND_PRBS_SHIFT; shift++) begin
        if (shift == 0) continue;
        if (bound_prbs_window(on + 1 + shift, off + 1 + shift) == longint'(value))
          others = {others, $sformatf(" a shift of %0d cycles", shift)};
      end
      env.report.check(longint'(value) == expected, $sformatf(
                       "%s, writes in cycles %0d and %0d: PRBS_ERR %0d, expected %0d for the words of cycles %0d..%0d%s",
                       held, on, off, value, expected, on + 2, off + 1,
                       others == "" ? "" : {", the value read fits", others}));
      if (longint'(value) != expected)
        rx_env.scoreboard.record_failure(off + 1, $sformatf(
                                         "PRBS_ERR %0d for the words of cycles %0d..%0d",
                                         expected, on + 2, off + 1), $sformatf("%0d%s", value,
                                                                                others));
      env.report.note($sformatf("%s: checker written on in cycle %0d and off in %0d, PRBS_ERR %0d, words of cycles %0d..%0d give %0d",
                                held, on, off, value, on + 2, off + 1, expected));
    end
    env.report.check(chained > 0, "no window with its two writes back to back");
  endtask

  // Run a receive boundary test by name, returning zero for an unknown name
  task automatic run_bound_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "rx_bound_pre_fec": test_bound_pre_fec();
      "rx_bound_bypass": test_bound_bypass();
      "rx_bound_shadow": test_bound_shadow();
      "rx_bound_held": test_bound_held();
      default: found = 1'b0;
    endcase
  endtask
