// Receive requests that meet, placed to the cycle

  localparam int MEET_W = 2;
  localparam int MEET_RX_OFFSETS[3] = '{-1, 0, 1};
  // CTRL write that sets RX_SRST, in cycles after L(m) of the marker that declares loss of
  // frame. The loss is counted from L(m) + 4 on, because LOF_EVENTS shows it in L(m) + 6.
  localparam int MEET_LOF_WRITES[4] = '{3, 4, 5, 1};
  localparam int MEET_LOF_COUNTED_FROM = 4;
  localparam int MEET_MARKER_BITS = 16;
  localparam int MEET_POLL_PHASE = 150;
  localparam int MEET_RESET_CYCLES = 60;
  // STATUS.IN_FRAME falls this many cycles after the first bit of the marker that declares
  // loss of frame, which is the cycle in which the loss is decided at the ports
  localparam int MEET_LOF_DECIDE = 5;
  // Row pair k leaves the decoder 320 W + 54 cycles after its first bit is received
  localparam int MEET_DECODE_LAT = 54;
  localparam int MEET_HOLD_CYCLES = 300;
  localparam int MEET_HELD_TAKE = 5;
  localparam int MEET_BYTE_FIRST = 16;
  localparam int MEET_BYTE_SPAN = 180;
  localparam int MEET_IRQ_BEFORE = 3;
  localparam int MEET_IRQ_AFTER = 8;

  typedef struct {
    bit valid;
    bit ready;
    logic [7:0] data;
    bit irq;
  } meet_port_t;

  bit meet_driving;
  int meet_allowed;
  int meet_take_cycle;
  meet_port_t meet_ports[int];
  int meet_subcases;
  int meet_planned;

  // Drive m_gcc_tready after the plain sink: high while fewer bytes were taken than allowed,
  // and in one chosen cycle
  task automatic drive_meet_ready();
    forever begin
      @(negedge vif.clk);
      #(CLOCK_PERIOD / 8);
      if (meet_driving)
        vif.m_gcc_tready = gcc_taken_cycles.size() < meet_allowed || vif.cycle == meet_take_cycle;
    end
  endtask

  task automatic record_meet_ports();
    forever begin
      @(posedge vif.clk);
      meet_ports[vif.cycle] = '{valid: vif.m_gcc_tvalid === 1'b1, ready: vif.m_gcc_tready === 1'b1,
                                data: vif.m_gcc_tdata, irq: vif.irq === 1'b1};
    end
  endtask

  function automatic bit meet_taken(int cycle);
    return meet_ports.exists(cycle) && meet_ports[cycle].valid && meet_ports[cycle].ready;
  endfunction

  // Cycle in which row pair 1 of a line frame leaves the decoder in steady state, from the
  // cycle that carries the frame's marker on rx_line_data
  function automatic longint meet_pair_one(longint marker);
    return marker + 1 + 320 * MEET_W + MEET_DECODE_LAT;
  endfunction

  // Cycle in which rx_line_data carries the marker of a transmit frame still to come
  function automatic int meet_marker_of(int counter);
    return line.frame_start[line.frame_counter] + FRAME_WORDS * (counter - line.frame_counter);
  endfunction

  // Lock at W = 2 on a clean line with GCC at 256 bytes a frame
  task automatic meet_rx_start(bit full_gcc);
    if (full_gcc) begin
      if (rx_env.scenario.randomize() with {
            w == MEET_W;
            ratio_code == 0;
            burst_length == 0;
            gcc_overflow == 0;
            gcc_valid_percent == 100;
          } == 0)
        env.abort("scenario constraints failed");
    end else if (rx_env.scenario.randomize() with {
          w == MEET_W;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, MEET_W);
    rx_env.scoreboard.check_latency = 1'b1;
  endtask

  // Compare the last read of a counter with the model steps shown since the read before
  function automatic longint meet_count_since(logic [11:0] addr, const ref count_step_t steps[$],
                                              input int show);
    int last;
    last = rx_env.counter_reads[addr].size() - 1;
    return acf_tb_rx_env::sum_between(steps, rx_env.counter_cycles[addr][last-1] - show,
                                      rx_env.counter_cycles[addr][last] - show);
  endfunction

  // Model value of an IRQ_STATUS bit as a read in a cycle returns it, from the events shown
  // after the write that last cleared the bit
  function automatic bit meet_irq_model(const ref count_step_t steps[$], input int show,
                                        input int cleared, input int cycle);
    foreach (steps[i])
      if (steps[i].amount != 0 && steps[i].cycle + show > cleared && steps[i].cycle + show <= cycle)
        return 1'b1;
    return 1'b0;
  endfunction

  // Compare irq, which only the bit under test unmasks, with the model around an event
  function automatic void meet_check_irq(const ref count_step_t steps[$], input int show,
                                         input int cleared, input int from, input int last,
                                         input string what);
    int wrong;
    int first_wrong;
    int rise;
    wrong = 0;
    first_wrong = -1;
    rise = -1;
    for (int cycle = from; cycle <= last; cycle++) begin
      bit expected;
      expected = meet_irq_model(steps, show, cleared, cycle);
      if (!meet_ports.exists(cycle) || meet_ports[cycle].irq != expected) begin
        wrong++;
        if (first_wrong < 0) first_wrong = cycle;
      end
      if (rise < 0 && meet_ports.exists(cycle) && meet_ports[cycle].irq) rise = cycle;
    end
    env.report.note($sformatf("%s: irq rises in cycle %0d of %0d..%0d", what, rise, from, last));
    env.report.check(wrong == 0, $sformatf("%s: irq differs from the model in %0d of cycles %0d..%0d, first in %0d",
                                           what, wrong, from, last, first_wrong));
    if (wrong != 0)
      rx_env.scoreboard.record_failure(first_wrong, $sformatf("irq %0d", meet_irq_model(
                                       steps, show, cleared, first_wrong)), $sformatf(
                                       "irq %0d", meet_ports[first_wrong].irq));
  endfunction

  // Report a read against its model value as a case
  function automatic void meet_check_read(int cycle, string what, longint got, longint expected);
    env.report.check(got == expected, $sformatf("cycle %0d, %s: read %0d, model %0d", cycle, what,
                                                got, expected));
    env.report.note($sformatf("cycle %0d, %s: read %0d, model %0d", cycle, what, got, expected));
    if (got != expected)
      rx_env.scoreboard.record_failure(cycle, $sformatf("%s %0d", what, expected), $sformatf(
                                       "%s %0d", what, got));
  endfunction

  // Damage the marker of a later frame, so that it declares loss of frame with N_LOSS of one,
  // and complete the CTRL write that sets RX_SRST a chosen number of cycles after the marker
  task automatic meet_lof_case(int after_marker);
    int locks;
    int losses;
    int counter;
    int marker;
    int write;
    int cleared;
    int release_cycle;
    int lock_cycle;
    int found;
    bit counted;
    string outcome;
    logic [31:0] status;
    timed_access_t plan[$];
    timed_access_t done[$];
    count_step_t events[$];

    // Pick the marker two frames ahead
    locks = rx_env.predictor.aligner.sync_cycles.size();
    losses = rx_env.predictor.aligner.lof_events.size();
    wait_output_frames(2, (MEET_W + 8) * FRAME_WORDS);
    env.wait_phase(MEET_POLL_PHASE);
    counter = line.frame_counter + 2;
    marker = meet_marker_of(counter);
    line.add_row_burst(counter, 0, 0, MEET_MARKER_BITS);
    write = marker + after_marker;
    counted = after_marker >= MEET_LOF_COUNTED_FROM;
    outcome = "counted";
    if (!counted) outcome = "not counted";
    env.report.note($sformatf("loss of frame at the marker of frame %0d in cycle %0d, decided in %0d, CTRL write due in %0d, %s",
                              counter, marker, marker + MEET_LOF_DECIDE, write, outcome));

    // Clear bit 5 and start LOF_EVENTS afresh
    env.apb.write(reg_irq_status, 32'h1 << irq_bit["LOF"]);
    cleared = last_access();
    rx_env.read_counter(REG_LOF_EVENTS);

    // Read LOF_EVENTS, set RX_SRST, then read back to back. The last two reads come after
    // L(m) + 6 in every placement, so they show the loss if it is counted.
    env.ctrl[CTRL_RX_SRST] = 1'b1;
    plan.push_back(timed_read(write - 2, REG_LOF_EVENTS, "LOF_EVENTS before the write"));
    plan.push_back(timed_write(write, REG_CTRL, env.ctrl, "RX_SRST set"));
    plan.push_back(timed_read(write + 2, REG_LOF_EVENTS, "LOF_EVENTS after the write"));
    plan.push_back(timed_read(write + 4, reg_status, "STATUS"));
    plan.push_back(timed_read(write + 6, reg_irq_status, "IRQ_STATUS"));
    plan.push_back(timed_read(write + 8, REG_LOF_EVENTS, "LOF_EVENTS late"));
    timed_accesses(plan, done);
    env.wait_cycles(MEET_IRQ_AFTER);

    // The model declared the loss at that marker, and the write completed in the planned cycle
    found = -1;
    for (int i = losses; i < rx_env.predictor.aligner.lof_events.size(); i++)
      if (rx_env.predictor.aligner.lof_events[i].cycle == marker) found = i;
    env.report.check(found >= 0 && rx_env.predictor.aligner.lof_events.size() == losses + 1,
                     $sformatf("model: %0d losses of frame after cycle %0d, none at the damaged marker in %0d",
                               rx_env.predictor.aligner.lof_events.size() - losses, cleared, marker));
    env.report.check(done[1].cycle - marker == after_marker, $sformatf(
                     "CTRL write in cycle %0d, L(m) + %0d for the marker in %0d, planned L(m) + %0d",
                     done[1].cycle, done[1].cycle - marker, marker, after_marker));
    env.report.note($sformatf("meet L(m) + %0d: marker in cycle %0d, loss decided in %0d, RX_SRST written in %0d, increment cycle %0d against c + 1 = %0d",
                              after_marker, marker, marker + MEET_LOF_DECIDE, done[1].cycle,
                              marker + SHOW_LOF - 1, done[1].cycle + 1));

    // The model itself follows the rule for this placement
    if (found >= 0)
      env.report.check(rx_env.predictor.aligner.lof_events[found].amount == longint'(counted), $sformatf(
                       "model: loss at L(m) = %0d with the write in L(m) + %0d counts %0d, expected %0d",
                       marker, after_marker, rx_env.predictor.aligner.lof_events[found].amount,
                       counted));

    // LOF_EVENTS and bit 5 against the model
    rx_env.note_counter_read(REG_LOF_EVENTS, done[0].data, done[0].cycle);
    meet_check_read(done[0].cycle, "LOF_EVENTS", done[0].data,
                    meet_count_since(REG_LOF_EVENTS, rx_env.predictor.aligner.lof_events, SHOW_LOF));
    rx_env.note_counter_read(REG_LOF_EVENTS, done[2].data, done[2].cycle);
    meet_check_read(done[2].cycle, "LOF_EVENTS", done[2].data,
                    meet_count_since(REG_LOF_EVENTS, rx_env.predictor.aligner.lof_events, SHOW_LOF));
    env.report.check(meet_count_since(REG_LOF_EVENTS, rx_env.predictor.aligner.lof_events,
                                      SHOW_LOF) == longint'(counted && done[2].cycle >= marker + SHOW_LOF),
                     "model: LOF_EVENTS after the write disagrees with the placement");
    rx_env.note_counter_read(REG_LOF_EVENTS, done[5].data, done[5].cycle);
    meet_check_read(done[5].cycle, "LOF_EVENTS", done[5].data,
                    meet_count_since(REG_LOF_EVENTS, rx_env.predictor.aligner.lof_events, SHOW_LOF));
    env.report.check(meet_count_since(REG_LOF_EVENTS, rx_env.predictor.aligner.lof_events,
                                      SHOW_LOF) == longint'(counted && done[2].cycle < marker + SHOW_LOF),
                     "model: late LOF_EVENTS read disagrees with the placement");
    meet_check_read(done[4].cycle, "IRQ_STATUS bit 5", done[4].data[irq_bit["LOF"]],
                    meet_irq_model(rx_env.predictor.aligner.lof_events, SHOW_LOF, cleared,
                                   done[4].cycle));
    env.report.check(meet_irq_model(rx_env.predictor.aligner.lof_events, SHOW_LOF, cleared,
                                    done[4].cycle) == counted,
                     "model: IRQ_STATUS bit 5 disagrees with the placement");
    events = rx_env.predictor.aligner.lof_events;
    meet_check_irq(events, SHOW_LOF, cleared, marker + SHOW_LOF - MEET_IRQ_BEFORE,
                   write + MEET_IRQ_AFTER, $sformatf("loss of frame, write in L(m) + %0d",
                                                     after_marker));

    // The aligner returns to hunt under RX_SRST
    status = done[3].data;
    env.report.check(status[1:0] == ALIGN_HUNT && !status[status_in_frame] && !status[status_lof],
                     $sformatf("cycle %0d, %0d after the write: STATUS 0x%08h, expected hunt out of frame without LOF",
                               done[3].cycle, done[3].cycle - done[1].cycle, status));

    // Release and lock again from the first marker after the release
    env.wait_cycles(MEET_RESET_CYCLES);
    env.apb.read(reg_status, status);
    env.report.check(status[1:0] == ALIGN_HUNT, $sformatf(
                     "cycle %0d: STATUS 0x%08h late in RX_SRST, expected hunt", last_access(),
                     status));
    rx_reset(1'b0);
    release_cycle = last_access();
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    check_lock($sformatf("meet L(m) + %0d, after RX_SRST", after_marker), release_cycle, lock_cycle);
    wait_model_lock(locks, 6 * FRAME_WORDS);
    meet_subcases++;
  endtask

  task automatic test_meet_lof_srst();
    logic [31:0] align_cfg;
    watchdog_cycles = 80 * FRAME_WORDS;
    meet_rx_start(1'b0);

    // Declare loss of frame at the first bad marker, and let only bit 5 reach irq
    align_cfg = (ALIGN_CFG_RESET & ~header("ACF_ALIGN_CFG_N_LOSS_MASK")) |
        (32'h1 << header("ACF_ALIGN_CFG_N_LOSS_SHIFT"));
    env.apb.write(REG_ALIGN_CFG, align_cfg);
    env.apb.write(reg_irq_mask, 32'h1 << irq_bit["LOF"]);
    meet_planned = $size(MEET_LOF_WRITES);
    foreach (MEET_LOF_WRITES[i]) meet_lof_case(MEET_LOF_WRITES[i]);
    finish_e2e(1'b1, 2);
  endtask

  // Bytes in the receive GCC FIFO at the start of a cycle, by the rule of the replay
  function automatic int meet_occupancy(longint upto);
    longint writes[$];
    int occupancy;
    int w;
    int t;
    foreach (gcc_frames_out[f])
    for (int n = 0; n < gcc_frames_out[f].count; n++)
    writes.push_back(gcc_frames_out[f].cycle + GCC_WRITE_LAT + n);
    occupancy = 0;
    w = 0;
    t = 0;
    while ((w < writes.size() && writes[w] < upto) ||
           (t < gcc_taken_cycles.size() && gcc_taken_cycles[t] < upto)) begin
      longint cycle;
      bit added;
      cycle = upto;
      if (w < writes.size() && writes[w] < cycle) cycle = writes[w];
      if (t < gcc_taken_cycles.size() && gcc_taken_cycles[t] < cycle) cycle = gcc_taken_cycles[t];
      added = 1'b0;
      if (w < writes.size() && writes[w] == cycle) begin
        added = occupancy < GCC_FIFO_BYTES;
        w++;
      end
      if (t < gcc_taken_cycles.size() && gcc_taken_cycles[t] == cycle) begin
        occupancy--;
        t++;
      end
      if (added) occupancy++;
    end
    return occupancy;
  endfunction

  // GCC bytes of the output frame whose row pair 1 leaves the decoder in a cycle
  function automatic int meet_frame_bytes(longint pair_one, output int first_byte);
    first_byte = -1;
    foreach (gcc_frames_out[f])
    if (gcc_frames_out[f].cycle == pair_one) begin
      first_byte = gcc_frames_out[f].first;
      return gcc_frames_out[f].count;
    end
    return 0;
  endfunction

  // Wait until the model has output row pair 1 of a frame
  task automatic meet_wait_pair_one(longint pair_one);
    int stop;
    int first_byte;
    stop = vif.cycle + 4 * FRAME_WORDS;
    while (vif.cycle < stop && (gcc_frames_out.size() == 0 || gcc_frames_out[$].cycle < pair_one))
      @(negedge vif.clk);
    env.report.check(meet_frame_bytes(pair_one, first_byte) != 0, $sformatf(
                     "model: no GCC bytes of a frame with row pair 1 out in cycle %0d, the steady state timing",
                     pair_one));
  endtask

  // Fill the FIFO with m_gcc stopped so that byte n - 1 of a frame takes its last place, and
  // let m_gcc take one byte in the write cycle of byte n, offset by a cycle either way
  task automatic meet_full_case(int offset);
    int counter;
    longint pair_one[3];
    int bytes[3];
    int first_byte;
    int stop_cycle;
    int stop_level;
    int release_count;
    int n;
    int byte_write;
    int cleared;
    int base;
    logic [7:0] delivered[$];
    count_step_t drops[$];
    timed_access_t plan[$];
    timed_access_t done[$];
    bit ok;

    // Frames two and three ahead fill the FIFO, and the fourth meets the take
    wait_output_frames(1, (MEET_W + 8) * FRAME_WORDS);
    env.wait_phase(MEET_POLL_PHASE);
    counter = line.frame_counter + 3;
    foreach (pair_one[i]) pair_one[i] = meet_pair_one(meet_marker_of(counter - 2 + i));
    n = MEET_BYTE_FIRST + line_random.below(MEET_BYTE_SPAN);
    byte_write = int'(pair_one[2]) + GCC_WRITE_LAT + n;
    env.report.note($sformatf("frame %0d: row pair 1 due out in cycle %0d, byte %0d written in %0d, m_gcc take due in %0d",
                              counter, pair_one[2], n, byte_write, byte_write + offset));

    // Stop m_gcc before the first write of the frames that fill the FIFO
    stop_cycle = int'(pair_one[0]) + GCC_WRITE_LAT - MEET_BYTE_FIRST;
    wait_until_cycle(stop_cycle);
    meet_allowed = gcc_taken_cycles.size();
    stop_level = meet_occupancy(stop_cycle);
    env.apb.write(reg_irq_status, 32'h1 << irq_bit["GCC_DROP"]);
    cleared = last_access();
    rx_env.read_counter(REG_GCC_DROP);

    // Once both filling frames are known, let m_gcc take what leaves room for bytes 0 to n - 1
    meet_wait_pair_one(pair_one[0]);
    meet_wait_pair_one(pair_one[1]);
    bytes[0] = meet_frame_bytes(pair_one[0], first_byte);
    bytes[1] = meet_frame_bytes(pair_one[1], first_byte);
    release_count = stop_level + bytes[0] + bytes[1] + n - GCC_FIFO_BYTES;
    env.report.check(release_count >= 0, $sformatf(
                     "frames of %0d and %0d GCC bytes over a level of %0d cannot fill the FIFO by byte %0d",
                     bytes[0], bytes[1], stop_level, n));
    if (release_count < 0) return;
    meet_allowed = gcc_taken_cycles.size() + release_count;
    meet_take_cycle = byte_write + offset;

    // Read GCC_DROP and IRQ_STATUS across the write of byte n
    base = byte_write + (offset > 0 ? -1 : 0);
    plan.push_back(timed_read(base, REG_GCC_DROP, "GCC_DROP"));
    plan.push_back(timed_read(base + 2, reg_irq_status, "IRQ_STATUS"));
    plan.push_back(timed_read(base + 4, REG_GCC_DROP, "GCC_DROP"));
    timed_accesses(plan, done);
    env.wait_cycles(MEET_IRQ_AFTER);
    meet_take_cycle = -1;

    // The take met the write of byte n into a full FIFO
    meet_wait_pair_one(pair_one[2]);
    bytes[2] = meet_frame_bytes(pair_one[2], first_byte);
    env.report.check(bytes[2] > n + 2, $sformatf("frame %0d carries %0d GCC bytes, byte %0d planned",
                                                 counter, bytes[2], n));
    env.report.check(meet_taken(byte_write + offset) &&
                     gcc_taken_cycles.size() == meet_allowed + 1, $sformatf(
                     "m_gcc: %0d takes after the stop, %0d planned, the last in cycle %0d, planned in %0d",
                     gcc_taken_cycles.size() - (meet_allowed - release_count), release_count + 1,
                     gcc_taken_cycles[$], byte_write + offset));
    env.report.check(meet_occupancy(byte_write - 1) == GCC_FIFO_BYTES - 1 &&
                     meet_occupancy(byte_write) == GCC_FIFO_BYTES - int'(offset < 0), $sformatf(
                     "replay: %0d bytes held before the write of byte %0d in cycle %0d and %0d before that of byte %0d",
                     meet_occupancy(byte_write), n, byte_write, meet_occupancy(byte_write - 1),
                     n - 1));
    env.report.note($sformatf("meet %0d: byte %0d of frame %0d written in cycle %0d = D(f, 1) %0d + %0d + %0d, m_gcc took a byte in %0d, %0d bytes held before the write",
                              offset, n, counter, byte_write, pair_one[2], GCC_WRITE_LAT, n,
                              byte_write + offset, meet_occupancy(byte_write)));

    // Judge the drops and reads by the replay, which drops byte n when the take meets it
    ok = replay_gcc_fifo(gcc_frames_out, gcc_frame_bytes, gcc_taken_cycles, delivered, drops);
    env.report.check(ok, "replay: a take found the FIFO empty");
    begin
      bit dropped;
      dropped = 1'b0;
      foreach (drops[i]) if (drops[i].cycle == byte_write) dropped = 1'b1;
      env.report.check(dropped == (offset >= 0), $sformatf(
                       "replay: byte %0d %0s with the take %0d cycles from its write", n,
                       dropped ? "dropped" : "kept", offset));
    end
    rx_env.note_counter_read(REG_GCC_DROP, done[0].data, done[0].cycle);
    meet_check_read(done[0].cycle, "GCC_DROP", done[0].data,
                    meet_count_since(REG_GCC_DROP, drops, SHOW_GCC_DROP));
    meet_check_read(done[1].cycle, "IRQ_STATUS bit 4", done[1].data[irq_bit["GCC_DROP"]],
                    meet_irq_model(drops, SHOW_GCC_DROP, cleared, done[1].cycle));
    rx_env.note_counter_read(REG_GCC_DROP, done[2].data, done[2].cycle);
    meet_check_read(done[2].cycle, "GCC_DROP", done[2].data,
                    meet_count_since(REG_GCC_DROP, drops, SHOW_GCC_DROP));
    meet_check_irq(drops, SHOW_GCC_DROP, cleared, byte_write - MEET_IRQ_BEFORE,
                   byte_write + MEET_IRQ_AFTER, $sformatf("GCC drop, meet %0d", offset));

    // Drain with the source stopped, then refill the transmit frames
    meet_allowed = 1 << 30;
    env.gcc.enabled = 1'b0;
    wait_output_frames(3, 6 * FRAME_WORDS);
    env.gcc.enabled = 1'b1;
    wait_output_frames(5, 8 * FRAME_WORDS);
    meet_subcases++;
  endtask

  task automatic test_meet_gcc_full_take();
    watchdog_cycles = 90 * FRAME_WORDS;
    rx_env.scoreboard.gcc_lossy = 1'b1;
    rx_env.gcc_drops_allowed = 1'b1;
    meet_driving = 1'b1;
    meet_rx_start(1'b1);
    env.apb.write(reg_irq_mask, 32'h1 << irq_bit["GCC_DROP"]);
    wait_output_frames(3, (MEET_W + 8) * FRAME_WORDS);
    meet_planned = $size(MEET_RX_OFFSETS);
    foreach (MEET_RX_OFFSETS[i]) meet_full_case(MEET_RX_OFFSETS[i]);

    // Stop the source early enough that every byte sent reaches m_gcc before the end
    env.gcc.enabled = 1'b0;
    wait_output_frames(MEET_W + 4, (MEET_W + 8) * FRAME_WORDS);
    finish_e2e(1'b1, 2);
    check_gcc_fifo();
  endtask

  // Set RX_SRST while bytes wait in the FIFO, with one byte taken a cycle before the write,
  // in its cycle or a cycle after
  task automatic meet_srst_case(int offset);
    int locks;
    int write;
    int release_cycle;
    int lock_cycle;
    int held_until;
    int offer;
    int fresh;
    int first_byte;
    longint byte_zero;
    bit held;
    logic [7:0] held_data;
    timed_access_t plan[$];
    timed_access_t done[$];

    // Let bytes gather for most of a frame, then set RX_SRST
    locks = rx_env.predictor.aligner.sync_cycles.size();
    wait_output_frames(2, (MEET_W + 8) * FRAME_WORDS);
    wait_output_phase(MEET_POLL_PHASE);
    meet_allowed = gcc_taken_cycles.size();
    write = vif.cycle + MEET_HOLD_CYCLES;
    meet_take_cycle = write + offset;
    env.ctrl[CTRL_RX_SRST] = 1'b1;
    plan.push_back(timed_write(write, REG_CTRL, env.ctrl, "RX_SRST set"));
    timed_accesses(plan, done);
    env.wait_cycles(MEET_RESET_CYCLES);
    meet_take_cycle = -1;
    rx_reset(1'b0);
    release_cycle = last_access();

    // Take a byte still held a few cycles after the release
    wait_until_cycle(release_cycle + MEET_HELD_TAKE);
    meet_allowed = 1 << 30;
    wait_model_lock(locks, 6 * FRAME_WORDS);
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    check_lock($sformatf("meet %0d, after RX_SRST", offset), release_cycle, lock_cycle);
    wait_output_frames(2, (MEET_W + 8) * FRAME_WORDS);

    // The take met the write, with a byte offered in the write cycle
    env.report.check(meet_ports.exists(write) && meet_ports[write].valid && meet_taken(write + offset),
                     $sformatf("cycle %0d: no byte on m_gcc in the CTRL write or none taken in %0d",
                               write, write + offset));
    held = meet_ports[write].valid && !meet_ports[write].ready;
    held_data = meet_ports[write].data;
    env.report.check(held == (offset != 0), $sformatf(
                     "m_gcc byte in the CTRL write cycle %0d %0s, planned %0s", write,
                     held ? "held" : "taken", offset != 0 ? "held" : "taken"));
    env.report.note($sformatf("meet %0d: RX_SRST written in cycle %0d, m_gcc byte %02h offered and %0s in it, a byte taken in %0d",
                              offset, done[0].cycle, held_data, held ? "held" : "taken",
                              write + offset));

    // First frame that the model outputs after the reset, and the write of its byte 0
    fresh = -1;
    foreach (gcc_frames_out[f]) if (fresh < 0 && gcc_frames_out[f].cycle > write) fresh = f;
    env.report.check(fresh >= 0, "model: no GCC bytes of a frame output after RX_SRST");
    if (fresh < 0) return;
    byte_zero = gcc_frames_out[fresh].cycle + GCC_WRITE_LAT;
    first_byte = gcc_frames_out[fresh].first;

    // The held byte stays until taken, then m_gcc is quiet until the new bytes arrive
    held_until = write;
    offer = -1;
    for (int cycle = write + 1; cycle <= vif.cycle - 1 && offer < 0; cycle++) begin
      if (!meet_ports.exists(cycle)) continue;
      if (held) begin
        if (!meet_ports[cycle].valid || meet_ports[cycle].data != held_data) begin
          env.report.check(1'b0, $sformatf("cycle %0d: m_gcc byte %02h held since cycle %0d withdrawn (tvalid %0d data %02h)",
                                           cycle, held_data, write, meet_ports[cycle].valid,
                                           meet_ports[cycle].data));
          rx_env.scoreboard.record_failure(cycle, $sformatf("m_gcc %02h held", held_data),
                                           $sformatf("tvalid %0d data %02h",
                                                     meet_ports[cycle].valid,
                                                     meet_ports[cycle].data));
          held = 1'b0;
        end else if (meet_ports[cycle].ready) begin
          held = 1'b0;
          held_until = cycle;
        end
      end else if (meet_ports[cycle].valid) begin
        offer = cycle;
      end
    end
    env.report.check(offer >= byte_zero && meet_ports[offer].data == gcc_frame_bytes[first_byte],
                     $sformatf("first m_gcc byte after the held one in cycle %0d (%02h), byte 0 of the first frame after the reset written in %0d (%02h)",
                               offer, offer >= 0 ? meet_ports[offer].data : 8'h0, byte_zero,
                               gcc_frame_bytes[first_byte]));
    if (offer >= 0 && offer < byte_zero)
      rx_env.scoreboard.record_failure(offer, $sformatf("m_gcc quiet until cycle %0d", byte_zero),
                                       $sformatf("m_gcc %02h", meet_ports[offer].data));
    env.report.check(offset == 0 || held_until == (offset > 0 ? write + 1 : release_cycle + MEET_HELD_TAKE),
                     $sformatf("held byte taken in cycle %0d", held_until));
    env.report.note($sformatf("meet %0d: %0s, m_gcc quiet from cycle %0d to %0d, byte 0 of the first frame after the reset written in %0d and offered in %0d",
                              offset, offset == 0 ? "no byte held" : $sformatf(
                              "held byte taken in cycle %0d", held_until), held_until + 1,
                              offer - 1, byte_zero, offer));
    meet_subcases++;
  endtask

  task automatic test_meet_gcc_srst();
    watchdog_cycles = 80 * FRAME_WORDS;
    meet_driving = 1'b1;
    meet_rx_start(1'b1);
    wait_output_frames(2, (MEET_W + 8) * FRAME_WORDS);
    meet_planned = $size(MEET_RX_OFFSETS);
    foreach (MEET_RX_OFFSETS[i]) meet_srst_case(MEET_RX_OFFSETS[i]);
    finish_e2e(1'b1, 2);
    env.report.check(rx_env.scoreboard.gcc_srst_resets >= $size(MEET_RX_OFFSETS), $sformatf(
                     "scoreboard saw %0d RX_SRST writes", rx_env.scoreboard.gcc_srst_resets));
  endtask

  // Run a receive meeting test by name, returning zero for an unknown name
  task automatic run_meet_rx_test(string name, output bit found);
    found = name.len() > 8 && name.substr(0, 7) == "rx_meet_";
    if (!found) return;
    read_header();
    rule_errors = 0;
    rule_reported = 0;
    loop_filter = 1'b0;
    meet_driving = 1'b0;
    meet_allowed = 1 << 30;
    meet_take_cycle = -1;
    meet_subcases = 0;
    meet_planned = 0;
    fork
      watch_model();
      record_m_gcc();
      drive_meet_ready();
      record_meet_ports();
      watch_reset_rules();
    join_none
    case (name)
      "rx_meet_lof_srst": test_meet_lof_srst();
      "rx_meet_gcc_full_take": test_meet_gcc_full_take();
      "rx_meet_gcc_srst": test_meet_gcc_srst();
      default: $fatal(1, "tb_top: unknown test %s", name);
    endcase
    env.report.check(meet_planned > 0 && meet_subcases == meet_planned, $sformatf(
                     "%0d of %0d placements run", meet_subcases, meet_planned));
    env.report.check(rule_errors == 0, $sformatf("%0d port rule violations around the resets",
                                                 rule_errors));
  endtask
