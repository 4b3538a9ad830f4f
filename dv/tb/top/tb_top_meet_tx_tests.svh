// Transmit requests that meet, placed to the cycle

  localparam int MEET_OFFSETS[3] = '{-1, 0, 1};
  localparam int MEET_WRITE_PHASE = 100;
  localparam int MEET_BURST_WORD = 17;
  localparam int MEET_RATIO_GAP = 100;

  acf_tb_random meet_random;
  int meet_rx_from;
  int meet_rx_until;

  // Cycle in which tx_line_data carries word 0 of a frame of the running epoch
  function automatic int meet_start(int frame);
    return env.log.t0_online + FRAME_WORDS * frame;
  endfunction

  function automatic int meet_frame_now();
    return (vif.cycle - env.log.t0_online) / FRAME_WORDS;
  endfunction

  // Cycle in which slot j of a frame leaves its FIFO
  function automatic int meet_exit(int frame, int slot);
    return meet_start(frame) + slot_word(slot) - L_TX;
  endfunction

  // First cycle of the running epoch, two cycles after the write that released TX_SRST
  function automatic int meet_epoch_start();
    int release_cycle;
    release_cycle = -1;
    foreach (env.log.apb[i])
      if (env.log.apb[i].write && env.log.apb[i].addr == REG_CTRL &&
          !env.log.apb[i].data[CTRL_TX_SRST] && env.log.apb[i].cycle < env.log.t0_online)
        release_cycle = env.log.apb[i].cycle;
    env.report.check(release_cycle >= 0 && env.log.t0_online == release_cycle + FRAME0_AFTER_SRST,
                     $sformatf("frame 0 in cycle %0d, expected %0d after the release in cycle %0d",
                               env.log.t0_online, FRAME0_AFTER_SRST, release_cycle));
    return release_cycle + 2;
  endfunction

  // Check that the port carries the marker and counter of a frame in its cycle
  function automatic void meet_check_start(int frame);
    line_t word;
    logic [OH_FC_W-1:0] counter;
    word = env.log.tx_words[meet_start(frame)];
    counter = word[OH_FC_LSB+:OH_FC_W] ^ env.model.scramble_mask[0][OH_FC_LSB+:OH_FC_W];
    env.report.check(word[OH_MARKER_W-1:0] == MARKER && counter == OH_FC_W'(frame), $sformatf(
                     "cycle %0d: no marker with counter %0d on tx_line_data", meet_start(frame),
                     frame));
  endfunction

  // Fields of a frame as sent
  function automatic acf_tx_frame meet_parse(int frame);
    frame_words_t words;
    acf_tx_frame parsed;
    logic [OH_MARKER_W-1:0] marker;
    foreach (words[k]) words[k] = env.log.tx_words[meet_start(frame)+k];
    parsed = new();
    env.model.parse_frame(words, parsed, marker);
    return parsed;
  endfunction

  // Syndrome of codeword r of the set of a frame, zero for a valid codeword
  function automatic syndrome_t meet_syndrome(int frame, int row);
    codeword_t word;
    for (int i = 0; i < ROW_W; i++)
      word[i] = env.log.tx_words[meet_start(frame-1)+i/2][(i%2)*ROW_W+row];
    for (int c = 0; c < ROW_W; c++)
      word[ROW_W+c] = env.log.tx_words[meet_start(frame)+row/2][(row%2)*ROW_W+c];
    return env.bch.syndrome(word);
  endfunction

  // Complete one write in a planned cycle
  task automatic meet_write(int cycle, logic [11:0] addr, logic [31:0] data, string what,
                            output int done_cycle);
    timed_access_t plan[$];
    timed_access_t done[$];
    plan.push_back(timed_write(cycle, addr, data, what));
    timed_accesses(plan, done);
    done_cycle = done[0].cycle;
    env.report.note($sformatf("cycle %0d: %s", done_cycle, what));
  endtask

  // Complete one read in a planned cycle
  task automatic meet_read(int cycle, logic [11:0] addr, string what, output logic [31:0] value);
    timed_access_t plan[$];
    timed_access_t done[$];
    plan.push_back(timed_read(cycle, addr, what));
    timed_accesses(plan, done);
    value = done[0].data;
  endtask

  // Wait a quarter period past the falling edge before cycle - 1, so that a source enabled
  // there drives its first word in the cycle
  task automatic meet_before(int cycle);
    wait_until_cycle(cycle - 1);
    #(CLOCK_PERIOD / 4);
  endtask

  // Find the transfer or stall of s_client in a cycle, -1 when tvalid was low
  function automatic int meet_client_at(int cycle, output bit taken);
    taken = 1'b0;
    foreach (env.log.client_beats[i])
      if (env.log.client_beats[i].cycle == cycle) begin
        taken = 1'b1;
        return int'(env.log.client_beats[i].dest);
      end
    foreach (env.log.client_stalls[i])
      if (env.log.client_stalls[i].cycle == cycle) return int'(env.log.client_stalls[i].dest);
    return -1;
  endfunction

  // Index of the word accepted in a cycle, -1 if none
  function automatic int meet_beat_index(int cycle);
    foreach (env.log.client_beats[i]) if (env.log.client_beats[i].cycle == cycle) return i;
    return -1;
  endfunction

  // 1 for a GCC transfer, 0 for a stall and -1 when tvalid was low
  function automatic int meet_gcc_at(int cycle);
    foreach (env.log.gcc_beats[i]) if (env.log.gcc_beats[i].cycle == cycle) return 1;
    foreach (env.log.gcc_stalls[i]) if (env.log.gcc_stalls[i] == cycle) return 0;
    return -1;
  endfunction

  // Check that s_client carried a word for a channel in a cycle, and that it was taken or
  // refused as the specification gives
  function automatic void meet_expect_client(int cycle, int dest, bit taken, string why);
    bit seen_taken;
    int seen_dest;
    seen_dest = meet_client_at(cycle, seen_taken);
    env.report.check(seen_dest == dest, $sformatf(
                     "cycle %0d: s_client_tvalid for channel %0d expected (%s), got channel %0d",
                     cycle, dest, why, seen_dest));
    if (seen_dest == dest)
      env.report.check(seen_taken == taken, $sformatf(
                       "case cycle %0d, %s: expected s_client_tready %0d, got %0d", cycle, why,
                       taken, seen_taken));
  endfunction

  function automatic void meet_expect_gcc(int cycle, bit taken, string why);
    int seen;
    seen = meet_gcc_at(cycle);
    env.report.check(seen >= 0, $sformatf("cycle %0d: s_gcc_tvalid low, expected high (%s)", cycle,
                                          why));
    if (seen >= 0)
      env.report.check(seen == int'(taken), $sformatf(
                       "case cycle %0d, %s: expected s_gcc_tready %0d, got %0d", cycle, why, taken,
                       seen));
  endfunction

  // Words in the FIFO of a channel at the start of a cycle, replayed from the accepted words
  // and the slot exits of the specification under one channelization
  function automatic int meet_fifo_level(int chan, int chans, int epoch_start, int cycle);
    int slot_at[FRAME_WORDS];
    int taken[int];
    int level;
    foreach (slot_at[k]) slot_at[k] = -1;
    for (int j = 0; j < FRAME_SLOTS; j++) slot_at[slot_word(j)] = j;
    foreach (env.log.client_beats[i])
      if (int'(env.log.client_beats[i].dest) == chan) taken[env.log.client_beats[i].cycle] = 1;
    level = 0;
    for (int c = epoch_start; c < cycle; c++) begin
      int position;
      position = c + L_TX - env.log.t0_online;
      if (position >= 0 && slot_at[position%FRAME_WORDS] >= 0 &&
          slot_at[position%FRAME_WORDS] % chans == chan && level > 0)
        level--;
      if (taken.exists(c)) level++;
    end
    return level;
  endfunction

  // GCC bytes accepted and not yet assigned to a frame at the start of a cycle. The snapshot
  // of frame f in T(f) - L_GCC takes up to 256 of the bytes accepted before it.
  function automatic int meet_gcc_unassigned(int epoch_start, int cycle);
    int assigned;
    int accepted;
    assigned = 0;
    for (int f = 0; meet_start(f) - L_GCC < cycle; f++) begin
      int earlier;
      earlier = 0;
      foreach (env.log.gcc_beats[i])
        if (env.log.gcc_beats[i].cycle >= epoch_start &&
            env.log.gcc_beats[i].cycle < meet_start(f) - L_GCC)
          earlier++;
      assigned += earlier - assigned < GCC_BYTES_PER_FRAME ? earlier - assigned : GCC_BYTES_PER_FRAME;
    end
    accepted = 0;
    foreach (env.log.gcc_beats[i])
      if (env.log.gcc_beats[i].cycle >= epoch_start && env.log.gcc_beats[i].cycle < cycle)
        accepted++;
    return accepted - assigned;
  endfunction

  // Check that a frame switches the channelization after three announcing frames
  function automatic void meet_check_switch(int frame, logic [1:0] from, logic [1:0] to);
    for (int f = frame - 4; f <= frame; f++) begin
      acf_tx_frame parsed;
      mode_id_t expected;
      parsed = meet_parse(f);
      expected = '0;
      expected.cur_chan = f < frame ? from : to;
      if (f > frame - 4 && f < frame) begin
        expected.ann_valid = 1'b1;
        expected.ann_chan = to;
        expected.ann_fc = 8'(frame);
      end
      env.report.check(parsed.mode == expected, $sformatf(
                       "frame %0d: mode ID 0x%04h, expected 0x%04h", f, parsed.mode, expected));
    end
  endfunction

  // Drive random words on rx_line_data between two cycles, zero outside them
  task automatic meet_drive_rx();
    forever begin
      @(negedge vif.clk);
      vif.rx_line_data = vif.cycle >= meet_rx_from && vif.cycle <= meet_rx_until ?
          meet_random.word() : '0;
    end
  endtask

  // Pick one of two names, as a string of its own length
  function automatic string meet_pick(bit first, string yes, string no);
    return first ? yes : no;
  endfunction

  // Name a line word by where it came from
  function automatic string meet_line_name(int cycle, line_t word);
    if (word == '0) return "zero";
    if (word == env.log.rx_words[cycle-2]) return "rx_line_data of two cycles before";
    return "other data";
  endfunction

  // Check tx_line_data against rx_line_data of two cycles before, or against zero
  function automatic void meet_expect_loop(int cycle, bit loop, string why);
    line_t expected;
    line_t got;
    expected = loop ? env.log.rx_words[cycle-2] : '0;
    got = env.log.tx_words[cycle];
    env.report.check(!loop || expected != '0, $sformatf(
                     "cycle %0d: rx_line_data of two cycles before is zero", cycle));
    env.report.check(got == expected, $sformatf(
                     "case cycle %0d, %s: expected %s on tx_line_data, got %s", cycle, why,
                     meet_line_name(cycle, expected), meet_line_name(cycle, got)));
  endfunction

  // Report the first cycle after a LINE_LOOPBACK write from which tx_line_data follows the
  // written value up to a last cycle
  function automatic void meet_measure_loop(int write_cycle, int last, bit loop, string what);
    int first;
    first = -1;
    for (int c = last; c > write_cycle; c--) begin
      line_t expected;
      expected = loop ? env.log.rx_words[c-2] : '0;
      if (env.log.tx_words[c] != expected) break;
      first = c;
    end
    env.report.note($sformatf("cycle %0d: LINE_LOOPBACK %0d %s, tx_line_data follows it from cycle %0d (write + %0d)",
                              write_cycle, loop, what, first, first - write_cycle));
  endfunction

  // Transmit shadow writes that complete one cycle before, in and one cycle after the
  // transmit boundary T(f) - L_CFG. FEC_BYPASS shows in the mode ID and the parity, the
  // error burst in the syndrome of the codeword that holds it.
  task automatic test_tx_meet_shadow_load();
    int frame;
    int runs[$];
    int firsts[$];
    int fields[$];
    env.tx_start(CHAN_1X400);
    env.client.valid_percent = 90;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.apb.write(REG_ERR_BURST, burst_value(100, 50, 5));
    frame = meet_frame_now() + 2;

    for (int field = 0; field < 2; field++) begin
      foreach (MEET_OFFSETS[i]) begin
        logic [11:0] addr;
        logic [31:0] value;
        int boundary;
        int done;
        addr = field == 0 ? REG_TX_CFG : REG_LINE_CFG;
        value = field == 0 ? 32'h4 : 32'h1 << LINE_ERR_BURST;
        boundary = meet_start(frame) - L_CFG;
        meet_write(boundary + MEET_OFFSETS[i], addr, value, $sformatf(
                   "%s on, %0d cycles from the boundary of frame %0d in cycle %0d",
                   meet_pick(field == 0, "FEC_BYPASS", "ERR_BURST_EN"), MEET_OFFSETS[i], frame, boundary),
                   done);
        env.report.check(done - boundary == MEET_OFFSETS[i], $sformatf(
                         "write completed %0d cycles from the boundary, planned %0d",
                         done - boundary, MEET_OFFSETS[i]));
        runs.push_back(frame);
        fields.push_back(field);
        firsts.push_back(done < boundary ? frame : frame + 1);
        meet_write(meet_start(frame + 1) + MEET_WRITE_PHASE, addr, 32'h0, "field off", done);
        frame += 3;
      end
    end
    wait_until_cycle(meet_start(frame) + 10);

    // Judge each run by its frames as sent
    foreach (runs[r]) begin
      for (int f = runs[r] - 1; f <= runs[r] + 2; f++) begin
        bit expected;
        bit seen;
        meet_check_start(f);
        expected = f >= firsts[r] && f <= runs[r] + 1;
        if (fields[r] == 0) begin
          acf_tx_frame parsed;
          parsed = meet_parse(f);
          seen = parsed.mode.fec_bypass;
        end else begin
          seen = meet_syndrome(f, 10) != '0;
        end
        env.report.check(seen == expected, $sformatf(
                         "case run %0d frame %0d: %s expected %0d, got %0d", r, f,
                         meet_pick(fields[r] == 0, "FEC_BYPASS", "error burst"), expected, seen));
      end
      env.report.note($sformatf("run %0d: %s from frame %0d, as the specification gives", r,
                                meet_pick(fields[r] == 0, "FEC_BYPASS", "error burst"), firsts[r]));
    end
    env.tx_finish();
  endtask

  // LINE_LOOPBACK written while TX_SRST holds the path, in use two cycles after the write and
  // on the line two cycles later: at the start of the reset, just before its release and,
  // out of reset, just after it
  task automatic test_tx_meet_shadow_srst();
    timed_access_t plan[$];
    timed_access_t done[$];
    int set_cycle;
    int release_cycle;
    logic [31:0] loop;
    loop = 32'h1 << LINE_LOOPBACK;
    meet_random = new(seed);
    meet_rx_from = 0;
    meet_rx_until = -1;
    fork
      meet_drive_rx();
    join_none
    env.tx_start(CHAN_1X400);
    env.client.valid_percent = 90;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.wait_frames(1);

    // Loopback on in the first write after the one that sets TX_SRST, off 20 cycles later
    set_cycle = vif.cycle + 20;
    meet_rx_from = set_cycle - 10;
    meet_rx_until = set_cycle + 80;
    env.ctrl[CTRL_TX_SRST] = 1'b1;
    plan.push_back(timed_write(set_cycle, REG_CTRL, env.ctrl, "TX_SRST set"));
    plan.push_back(timed_write(set_cycle + 2, REG_LINE_CFG, loop, "LINE_LOOPBACK on"));
    plan.push_back(timed_write(set_cycle + 22, REG_LINE_CFG, 32'h0, "LINE_LOOPBACK off"));
    timed_accesses(plan, done);
    wait_until_cycle(set_cycle + 60);
    env.tx_reset(1'b0);
    release_cycle = last_access();
    env.report.note($sformatf("TX_SRST from cycle %0d to %0d, LINE_LOOPBACK on in %0d, off in %0d",
                              set_cycle, release_cycle, done[1].cycle, done[2].cycle));
    meet_measure_loop(done[1].cycle, done[2].cycle, 1'b1, "under TX_SRST");
    meet_measure_loop(done[2].cycle, done[2].cycle + 8, 1'b0, "under TX_SRST");
    for (int d = 1; d <= 5; d++) begin
      meet_expect_loop(done[1].cycle + d, d >= 4, $sformatf(
                       "%0d cycles after LINE_LOOPBACK on under TX_SRST", d));
      meet_expect_loop(done[2].cycle + d, d < 4, $sformatf(
                       "%0d cycles after LINE_LOOPBACK off under TX_SRST", d));
    end
    env.wait_phase(0);
    env.wait_frames(1);

    // Loopback on and off in the last two writes before the release
    set_cycle = vif.cycle + 20;
    release_cycle = set_cycle + 60;
    meet_rx_from = set_cycle - 10;
    meet_rx_until = release_cycle + 9;
    plan.delete();
    done.delete();
    env.ctrl[CTRL_TX_SRST] = 1'b1;
    plan.push_back(timed_write(set_cycle, REG_CTRL, env.ctrl, "TX_SRST set"));
    timed_accesses(plan, done);
    plan.delete();
    env.ctrl[CTRL_TX_SRST] = 1'b0;
    plan.push_back(timed_write(release_cycle - 4, REG_LINE_CFG, loop, "LINE_LOOPBACK on"));
    plan.push_back(timed_write(release_cycle - 2, REG_LINE_CFG, 32'h0, "LINE_LOOPBACK off"));
    plan.push_back(timed_write(release_cycle, REG_CTRL, env.ctrl, "TX_SRST released"));
    env.log.t0_online = -1;
    timed_accesses(plan, done);
    env.wait_cycles(20);
    meet_measure_loop(release_cycle - 4, release_cycle + 1, 1'b1, "four cycles before the release");
    meet_measure_loop(release_cycle - 2, release_cycle + 8, 1'b0, "two cycles before the release");
    for (int c = release_cycle - 3; c <= release_cycle + 3; c++)
      meet_expect_loop(c, c >= release_cycle && c < release_cycle + 2, $sformatf(
                       "cycle %0d from the release, LINE_LOOPBACK on four and off two before it",
                       c - release_cycle));
    env.wait_phase(0);
    env.wait_frames(1);

    // Loopback on and off again in the first writes after the release. The path runs, so
    // both wait for the boundary of frame 1, which takes only the last value.
    set_cycle = vif.cycle + 20;
    release_cycle = set_cycle + 60;
    meet_rx_from = set_cycle - 10;
    meet_rx_until = release_cycle + 9;
    plan.delete();
    done.delete();
    env.ctrl[CTRL_TX_SRST] = 1'b1;
    plan.push_back(timed_write(set_cycle, REG_CTRL, env.ctrl, "TX_SRST set"));
    timed_accesses(plan, done);
    plan.delete();
    done.delete();
    env.ctrl[CTRL_TX_SRST] = 1'b0;
    plan.push_back(timed_write(release_cycle, REG_CTRL, env.ctrl, "TX_SRST released"));
    plan.push_back(timed_write(release_cycle + 2, REG_LINE_CFG, loop, "LINE_LOOPBACK on"));
    plan.push_back(timed_write(release_cycle + 4, REG_LINE_CFG, 32'h0, "LINE_LOOPBACK off"));
    env.log.t0_online = -1;
    timed_accesses(plan, done);
    env.wait_phase(0);
    for (int c = release_cycle + 3; c <= release_cycle + FRAME0_AFTER_SRST - 1; c++)
      meet_expect_loop(c, 1'b0, "LINE_LOOPBACK written after the release");
    env.report.check(env.log.t0_online == release_cycle + FRAME0_AFTER_SRST, $sformatf(
                     "frame 0 in cycle %0d, expected %0d", env.log.t0_online,
                     release_cycle + FRAME0_AFTER_SRST));
    env.wait_frames(3);
    for (int f = 0; f <= 2; f++) meet_check_start(f);
    env.tx_finish();
  endtask

  // An s_client word and an s_gcc byte in the cycle before, in and after the CTRL write that
  // sets TX_SRST, once for an inactive and once for an active channel
  task automatic test_tx_meet_srst_accept();
    logic [31:0] value;
    int slot_at[FRAME_WORDS];
    foreach (slot_at[k]) slot_at[k] = -1;
    for (int j = 0; j < FRAME_SLOTS; j++) slot_at[slot_word(j)] = j;
    env.tx_start(CHAN_1X400);

    for (int run = 0; run < 2; run++) begin
      int chan;
      int frame;
      int set_cycle;
      int release_cycle;
      int done;
      int set_phase;
      logic [7:0] held_byte;
      chan = run == 0 ? 1 : 0;
      frame = meet_frame_now() + 1;

      // Place the write where slots leave in the two cycles before it and in it, so that the
      // active FIFO never fills
      set_phase = 150;
      while (slot_at[set_phase+L_TX-2] < 0 || slot_at[set_phase+L_TX-1] < 0 ||
             slot_at[set_phase+L_TX] < 0)
        set_phase++;
      set_cycle = meet_start(frame) + set_phase;
      meet_read(set_cycle - 30, REG_TX_DROP + 12'(4 * chan), "TX_DROP cleared", value);

      // Offer from two cycles before the write, four bytes at most
      meet_before(set_cycle - 2);
      env.client.dests = '{2'(chan)};
      env.client.valid_percent = 100;
      env.client.enabled = 1'b1;
      env.gcc.valid_percent = 100;
      env.gcc.budget = 4;
      env.gcc.enabled = 1'b1;
      env.ctrl[CTRL_TX_SRST] = 1'b1;
      meet_write(set_cycle, REG_CTRL, env.ctrl, $sformatf(
                 "TX_SRST set with words for channel %0d", chan), done);

      // Stop after the word and byte refused in the first cycle of the reset, which are held
      env.wait_cycles(2);
      env.client.enabled = 1'b0;
      env.gcc.enabled = 1'b0;
      for (int c = set_cycle - 2; c <= set_cycle; c++) begin
        meet_expect_client(c, chan, 1'b1, "before the reset");
        meet_expect_gcc(c, 1'b1, "before the reset");
      end
      meet_expect_client(set_cycle + 1, chan, 1'b0, "first cycle of TX_SRST");
      meet_expect_gcc(set_cycle + 1, 1'b0, "first cycle of TX_SRST");

      // Count the drops under the reset, including the word of the write cycle, which is
      // detected before the reset takes effect. The second read is zero.
      env.wait_cycles(4);
      for (int k = 0; k < 2; k++) begin
        env.apb.read(REG_TX_DROP + 12'(4 * chan), value);
        env.report.check(value == (k == 0 && run == 0 ? 32'd3 : 32'd0), $sformatf(
                         "case cycle %0d: TX_DROP%0d read %0d after words in cycles %0d..%0d",
                         last_access(), chan, value, set_cycle - 2, set_cycle));
        env.apb.read(REG_UNDERRUN, value);
      end

      // The byte held through the reset is the only one of frame 0
      wait_until_cycle(set_cycle + 40);
      env.tx_reset(1'b0);
      release_cycle = last_access();
      env.wait_phase(0);
      env.wait_cycles(FIRST_PAYLOAD_WORD);
      meet_expect_client(release_cycle + 2, chan, 1'b1, "held word after the release");
      meet_expect_gcc(release_cycle + 2, 1'b1, "held byte after the release");
      held_byte = 8'h0;
      foreach (env.log.gcc_beats[i])
        if (env.log.gcc_beats[i].cycle == release_cycle + 2) held_byte = env.log.gcc_beats[i].data;
      begin
        acf_tx_frame parsed;
        parsed = meet_parse(0);
        env.report.check(parsed.gcc_count == 1 && parsed.gcc[0] == held_byte, $sformatf(
                         "case frame 0 after TX_SRST in cycle %0d: %0d GCC bytes, first 0x%02h, expected the one byte 0x%02h",
                         set_cycle, parsed.gcc_count, parsed.gcc[0], held_byte));
      end
      env.gcc.budget = -1;
      env.wait_frames(1);
    end

    env.client.dests = '{2'd0};
    env.client.valid_percent = 90;
    env.client.enabled = 1'b1;
    env.wait_frames(2);
    env.tx_finish();
  endtask

  // An s_client word in the cycle before, in and after the one in which slot 0 leaves its
  // FIFO at a change of channel activity: channel 1 goes inactive at the switch from 2x200G
  // to 1x400G and active at the first announcement of the change back
  task automatic test_tx_meet_switch_accept();
    int epoch_start;
    int frame;
    int exit_cycle;
    int done;
    logic [31:0] value;
    env.tx_start(CHAN_2X200);
    epoch_start = meet_epoch_start();
    env.client.dests = '{2'd0, 2'd1};
    env.client.valid_percent = 100;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.wait_frames(1);

    // Deactivation at the switch frame, announced from frame + 1
    frame = meet_frame_now() + 1;
    meet_write(meet_start(frame) + MEET_WRITE_PHASE, REG_TX_CFG, CHAN_1X400,
               "TX_CFG.CHAN 1x400G", done);
    exit_cycle = meet_exit(frame + 4, 0);
    wait_until_cycle(meet_start(frame + 3) + MEET_WRITE_PHASE);
    env.client.dests = '{2'd1};
    meet_read(exit_cycle - 30, REG_TX_DROP + 12'h4, "TX_DROP1 cleared", value);
    wait_until_cycle(exit_cycle + 4);
    env.client.dests = '{2'd0};
    env.apb.read(REG_TX_DROP + 12'h4, value);
    env.report.note($sformatf("switch frame %0d, slot 0 leaves in cycle %0d", frame + 4,
                              exit_cycle));
    env.report.check(meet_fifo_level(1, 2, epoch_start, exit_cycle - 1) == 2, $sformatf(
                     "channel 1 FIFO not full in cycle %0d", exit_cycle - 1));
    meet_expect_client(exit_cycle - 1, 1, 1'b0, "channel 1 active with a full FIFO");
    meet_expect_client(exit_cycle, 1, 1'b1, "channel 1 inactive from slot 0 of the switch frame");
    meet_expect_client(exit_cycle + 1, 1, 1'b1, "channel 1 inactive");
    env.wait_frames(1);
    meet_check_switch(frame + 4, CHAN_2X200, CHAN_1X400);

    // Activation at the first announcement of 2x200G
    frame = meet_frame_now() + 1;
    meet_write(meet_start(frame) + MEET_WRITE_PHASE, REG_TX_CFG, CHAN_2X200,
               "TX_CFG.CHAN 2x200G", done);
    exit_cycle = meet_exit(frame + 1, 0);
    wait_until_cycle(exit_cycle - 40);
    env.client.dests = '{2'd1};
    wait_until_cycle(meet_start(frame + 4) + FIRST_PAYLOAD_WORD + 2);
    env.client.dests = '{2'd0, 2'd1};
    env.wait_frames(2);
    meet_check_switch(frame + 4, CHAN_1X400, CHAN_2X200);
    env.report.note($sformatf("first announcement in frame %0d, slot 0 leaves in cycle %0d",
                              frame + 1, exit_cycle));
    meet_expect_client(exit_cycle - 1, 1, 1'b1, "channel 1 inactive");
    meet_expect_client(exit_cycle, 1, 1'b1, "channel 1 active from slot 0 of the announcement");
    meet_expect_client(exit_cycle + 1, 1, 1'b1, "channel 1 active with one word");
    meet_expect_client(exit_cycle + 2, 1, 1'b0, "channel 1 active with two words");
    begin
      acf_tx_frame parsed;
      int first;
      int second;
      parsed = meet_parse(frame + 4);
      first = meet_beat_index(exit_cycle);
      second = meet_beat_index(exit_cycle + 1);
      env.report.check(first >= 0 && second >= 0 &&
                       parsed.slots[1] == env.log.client_beats[first].data &&
                       parsed.slots[3] == env.log.client_beats[second].data, $sformatf(
                       "case frame %0d: slots 1 and 3 do not carry the words accepted in cycles %0d and %0d",
                       frame + 4, exit_cycle, exit_cycle + 1));
    end
    env.tx_finish();
  endtask

  // GCC bytes offered in every cycle, so that 256 wait when the snapshot of each frame takes
  // them. The byte of the snapshot cycle and of the cycle before it waits, and the next is taken.
  task automatic test_tx_meet_gcc_snapshot();
    int epoch_start;
    int frame;
    env.tx_start(CHAN_1X400);
    epoch_start = meet_epoch_start();
    env.client.valid_percent = 90;
    env.client.enabled = 1'b1;
    env.gcc.valid_percent = 100;
    env.gcc.enabled = 1'b1;
    env.wait_frames(2);
    frame = meet_frame_now() + 1;
    wait_until_cycle(meet_start(frame + 3) + FIRST_PAYLOAD_WORD);
    for (int f = frame; f < frame + 3; f++) begin
      int snapshot;
      acf_tx_frame parsed;
      snapshot = meet_start(f) - L_GCC;
      parsed = meet_parse(f);
      env.report.check(meet_gcc_unassigned(epoch_start, snapshot) == GCC_BYTES_PER_FRAME &&
                       parsed.gcc_count == GCC_BYTES_PER_FRAME, $sformatf(
                       "frame %0d: %0d bytes unassigned at the snapshot in cycle %0d, %0d sent",
                       f, meet_gcc_unassigned(epoch_start, snapshot), snapshot,
                       parsed.gcc_count));
      meet_expect_gcc(snapshot - 1, 1'b0, "256 bytes unassigned");
      meet_expect_gcc(snapshot, 1'b0, "256 bytes unassigned in the snapshot cycle");
      meet_expect_gcc(snapshot + 1, 1'b1, "after the snapshot");
      env.report.note($sformatf("frame %0d: snapshot in cycle %0d took 256 bytes", f, snapshot));
    end
    env.tx_finish();
  endtask

  // s_client words for channel 0 of 4x100G in every cycle, so that its FIFO is full when a
  // slot of channel 0 leaves: refused before and in that cycle, taken in the next
  task automatic test_tx_meet_fifo_exit();
    int epoch_start;
    int frame;
    int slots[3] = '{0, 100, 296};
    env.tx_start(CHAN_4X100);
    epoch_start = meet_epoch_start();
    env.client.dests = '{2'd0};
    env.client.valid_percent = 100;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.wait_frames(2);
    frame = meet_frame_now() + 1;
    wait_until_cycle(meet_start(frame + 1) + 10);
    foreach (slots[i]) begin
      int exit_cycle;
      exit_cycle = meet_exit(frame, slots[i]);
      env.report.check(meet_fifo_level(0, 4, epoch_start, exit_cycle - 1) == 2 &&
                       meet_fifo_level(0, 4, epoch_start, exit_cycle) == 2, $sformatf(
                       "channel 0 FIFO not full in cycles %0d and %0d", exit_cycle - 1,
                       exit_cycle));
      meet_expect_client(exit_cycle - 1, 0, 1'b0, "full FIFO");
      meet_expect_client(exit_cycle, 0, 1'b0, "full FIFO in the cycle a word leaves");
      meet_expect_client(exit_cycle + 1, 0, 1'b1, "one word after the exit");
      env.report.note($sformatf("frame %0d slot %0d leaves in cycle %0d", frame, slots[i],
                                exit_cycle));
    end
    env.tx_finish();
  endtask

  // Ratio and burst error insertion on the same line bits. The burst of word 17 starts on a
  // ratio bit and ends on one, starts one bit after one and ends one before the next, and
  // starts one bit before one. Three frames run on the line PRBS, which the test predicts bit
  // by bit, and three on the encoder, which the scoreboard predicts.
  task automatic test_tx_meet_err_overlap();
    int frame;
    int first_bit;
    int starts[3];
    int lengths[3];
    int done;
    line_cfg_t cfgs[6];
    env.tx_start(CHAN_1X400);
    env.client.valid_percent = 90;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.apb.write(REG_ERR_GAP, 32'(MEET_RATIO_GAP));

    // Ratio bits of the word, the same in every frame because a frame holds whole gaps
    first_bit = 500;
    while ((MEET_BURST_WORD * LINE_W + first_bit + 1) % MEET_RATIO_GAP != 0)
      first_bit++;
    starts = '{first_bit, first_bit + 1, first_bit - 1};
    lengths = '{2 * MEET_RATIO_GAP + 1, 2 * MEET_RATIO_GAP - 1, 2 * MEET_RATIO_GAP + 3};

    frame = meet_frame_now() + 1;
    for (int r = 0; r < 6; r++) begin
      logic [31:0] line;
      line = (32'h1 << LINE_ERR_RATIO) | (32'h1 << LINE_ERR_BURST);
      if (r < 3) line |= 32'h1 << LINE_PRBS_GEN;
      cfgs[r] = '{prbs_en: r < 3, loopback: 1'b0, ratio_en: 1'b1, gap: MEET_RATIO_GAP,
                  burst_en: 1'b1, burst_pos: starts[r%3], burst_len: lengths[r%3],
                  burst_word: MEET_BURST_WORD};
      meet_write(meet_start(frame + r - 1) + MEET_WRITE_PHASE, REG_ERR_BURST,
                 burst_value(starts[r%3], lengths[r%3], MEET_BURST_WORD), $sformatf(
                 "ERR_BURST bits %0d..%0d of word %0d for frame %0d", starts[r%3],
                 starts[r%3] + lengths[r%3] - 1, MEET_BURST_WORD, frame + r), done);
      if (r == 0 || r == 3)
        meet_write(meet_start(frame + r - 1) + MEET_WRITE_PHASE + 10, REG_LINE_CFG, line,
                   $sformatf("LINE_CFG 0x%02h for frame %0d", line, frame + r), done);
    end
    meet_write(meet_start(frame + 5) + MEET_WRITE_PHASE, REG_LINE_CFG, 32'h0, "LINE_CFG off",
               done);
    wait_until_cycle(meet_start(frame + 3) + 10);

    // Predict the PRBS frames with the line model from the frame that switched it on
    begin
      acf_line_model line;
      line = new();
      for (int r = 0; r < 3; r++) begin
        int wrong;
        int overlaps;
        line.start_frame(cfgs[r]);
        wrong = 0;
        for (int k = 0; k < FRAME_WORDS; k++) begin
          line_t expected;
          line_t got;
          expected = line.word('0, '0, k);
          got = env.log.tx_words[meet_start(frame+r)+k];
          wrong += $countones(expected ^ got);
          if (k == MEET_BURST_WORD && expected != got)
            env.report.note($sformatf("case frame %0d word %0d cycle %0d: %0d bits differ, first at bit %0d",
                                      frame + r, k, meet_start(frame + r) + k,
                                      $countones(expected ^ got),
                                      acf_tx_scoreboard::first_one(expected ^ got)));
        end
        overlaps = 0;
        for (int b = starts[r]; b < starts[r] + lengths[r]; b++)
          if ((MEET_BURST_WORD * LINE_W + b + 1) % MEET_RATIO_GAP == 0) overlaps++;
        env.report.check(overlaps > 0, $sformatf("frame %0d: no ratio bit in the burst",
                                                 frame + r));
        env.report.check(wrong == 0, $sformatf(
                         "case frame %0d: %0d line bits differ from the model, %0d ratio bits in the burst",
                         frame + r, wrong, overlaps));
        env.report.note($sformatf("frame %0d: burst bits %0d..%0d with %0d ratio bits, every bit as the model",
                                  frame + r, starts[r], starts[r] + lengths[r] - 1, overlaps));
      end
    end
    env.wait_frames(5);
    env.tx_finish();
  endtask

  // Run a transmit meeting test by name
  task automatic run_tx_meet_test(string name);
    case (name)
      "tx_meet_shadow_load": test_tx_meet_shadow_load();
      "tx_meet_shadow_srst": test_tx_meet_shadow_srst();
      "tx_meet_srst_accept": test_tx_meet_srst_accept();
      "tx_meet_switch_accept": test_tx_meet_switch_accept();
      "tx_meet_gcc_snapshot": test_tx_meet_gcc_snapshot();
      "tx_meet_fifo_exit": test_tx_meet_fifo_exit();
      "tx_meet_err_overlap": test_tx_meet_err_overlap();
      default: $fatal(1, "tb_top: unknown test %s", name);
    endcase
  endtask
