// Receive tests of the top-level testbench

  // Marker to status change, with room for the polling interval
  localparam int STATE_DELAY = 24;
  localparam int LOCK_FRAMES = 4;
  localparam int BITS_PER_FRAME = FRAME_WORDS * LINE_W;
  localparam int PRBS_SETTLE = 64;

  typedef struct {
    int cycle;
    logic [31:0] value;
    logic irq;
  } poll_t;

  acf_line_channel line;
  acf_channel channel;
  acf_tb_random line_random;

  int rx_srst_cycles;
  int m_client_in_srst;

  // Independent PRBS31 reference for the transmitted line
  acf_lfsr31 prbs_reference;
  int prbs_start;
  int prbs_flips;
  int prbs_flip_cycles[$];

  poll_t polls[$];

  // Check the transmitted PRBS and the port during RX_SRST
  task automatic watch_line();
    forever begin
      line_t sent;
      int cycle;
      @(negedge vif.clk);
      cycle = vif.cycle;
      sent  = vif.tx_line_data;

      // Count flips against the reference sequence
      if (prbs_start >= 0 && cycle >= prbs_start) begin
        line_t expected;
        int flips;
        expected = prbs_reference.next_word();
        flips = $countones(sent ^ expected);
        if (flips != 0) prbs_flip_cycles.push_back(cycle);
        prbs_flips += flips;
      end
      if (vif.rst_n === 1'b1 && env != null && env.ctrl[CTRL_RX_SRST]) begin
        rx_srst_cycles++;
        if (vif.m_client_tvalid !== 1'b0) m_client_in_srst++;
      end
    end
  endtask

  function automatic void set_error_ratio(real ratio);
    line.set_error_ratio(ratio);
  endfunction

  function automatic int first_marker_from(int cycle);
    foreach (line.marker_cycles[i]) if (line.marker_cycles[i] >= cycle) return line.marker_cycles[i];
    return -1;
  endfunction

  function automatic string state_name(logic [1:0] state);
    case (state)
      ALIGN_HUNT: return "hunt";
      ALIGN_PRESYNC: return "presync";
      ALIGN_SYNC: return "sync";
      default: return "loss";
    endcase
  endfunction

  task automatic rx_reset(bit on);
    env.ctrl[CTRL_RX_SRST] = on;
    env.apb.write(REG_CTRL, env.ctrl);
  endtask

  function automatic int last_access();
    return env.log.apb[$].cycle;
  endfunction

  // Poll STATUS until the aligner is in sync, or give up after a number of cycles
  task automatic wait_lock(int limit, output int lock_cycle);
    logic [31:0] status;
    int stop;
    stop = vif.cycle + limit;
    lock_cycle = -1;
    while (vif.cycle < stop) begin
      env.apb.read(REG_STATUS, status);
      if (status[1:0] == ALIGN_SYNC && status[STATUS_IN_FRAME]) begin
        lock_cycle = last_access();
        return;
      end
    end
  endtask

  // Record STATUS and irq for a number of cycles
  task automatic poll_status(int cycles);
    logic [31:0] status;
    int stop;
    stop = vif.cycle + cycles;
    while (vif.cycle < stop) begin
      env.apb.read(REG_STATUS, status);
      polls.push_back('{cycle: last_access(), value: status, irq: vif.irq});
    end
  endtask

  // Check a lock against the markers that followed a start cycle
  task automatic check_lock(string what, int start, int lock_cycle);
    int marker;
    marker = first_marker_from(start);
    env.report.check(lock_cycle >= 0, $sformatf(
                     "%s: no lock within %0d frames of cycle %0d", what, LOCK_FRAMES + 1, start));
    if (lock_cycle < 0) return;
    env.report.check(marker >= 0 && lock_cycle <= marker + LOCK_FRAMES * FRAME_WORDS, $sformatf(
                     "%s: lock seen at cycle %0d, first marker at %0d, expected within %0d cycles",
                     what,
                     lock_cycle,
                     marker,
                     LOCK_FRAMES * FRAME_WORDS
                     ));
    env.report.check(lock_cycle > marker + FRAME_WORDS, $sformatf(
                     "%s: sync at cycle %0d, before the second marker at %0d",
                     what,
                     lock_cycle,
                     marker + FRAME_WORDS
                     ));
    env.report.note($sformatf(
                    "%s: first marker at cycle %0d, sync seen at %0d (%0d cycles)",
                    what,
                    marker,
                    lock_cycle,
                    lock_cycle - marker
                    ));
  endtask

  // Bring up the transmitter and lock the receiver at an offset
  task automatic start_link(int offset, real ratio);
    int lock_cycle;
    channel.offset = offset;
    set_error_ratio(ratio);
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.tx_start(CHAN_1X400);
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    check_lock($sformatf("offset %0d", offset), env.log.t0_online, lock_cycle);
  endtask

  // Lock at offsets across the word, each after a receive soft reset
  task automatic test_rx_lock_offsets();
    int offsets[$];
    logic [31:0] status;
    real ratio;
    if (!$value$plusargs("RATIO=%f", ratio)) ratio = 1.0e-5;
    offsets = '{0, 1, 127, 640, 1152, 1279, 0};
    offsets[$] = 2 + line_random.below(LINE_W - 4);
    start_link(offsets[0], ratio);
    for (int i = 1; i < offsets.size(); i++) begin
      int release_cycle;
      int lock_cycle;
      rx_reset(1'b1);
      channel.offset = offsets[i];
      env.wait_cycles(line_random.below(FRAME_WORDS));
      env.apb.read(REG_STATUS, status);
      env.report.check(status[1:0] == ALIGN_HUNT && !status[STATUS_IN_FRAME], $sformatf(
                       "cycle %0d: STATUS 0x%08h during RX_SRST, expected hunt and out of frame",
                       last_access(),
                       status
                       ));
      rx_reset(1'b0);
      release_cycle = last_access();
      wait_lock(6 * FRAME_WORDS, lock_cycle);
      check_lock($sformatf("offset %0d", offsets[i]), release_cycle + 1, lock_cycle);
      env.apb.read(REG_STATUS, status);
      env.report.check(!status[STATUS_LOF], $sformatf(
                       "cycle %0d: STATUS.LOF set after a lock from RX_SRST", last_access()));
    end
    env.report.note($sformatf("%0d line errors added by the channel", channel.errors));
  endtask

  // Move the offset in sync and follow the aligner through loss of frame
  task automatic lose_and_relock(int n_loss, int new_offset);
    int change_cycle;
    int bad_marker;
    int lof_cycle;
    int relock_cycle;
    int last_in_frame;
    bit saw_loss;
    logic [31:0] value;

    // Clear the counter and the interrupt bits first
    env.apb.read(REG_LOF_EVENTS, value);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    env.wait_phase(150);
    channel.offset = new_offset;
    change_cycle   = vif.cycle;
    env.report.note(
        $sformatf(
        "offset moved to %0d at cycle %0d with N_LOSS %0d", new_offset, change_cycle, n_loss));
    polls.delete();
    poll_status((n_loss + 4) * FRAME_WORDS);

    // The n-th marker after the change is the last bad one
    bad_marker = first_marker_from(change_cycle) + (n_loss - 1) * FRAME_WORDS;
    lof_cycle = -1;
    relock_cycle = -1;
    last_in_frame = -1;
    saw_loss = 1'b0;
    foreach (polls[i]) begin
      logic [31:0] status;
      status = polls[i].value;
      if (lof_cycle < 0 && status[STATUS_IN_FRAME]) begin
        last_in_frame = polls[i].cycle;
        if (status[1:0] == ALIGN_LOSS) saw_loss = 1'b1;
        env.report.check(!status[STATUS_LOF], $sformatf(
                         "cycle %0d: STATUS.LOF set while in frame (0x%08h)", polls[i].cycle, status
                         ));
      end else if (lof_cycle < 0) begin
        lof_cycle = polls[i].cycle;
        env.report.check(status[STATUS_LOF] && status[1:0] inside {ALIGN_HUNT, ALIGN_PRESYNC},
                         $sformatf(
                         "cycle %0d: STATUS 0x%08h at loss of frame, expected LOF in hunt or presync",
                         lof_cycle,
                         status
                         ));
      end else if (relock_cycle < 0 && status[1:0] == ALIGN_SYNC) begin
        relock_cycle = polls[i].cycle;
        env.report.check(status[STATUS_IN_FRAME] && !status[STATUS_LOF], $sformatf(
                         "cycle %0d: STATUS 0x%08h at re-lock, expected IN_FRAME and no LOF",
                         relock_cycle,
                         status
                         ));
      end
    end
    env.report.check(n_loss == 1 || saw_loss, "aligner never reported loss before loss of frame");
    env.report.check(lof_cycle > bad_marker && lof_cycle <= bad_marker + STATE_DELAY, $sformatf(
                     "loss of frame seen at cycle %0d, expected after bad marker %0d at cycle %0d",
                     lof_cycle,
                     n_loss,
                     bad_marker
                     ));
    env.report.check(last_in_frame < bad_marker + STATE_DELAY, $sformatf(
                     "still in frame at cycle %0d, bad marker %0d at cycle %0d",
                     last_in_frame,
                     n_loss,
                     bad_marker
                     ));
    if (lof_cycle >= 0) check_lock("re-lock", lof_cycle, relock_cycle);

    // Count and interrupt status
    env.apb.read(REG_LOF_EVENTS, value);
    env.report.check(value == 1, $sformatf(
                     "cycle %0d: LOF_EVENTS %0d, expected 1", last_access(), value));
    env.apb.read(REG_LOF_EVENTS, value);
    env.report.check(value == 0, $sformatf(
                     "cycle %0d: LOF_EVENTS %0d after its read, expected 0", last_access(), value));
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check(
        value[IRQ_LOF], $sformatf(
        "cycle %0d: IRQ_STATUS 0x%08h without bit 5 after loss of frame", last_access(), value));
  endtask

  task automatic test_rx_lof_relock();
    logic [31:0] value;
    int first_irq;
    int lock_cycle;
    start_link(37, 0.0);

    // Default N_LOSS of four, interrupt masked
    lose_and_relock(4, 900);
    env.report.check(vif.irq === 1'b0, $sformatf("cycle %0d: irq high with IRQ_MASK zero", vif.cycle
                     ));
    env.apb.write(REG_IRQ_MASK, 32'h1 << IRQ_LOF);
    env.wait_cycles(2);
    env.report.check(vif.irq === 1'b1, $sformatf(
                     "cycle %0d: irq low with IRQ_STATUS bit 5 enabled", vif.cycle));
    env.apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_LOF);
    env.wait_cycles(2);
    env.report.check(vif.irq === 1'b0, $sformatf(
                     "cycle %0d: irq high after bit 5 was cleared", vif.cycle));
    env.apb.read(REG_STATUS, value);
    env.report.check(!value[STATUS_LOF], $sformatf(
                     "cycle %0d: STATUS.LOF still set after re-lock (0x%08h)", last_access(), value
                     ));

    // N_LOSS of one takes effect while out of frame, with the interrupt enabled
    rx_reset(1'b1);
    env.apb.write(REG_ALIGN_CFG, 32'h0001_0208);
    rx_reset(1'b0);
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    env.report.check(lock_cycle >= 0, "no lock with N_LOSS of one");
    lose_and_relock(1, 211);
    first_irq = -1;
    foreach (polls[i])
      if (polls[i].irq === 1'b1) begin
        first_irq = polls[i].cycle;
        break;
      end
    env.report.check(first_irq >= 0, "irq never rose with bit 5 enabled");

    // Zero is taken as one
    rx_reset(1'b1);
    env.apb.write(REG_ALIGN_CFG, 32'h0000_0208);
    env.apb.read(REG_ALIGN_CFG, value);
    env.report.check(value == 32'h0000_0208, $sformatf(
                     "ALIGN_CFG reads 0x%08h, written 0x00000208", value));
    rx_reset(1'b0);
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    env.report.check(lock_cycle >= 0, "no lock with N_LOSS written as zero");
    lose_and_relock(1, 1279);
  endtask

  // Hunt with a limit that no marker meets, then raise it while hunting
  task automatic hunt_then_raise(logic [31:0] strict_cfg, logic [31:0] loose_cfg, int flips);
    logic [31:0] status;
    int write_cycle;
    int lock_cycle;
    bit left_hunt;
    rx_reset(1'b1);
    env.apb.write(REG_ALIGN_CFG, strict_cfg);
    line.marker_flips = flips;
    rx_reset(1'b0);
    env.report.note($sformatf("ALIGN_CFG 0x%08h with %0d errors in every marker", strict_cfg, flips
                    ));
    polls.delete();
    poll_status(4 * FRAME_WORDS);
    left_hunt = 1'b0;
    foreach (polls[i]) if (polls[i].value[1:0] != ALIGN_HUNT) left_hunt = 1'b1;
    env.report.check(
        !left_hunt, $sformatf(
        "aligner left hunt with %0d marker errors under ALIGN_CFG 0x%08h", flips, strict_cfg));

    // Write the new limit in the middle of a frame
    env.wait_phase(100 + line_random.below(100));
    env.apb.write(REG_ALIGN_CFG, loose_cfg);
    write_cycle = last_access();
    env.report.note($sformatf(
                    "ALIGN_CFG 0x%08h written at cycle %0d while hunting", loose_cfg, write_cycle));
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    check_lock("limit raised in hunt", write_cycle + 1, lock_cycle);
    env.apb.read(REG_ALIGN_CFG, status);
    env.report.check(status == loose_cfg, $sformatf(
                     "ALIGN_CFG reads 0x%08h, written 0x%08h", status, loose_cfg));
  endtask

  task automatic test_rx_limit_hunt();
    start_link(300, 0.0);
    hunt_then_raise(32'h0004_0200, 32'h0004_0208, 2);
    hunt_then_raise(32'h0004_0203, 32'h0004_0204, 4);

    // A limit above eight counts as eight
    hunt_then_raise(32'h0004_0207, 32'h0004_020F, 8);
    line.marker_flips = 0;
  endtask

  // PRBS31 checker against inserted line errors
  task automatic test_rx_prbs();
    int gap;
    int frames;
    int start;
    int expected_flips;
    int prbs_frame_start;
    logic [31:0] value;
    if (!$value$plusargs("GAP=%d", gap)) gap = 1000;
    frames = 3;
    channel.offset = 333;

    // Checker on from reset, generator from frame 1
    env.tx_reset(1'b1);
    env.apb.write(REG_ERR_GAP, 32'(gap));
    env.apb.write(REG_LINE_CFG, 32'h1 << LINE_PRBS_CHK);
    env.tx_reset(1'b0);
    env.client.enabled = 1'b1;
    env.wait_phase(150);
    env.apb.write(REG_LINE_CFG, (32'h1 << LINE_PRBS_CHK) | (32'h1 << LINE_PRBS_GEN));
    prbs_frame_start = env.log.t0_online + FRAME_WORDS;
    prbs_reference = new();
    prbs_start = prbs_frame_start;
    env.report.note($sformatf("PRBS generator from cycle %0d", prbs_start));

    // Error-free run
    env.wait_cycles(prbs_frame_start + PRBS_SETTLE - vif.cycle);
    env.apb.read(REG_PRBS_ERR, value);
    env.report.note($sformatf("PRBS_ERR %0d over the switch to PRBS", value));
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    start = last_access();
    env.wait_frames(2, 150);
    env.apb.read(REG_PRBS_ERR, value);
    env.report.check(
        value == 0, $sformatf(
        "cycles %0d..%0d: PRBS_ERR %0d without line errors, expected 0", start, last_access(), value
        ));
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check(
        !value[IRQ_PRBS_ERR], $sformatf(
        "cycle %0d: IRQ_STATUS 0x%08h, PRBS bit set without errors", last_access(), value));
    env.report.check(prbs_flips == 0, $sformatf(
                     "tx_line_data differs from PRBS31 in %0d bits from cycle %0d, first at %0d",
                     prbs_flips,
                     prbs_start,
                     prbs_flip_cycles.size() > 0 ? prbs_flip_cycles[0] : -1
                     ));

    // Errors over whole frames
    env.apb.write(REG_LINE_CFG,
                  (32'h1 << LINE_PRBS_CHK) | (32'h1 << LINE_PRBS_GEN) | (32'h1 << LINE_ERR_RATIO));
    env.wait_frames(frames, 150);
    env.apb.write(REG_LINE_CFG, (32'h1 << LINE_PRBS_CHK) | (32'h1 << LINE_PRBS_GEN));
    env.wait_frames(1, 150);
    env.apb.read(REG_PRBS_ERR, value);
    expected_flips = int'((longint'(frames) * BITS_PER_FRAME) / longint'(gap < 100 ? 100 : gap));
    env.report.note($sformatf(
                    "G %0d over %0d frames: %0d flips expected, %0d seen on the line, PRBS_ERR %0d",
                    gap,
                    frames,
                    expected_flips,
                    prbs_flips,
                    value
                    ));
    env.report.check(prbs_flips == expected_flips, $sformatf(
                     "%0d flipped line bits, expected %0d for G %0d over %0d frames",
                     prbs_flips,
                     expected_flips,
                     gap,
                     frames
                     ));
    env.report.check(value == 32'(3 * expected_flips), $sformatf(
                     "cycle %0d: PRBS_ERR %0d, expected 3 x %0d = %0d",
                     last_access(),
                     value,
                     expected_flips,
                     3 * expected_flips
                     ));
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check(
        value[IRQ_PRBS_ERR], $sformatf(
        "cycle %0d: IRQ_STATUS 0x%08h, PRBS bit clear after errors", last_access(), value));
    env.apb.write(REG_IRQ_MASK, 32'h1 << IRQ_PRBS_ERR);
    env.wait_cycles(2);
    env.report.check(vif.irq === 1'b1, $sformatf(
                     "cycle %0d: irq low with the PRBS bit enabled", vif.cycle));

    // Clean again
    env.wait_frames(1, 150);
    env.apb.read(REG_PRBS_ERR, value);
    env.report.check(value == 0, $sformatf(
                     "cycle %0d: PRBS_ERR %0d after error insertion stopped", last_access(), value
                     ));
  endtask

  // Count cycles of a frame where tx_line_data is not rx_line_data two cycles earlier
  function automatic int loop_mismatches(int first, int last, output int first_bad);
    int count;
    count = 0;
    first_bad = -1;
    for (int c = first; c <= last; c++) begin
      if (!line.tx_seen.exists(c) || !line.rx_sent.exists(c - 2) || line.tx_seen[c] !== line.rx_sent[c-2]) begin
        if (first_bad < 0) first_bad = c;
        count++;
      end
    end
    return count;
  endfunction

  // First transmit frame start after the current cycle
  function automatic int next_boundary();
    return env.log.t0_online + FRAME_WORDS * ((vif.cycle - env.log.t0_online) / FRAME_WORDS + 1);
  endfunction

  task automatic test_rx_line_loopback();
    int boundary;
    int off_boundary;
    int first_bad;
    int bad;
    line.random_source = 1'b1;
    line.keep_words = 1'b1;
    env.client.enabled = 1'b1;
    env.tx_start(CHAN_1X400);

    // Loopback from the next frame on
    env.wait_phase(150);
    env.apb.write(REG_LINE_CFG, 32'h1 << LINE_LOOPBACK);
    boundary = next_boundary();
    env.wait_frames(3, 150);
    bad = loop_mismatches(boundary, vif.cycle - 1, first_bad);
    env.report.check(
        bad == 0, $sformatf(
        "loopback from cycle %0d: %0d cycles differ, first at %0d", boundary, bad, first_bad));
    env.report.check(line.tx_seen[boundary-1] !== line.rx_sent[boundary-3], $sformatf(
                     "cycle %0d: loopback already on before word 0 at %0d", boundary - 1, boundary
                     ));
    env.report.note($sformatf("loopback checked from cycle %0d to %0d", boundary, vif.cycle - 1));

    // Frames again from the next boundary
    env.apb.write(REG_LINE_CFG, 32'h0);
    off_boundary = next_boundary();
    env.wait_frames(1, 150);
    bad = loop_mismatches(boundary, off_boundary - 1, first_bad);
    env.report.check(bad == 0, $sformatf(
                     "loopback up to cycle %0d: %0d cycles differ, first at %0d",
                     off_boundary - 1,
                     bad,
                     first_bad
                     ));
    env.report.check(
        line.tx_seen[off_boundary][OH_MARKER_W-1:0] == MARKER, $sformatf(
        "cycle %0d: no marker on tx_line_data after loopback was switched off", off_boundary));

    // Loopback keeps running through a transmit soft reset
    env.apb.write(REG_LINE_CFG, 32'h1 << LINE_LOOPBACK);
    boundary = next_boundary();
    env.wait_frames(1, 150);
    env.tx_reset(1'b1);
    env.wait_cycles(2 * FRAME_WORDS);
    env.tx_reset(1'b0);
    env.wait_cycles(FRAME_WORDS);
    bad = loop_mismatches(boundary, vif.cycle - 1, first_bad);
    env.report.check(bad == 0, $sformatf(
                     "loopback through TX_SRST from cycle %0d: %0d cycles differ, first at %0d",
                     boundary,
                     bad,
                     first_bad
                     ));
    env.report.note(
        $sformatf("loopback through TX_SRST checked from cycle %0d to %0d", boundary, vif.cycle - 1
        ));
  endtask

  task automatic test_rx_srst();
    logic [31:0] value;
    int write_cycle;
    int read_cycle;
    int lock_cycle;
    read_header();
    start_link(513, 1.0e-5);

    // Receive soft reset in mid-frame
    env.wait_phase(77);
    rx_reset(1'b1);
    env.wait_cycles(4);
    env.apb.read(REG_STATUS, value);
    env.report.check(value[1:0] == ALIGN_HUNT && !value[STATUS_IN_FRAME] && !value[STATUS_LOF],
                     $sformatf(
                     "cycle %0d: STATUS 0x%08h during RX_SRST, expected hunt, out of frame, no LOF",
                     last_access(),
                     value
                     ));
    polls.delete();
    poll_status(2 * FRAME_WORDS);
    foreach (polls[i])
      env.report.check(
          polls[i].value[1:0] == ALIGN_HUNT, $sformatf(
          "cycle %0d: aligner in %s during RX_SRST", polls[i].cycle, state_name(polls[i].value[1:0])
          ));
    env.report.check(m_client_in_srst == 0, $sformatf(
                     "m_client_tvalid high in %0d cycles of RX_SRST", m_client_in_srst));

    // Release and read STATUS in the next access
    env.ctrl[CTRL_RX_SRST] = 1'b0;
    ctrl_write_read(env.ctrl, -1, REG_STATUS, write_cycle, value, read_cycle);
    env.report.check(
        read_cycle == write_cycle + 2, $sformatf(
        "read after the release completed in cycle %0d, write in %0d", read_cycle, write_cycle));
    env.report.check(
        value[1:0] inside {ALIGN_HUNT, ALIGN_PRESYNC} && !value[STATUS_IN_FRAME], $sformatf(
        "cycle %0d: STATUS 0x%08h right after RX_SRST, expected out of frame", read_cycle, value));
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    check_lock("after RX_SRST", write_cycle + 1, lock_cycle);

    // Block reset in mid-traffic, then an access in the first cycle out of reset
    env.apb.write(REG_ALIGN_CFG, 32'h0002_0305);
    env.wait_phase(201);
    env.report.note("rst_n in mid-traffic");
    env.clock_reset.reset(3);
    // Start the read so that it completes in the first cycle out of reset
    repeat (RESET_RELEASE_CYCLES - 2) @(posedge vif.clk);
    env.apb.read(REG_ID, value);
    env.report.check(last_access() == env.log.reset_release, $sformatf(
                     "first access after rst_n completed in cycle %0d, block out of reset from %0d",
                     last_access(),
                     env.log.reset_release
                     ));
    env.report.check(value == ID_VALUE, $sformatf(
                     "cycle %0d: ID 0x%08h after rst_n", last_access(), value));
    env.apb.read(REG_STATUS, value);
    env.report.check(value[1:0] == ALIGN_HUNT && value[5:2] == 4'h0, $sformatf(
                     "cycle %0d: STATUS 0x%08h after rst_n", last_access(), value));
    env.apb.read(REG_ALIGN_CFG, value);
    env.report.check(value == ALIGN_CFG_RESET, $sformatf(
                     "cycle %0d: ALIGN_CFG 0x%08h after rst_n", last_access(), value));
    env.apb.read(REG_LOF_EVENTS, value);
    env.report.check(value == 0, $sformatf(
                     "cycle %0d: LOF_EVENTS %0d after rst_n", last_access(), value));
    wait_lock(6 * FRAME_WORDS, lock_cycle);
    check_lock("after rst_n", env.log.reset_release, lock_cycle);
    env.report.check(env.log.reset_port_errors == 0, "handshake signal high during rst_n");
  endtask

  // Channels that carry words under a channelization
  function automatic void set_dests(int chan);
    env.client.dests.delete();
    for (int c = 0; c < chan_number(2'(chan)); c++) env.client.dests.push_back(CHAN_W'(c));
  endfunction

  // Apply the traffic and channel settings of a scenario step
  task automatic apply_scenario(acf_tb_scenario step);
    env.report.note(step.describe());
    env.client.random = new(int'(step.client_seed));
    env.client.valid_percent = step.valid_percent;
    env.gcc.random = new(int'(step.gcc_seed));
    env.gcc.valid_percent = step.gcc_valid_percent;
    env.gcc_sink.random = new(int'(step.sink_seed));
    env.gcc_sink.ready_percent = step.gcc_ready_percent;
    set_error_ratio(ratio_of(step.ratio_code));

    // Expect drops from a step that overflows the receive GCC FIFO on, because the steps
    // after it still receive its bytes
    if (step.gcc_overflowed) begin
      rx_env.scoreboard.gcc_lossy = 1'b1;
      rx_env.gcc_drops_allowed = 1'b1;
    end
  endtask

  // Frames output by the model so far
  function automatic int frames_out();
    return rx_env.predictor.frame_ends.size();
  endfunction

  // Wait until the model has output a number of further frames, with a limit in cycles
  task automatic wait_output_frames(int count, int limit);
    int target;
    int stop;
    target = frames_out() + count;
    stop = vif.cycle + limit;
    while (frames_out() < target && vif.cycle < stop) @(posedge vif.clk);
    if (frames_out() < target)
      env.report.check(1'b0, $sformatf(
                       "cycle %0d: the model output %0d frames, %0d expected", vif.cycle,
                       frames_out(), target));
  endtask

  // Wait for a position in the frame now leaving the window
  task automatic wait_output_phase(int phase);
    int stop;
    stop = vif.cycle + 4 * FRAME_WORDS;
    while (vif.cycle < stop) begin
      @(negedge vif.clk);
      if (rx_env.predictor.frame_starts.size() != 0 &&
          vif.cycle - rx_env.predictor.frame_starts[$] == phase)
        return;
    end
    env.report.check(1'b0, $sformatf("cycle %0d: no output frame to wait in", vif.cycle));
  endtask

  // Lock the receiver on the transmitter with the first scenario step
  task automatic start_e2e(acf_tb_scenario step, int w);
    // Silence the transmitter first, so the receiver never finds a marker of the
    // stream from before the restart of the transmit path
    env.tx_reset(1'b1);
    rx_reset(1'b1);
    env.apb.write(REG_RX_CFG, 32'(w));
    env.apb.write(REG_ALIGN_CFG, ALIGN_CFG_RESET);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    line.channel.offset = step.offset;
    apply_scenario(step);
    set_dests(step.chan);
    rx_env.predicting = 1'b1;
    rx_reset(1'b0);
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.tx_start(2'(step.chan));
    rx_env.read_counters();
    rx_env.scoreboard.latency_w = w;
  endtask

  // Place the row bursts of a step in transmit frames still to come
  function automatic void place_bursts(acf_tb_scenario step);
    int next_frame;
    next_frame = line.frame_counter < 0 ? 0 : line.frame_counter;
    for (int b = 0; b < step.burst_blocks; b++)
    line.add_row_burst(next_frame + 2 + 2 * b, step.burst_row, step.burst_column, step.burst_length
                       );
  endfunction

  // Stop the traffic, let the output run out and compare everything
  task automatic finish_e2e(bit clean, int tail_frames);
    int drops;
    set_error_ratio(0.0);
    wait_output_frames(tail_frames, (tail_frames + 8) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    env.gcc_sink.ready_percent = 100;
    stop_traffic(drops);
    rx_env.check_counters();
    rx_env.check_end_to_end(clean, drops);
    if (rx_env.scoreboard.gcc_lossy) rx_env.check_gcc_lossy();
    else rx_env.check_gcc_end_to_end();
    report_latency();
    env.report.note($sformatf("%0d line errors, %0d burst bits, scenario coverage %.1f%%",
                              line.channel.errors, line.burst_bits,
                              rx_env.scenario.scenario_cg.get_inst_coverage()));
    env.scoreboard.check_feedback_only(vif.cycle - 1);
  endtask

  // Stop the client and GCC sources, count the transmit drops and let the output run out
  task automatic stop_traffic(output int drops);
    env.client.enabled = 1'b0;
    env.gcc.enabled = 1'b0;
    read_tx_drops(drops);
    env.wait_cycles(2 * FRAME_WORDS);
    rx_env.check_ports();
  endtask

  function automatic void report_latency();
    acf_tb_rx_pkg::acf_rx_scoreboard board;
    board = rx_env.scoreboard;
    env.report.note($sformatf(
                    "receive latency at the ports %0d..%0d cycles, limit W x 320 + 64 = %0d",
                    board.latency_low, board.latency_high, 320 * board.latency_w + PORT_LAT_LIMIT));
    env.report.check(board.latency_untimed == 0, $sformatf(
                     "%0d delivered words from a block whose start on rx_line_data the model did not note",
                     board.latency_untimed));
    env.report.check(board.latency_high <= 320 * board.latency_w + PORT_LAT_LIMIT, $sformatf(
                     "receive latency %0d in cycle %0d above W x 320 + 64 = %0d",
                     board.latency_high, board.latency_high_cycle,
                     320 * board.latency_w + PORT_LAT_LIMIT));
    if (board.check_latency)
      env.report.check(board.latency_wrong == 0, $sformatf(
                       "%0d client words off the steady latency 320 W + %0d + span - spill",
                       board.latency_wrong, PORT_LAT_BASE));
  endfunction

  // Clean line through the three channelizations
  task automatic test_rx_clean(int w);
    int window;
    int order[3];
    window = w;
    order[0] = w % 3;
    order[1] = (w + 1) % 3;
    order[2] = (w + 2) % 3;
    watchdog_cycles = (3 * 6 + w + 12) * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          chan == order[0];
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
          frames inside {[4 : 5]};
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, w);
    rx_env.scoreboard.check_latency = 1'b1;
    for (int i = 0; i < 3; i++) begin
      if (i > 0) begin
        if (rx_env.scenario.randomize() with {
              w == window;
              chan == order[i];
              ratio_code == 0;
              burst_length == 0;
              gcc_overflow == 0;
              frames inside {[4 : 5]};
            } == 0)
          env.abort("scenario constraints failed");
        apply_scenario(rx_env.scenario);
        set_dests(rx_env.scenario.chan);
        env.apb.write(REG_TX_CFG, 32'(rx_env.scenario.chan));
      end
      env.wait_frames(rx_env.scenario.frames);
      if (i == 0) wait_output_frames(1, (w + 6) * FRAME_WORDS);
      wait_output_phase(150);
      rx_env.read_counters();
    end
    finish_e2e(1'b1, 2);
    env.report.check(rx_env.predictor.uncorr_frames == 0 && rx_env.predictor.corrected_bits == 0,
                     "the model corrected bits on a clean line");
  endtask

  // Random errors at one ratio
  task automatic test_rx_ratio(int code, int w);
    int window;
    int mode;
    window = w;
    watchdog_cycles = (12 + w + 12) * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code == code;
          burst_length == 0;
          gcc_overflow == 0;
          frames inside {[5 : 6]};
        } == 0)
      env.abort("scenario constraints failed");
    mode = rx_env.scenario.chan;
    start_e2e(rx_env.scenario, w);
    rx_env.scoreboard.check_latency = 1'b1;
    env.wait_frames(2);
    wait_output_frames(1, (w + 6) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code == code;
          burst_length == 0;
          gcc_overflow == 0;
          chan == mode;
        } == 0)
      env.abort("scenario constraints failed");
    apply_scenario(rx_env.scenario);
    wait_output_frames(rx_env.scenario.frames, (rx_env.scenario.frames + 2) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_e2e(1'b0, 1);
  endtask

  // Row bursts in every other block
  task automatic test_rx_burst(int length, int w);
    int window;
    window = w;
    watchdog_cycles = (14 + w + 12) * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          burst_length == length;
          burst_blocks == 3;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, w);
    rx_env.scoreboard.check_latency = 1'b1;
    place_bursts(rx_env.scenario);
    wait_output_frames(2, (w + 8) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    wait_output_frames(6, 8 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_e2e(1'b1, 1);
    env.report.check(line.burst_bits == 3 * length, $sformatf(
                     "%0d burst bits sent, expected %0d", line.burst_bits, 3 * length));
    env.report.check(rx_env.predictor.uncorr_frames == 0 && rx_env.predictor.deferred.size() == 0,
                     "the model left a burst uncorrected or deferred a lane");
  endtask

  // Row bursts of 16, 96 and 640 bits in every other block at one W
  task automatic test_rx_bursts(int w);
    int window;
    int mode;
    int lengths[3];
    window = w;
    lengths = '{16, 96, 640};
    watchdog_cycles = (16 + w + 12) * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          burst_length == lengths[0];
          burst_blocks == 1;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    mode = rx_env.scenario.chan;
    start_e2e(rx_env.scenario, w);
    rx_env.scoreboard.check_latency = 1'b1;
    place_bursts(rx_env.scenario);

    // Place the longer bursts two frames apart, so that no two share adjacent blocks
    for (int i = 1; i < 3; i++) begin
      env.wait_frames(2);
      if (rx_env.scenario.randomize() with {
            w == window;
            chan == mode;
            burst_length == lengths[i];
            burst_blocks == 1;
            gcc_overflow == 0;
          } == 0)
        env.abort("scenario constraints failed");
      apply_scenario(rx_env.scenario);
      place_bursts(rx_env.scenario);
    end
    wait_output_frames(2, (w + 8) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    wait_output_frames(4, 8 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_e2e(1'b1, 1);
    env.report.check(line.burst_bits == lengths[0] + lengths[1] + lengths[2], $sformatf(
                     "%0d burst bits sent, expected %0d", line.burst_bits,
                     lengths[0] + lengths[1] + lengths[2]));
    env.report.check(rx_env.predictor.uncorr_frames == 0 && rx_env.predictor.deferred.size() == 0,
                     "the model left a burst uncorrected or deferred a lane");
  endtask

  // Lock, loss of frame and re-lock, and a receive reset, at an error ratio
  task automatic test_rx_relock(int code);
    int w;
    int window;
    w = 3;
    window = w;
    watchdog_cycles = 60 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code == code;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, w);
    rx_env.scoreboard.check_latency = 1'b1;
    wait_output_frames(3, (w + 8) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();

    // Move the offset so that the aligner loses the frame
    env.wait_phase(150);
    line.channel.offset = (line.channel.offset + 1 + line_random.below(LINE_W - 1)) % LINE_W;
    env.report.note($sformatf("offset moved to %0d in cycle %0d", line.channel.offset, vif.cycle));
    env.wait_frames(6);
    wait_output_frames(3, (w + 8) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();

    // Receive soft reset in the middle of an output frame
    wait_output_phase(100 + line_random.below(100));
    rx_reset(1'b1);
    env.wait_cycles(50 + line_random.below(FRAME_WORDS));
    rx_reset(1'b0);
    env.report.note($sformatf("RX_SRST released in cycle %0d", vif.cycle));
    env.wait_frames(2);
    wait_output_frames(3, (w + 8) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_e2e(1'b0, 1);
    check_first_frames();
    note_frames_started();
  endtask

  // Model cycles from the negedge that starts a CTRL write to the core flush it causes
  localparam int SRST_LEAD = 3;

  // Wait for a full-window epoch of the model core, so that a CTRL write started
  // now flushes the core in the given epoch phase
  task automatic wait_core_phase(int w, int phase);
    acf_core_model core;
    int stop;
    core = rx_env.predictor.model.core;
    stop = vif.cycle + (w + 12) * FRAME_WORDS;
    forever begin
      longint elapsed;
      @(negedge vif.clk);
      if (vif.cycle > stop) env.abort($sformatf("no full-window epoch at W = %0d to flush in", w));
      if (!core.running || core.epoch < w + 2 || core.w_now != w) continue;
      elapsed = core.now - core.epoch_start;
      if ((elapsed + SRST_LEAD) % acf_core_pkg::EPOCH_CYCLES == phase) return;
    end
  endtask

  // Describe a flush by its slot and slot cycle
  function automatic string flush_place(core_flush_t flush);
    int slot;
    slot = flush.phase / SLOT_CYCLES;
    if (slot >= int'(acf_core_pkg::slots_in_epoch(flush.w)))
      return $sformatf("epoch %0d phase %0d, after the last slot", flush.epoch, flush.phase);
    return $sformatf("epoch %0d phase %0d, slot %0d cycle %0d", flush.epoch, flush.phase, slot,
                     flush.phase - SLOT_CYCLES * slot);
  endfunction

  // Receive soft resets in chosen phases of full-window epochs, then a loss of frame,
  // each followed by a re-lock and output checked against the model
  task automatic test_rx_flush(int w);
    int window;
    int phases[$];
    int first_flush;
    core_flush_t flush;
    window = w;
    if (w == W_MIN) phases = '{52, 153, 318};
    else phases = '{0, 260};
    watchdog_cycles = (20 + (w + 6) * (phases.size() + 2)) * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code == 2;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, w);
    wait_output_frames(1, (w + 8) * FRAME_WORDS);

    // Soft resets, each released after a random hold
    foreach (phases[i]) begin
      first_flush = rx_env.predictor.core_flushes.size();
      wait_core_phase(w, phases[i]);
      rx_reset(1'b1);
      env.wait_cycles(4 + line_random.below(FRAME_WORDS));
      rx_reset(1'b0);
      env.report.check(rx_env.predictor.core_flushes.size() == first_flush + 1, $sformatf(
                       "RX_SRST for phase %0d: %0d core flushes in the model, expected 1",
                       phases[i], rx_env.predictor.core_flushes.size() - first_flush));
      if (rx_env.predictor.core_flushes.size() > first_flush) begin
        flush = rx_env.predictor.core_flushes[first_flush];
        env.report.note($sformatf("RX_SRST flushed the core in cycle %0d, %s", flush.cycle,
                                  flush_place(flush)));
        env.report.check(flush.srst && flush.phase == phases[i] && flush.w == w &&
                         flush.epoch >= w + 2, $sformatf(
                         "RX_SRST flush in %s at w %0d, planned phase %0d at w %0d",
                         flush_place(flush), flush.w, phases[i], w));
      end
      wait_output_frames(1, (w + 10) * FRAME_WORDS);
    end

    // Loss of frame by a moved offset, once the window is full again
    first_flush = rx_env.predictor.core_flushes.size();
    wait_core_phase(w, 0);
    line.channel.offset = (line.channel.offset + 1 + line_random.below(LINE_W - 1)) % LINE_W;
    env.report.note($sformatf("offset moved to %0d in cycle %0d", line.channel.offset, vif.cycle));
    for (int c = 0; c < 8 * FRAME_WORDS && rx_env.predictor.core_flushes.size() == first_flush; c++)
      @(posedge vif.clk);
    wait_output_frames(1, (w + 10) * FRAME_WORDS);
    env.report.check(rx_env.predictor.core_flushes.size() == first_flush + 1, $sformatf(
                     "loss of frame: %0d core flushes in the model, expected 1",
                     rx_env.predictor.core_flushes.size() - first_flush));
    if (rx_env.predictor.core_flushes.size() > first_flush) begin
      flush = rx_env.predictor.core_flushes[first_flush];
      env.report.note($sformatf("loss of frame flushed the core in cycle %0d, %s", flush.cycle,
                                flush_place(flush)));
      env.report.check(!flush.srst && flush.w == w && flush.epoch >= w + 2, $sformatf(
                       "loss-of-frame flush in %s at w %0d, expected a full window of %0d",
                       flush_place(flush), flush.w, w));
    end
    wait_output_phase(150);
    rx_env.read_counters();
    finish_e2e(1'b0, 1);
    check_first_frames();
  endtask

  // RX_FRAMES reads beside the frames whose output started, cut frames included
  function automatic void note_frames_started();
    string values;
    values = "";
    for (int i = 1; i < rx_env.counter_reads[REG_RX_FRAMES].size(); i++) begin
      int started;
      started = 0;
      foreach (rx_env.predictor.frame_starts[f])
      if (rx_env.predictor.frame_starts[f] > rx_env.counter_cycles[REG_RX_FRAMES][i-1] &&
          rx_env.predictor.frame_starts[f] <= rx_env.counter_cycles[REG_RX_FRAMES][i])
        started++;
      values = {values, $sformatf(" %0d/%0d", started, rx_env.counter_reads[REG_RX_FRAMES][i])};
    end
    env.report.note($sformatf("RX_FRAMES against frames started at the window output (started/read):%s",
                              values));
  endfunction

  // The first frame delivered after each lock is the block after the primer
  function automatic void check_first_frames();
    longint syncs[$];
    int locks;
    syncs = rx_env.predictor.aligner.sync_cycles;
    locks = 0;
    foreach (syncs[i]) begin
      int primer;
      int first;
      primer = -1;
      foreach (line.frame_start[counter]) if (line.frame_start[counter] == syncs[i]) primer = counter;
      first = -1;
      if (i < rx_env.scoreboard.first_frames.size()) first = rx_env.scoreboard.first_frames[i];
      env.report.check(primer >= 0 && first == primer + 1, $sformatf(
                       "lock %0d: sync on frame %0d, first frame on m_client %0d", i + 1, primer,
                       first));
      env.report.note($sformatf("lock %0d: sync on frame %0d in cycle %0d, first delivered frame %0d",
                                i + 1, primer, syncs[i], first));
      locks++;
    end
    env.report.check(locks >= 3, $sformatf("%0d locks, expected 3", locks));
  endfunction

  // Client word of a slot of a transmit frame, taken from tx_line_data
  function automatic client_t sent_slot(int counter, int slot);
    client_t word;
    int start;
    start = line.frame_start[counter];
    for (int n = 0; n < CLIENT_W; n++) begin
      int info_bit;
      int k;
      line_t sent;
      info_bit = OH_BITS + CLIENT_W * slot + n;
      k = info_bit / INFO_W;
      sent = line.tx_seen[start+k];
      word[n] = sent[line_bit_of(info_bit % INFO_W)] ^ env.model.scramble_mask[k][info_bit % INFO_W];
    end
    return word;
  endfunction

  // DR-4: after every lock the first frame on m_client is the block after the primer
  function automatic void check_primer_skipped(int w);
    longint syncs[$];
    syncs = rx_env.predictor.aligner.sync_cycles;
    foreach (syncs[i]) begin
      int primer;
      int first;
      int beat;
      int wrong;
      int rx_cycle;
      int latency;
      primer = -1;
      foreach (line.frame_start[counter]) if (line.frame_start[counter] == syncs[i]) primer = counter;
      env.report.check(primer >= 0 && line.frame_start.exists(primer + 1), $sformatf(
                       "lock %0d: no transmit frame starts at the sync marker in cycle %0d", i + 1,
                       syncs[i]));
      if (primer < 0 || !line.frame_start.exists(primer + 1)) continue;
      first = primer + 1;

      // Find the first word on m_client after the sync marker
      beat = -1;
      foreach (rx_env.scoreboard.out_beats[b])
        if (rx_env.scoreboard.out_beats[b].cycle > syncs[i]) begin
          beat = b;
          break;
        end
      env.report.check(beat >= 0 && beat + int'(SLOTS_PER_FRAME) <= rx_env.scoreboard.out_beats.size(),
                       $sformatf("lock %0d: fewer than %0d words on m_client after the sync marker",
                                 i + 1, SLOTS_PER_FRAME));
      if (beat < 0 || beat + int'(SLOTS_PER_FRAME) > rx_env.scoreboard.out_beats.size()) continue;

      // Compare the whole first frame with the slots of the frame after the primer
      wrong = 0;
      for (int j = 0; j < SLOTS_PER_FRAME; j++)
      if (rx_env.scoreboard.out_beats[beat+j].data != sent_slot(first, j)) wrong++;
      env.report.check(rx_env.scoreboard.out_beats[beat].data != sent_slot(primer, 0), $sformatf(
                       "lock %0d: slot 0 of primer frame %0d delivered", i + 1, primer));
      env.report.check(wrong == 0, $sformatf(
                       "lock %0d: %0d of the first %0d words on m_client differ from the slots of frame %0d",
                       i + 1, wrong, SLOTS_PER_FRAME, first));

      // The first word is on time
      rx_cycle = line.frame_start[first] + OH_BITS / INFO_W +
          (line.frame_offset[first] + line_bit_of(OH_BITS % INFO_W)) / LINE_W;
      latency = rx_env.scoreboard.out_beats[beat].cycle - rx_cycle;
      env.report.check(latency <= 320 * w + PORT_LAT_LIMIT, $sformatf(
                       "lock %0d: first word of frame %0d after %0d cycles, limit %0d", i + 1, first,
                       latency, 320 * w + PORT_LAT_LIMIT));
      env.report.note($sformatf(
                      "lock %0d: sync on frame %0d in cycle %0d, m_client starts with frame %0d in cycle %0d, latency %0d",
                      i + 1, primer, syncs[i], first, rx_env.scoreboard.out_beats[beat].cycle,
                      latency));
    end
    env.report.check(syncs.size() >= 3, $sformatf("%0d locks, expected 3", syncs.size()));
  endfunction

  // First frame after a lock from reset, after RX_SRST and after loss of frame
  task automatic test_rx_first_frame();
    int w;
    int window;
    int drops;
    w = 3;
    window = w;
    watchdog_cycles = 60 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          chan == CHAN_1X400;
          ratio_code == 1;
          burst_length == 0;
          gcc_overflow == 0;
          valid_percent == 100;
        } == 0)
      env.abort("scenario constraints failed");
    line.keep_words = 1'b1;
    start_e2e(rx_env.scenario, w);
    rx_env.scoreboard.check_latency = 1'b1;
    wait_output_frames(2, (w + 8) * FRAME_WORDS);

    // Re-lock after a receive soft reset
    wait_output_phase(100 + line_random.below(100));
    rx_reset(1'b1);
    env.wait_cycles(50 + line_random.below(FRAME_WORDS));
    rx_reset(1'b0);
    env.report.note($sformatf("RX_SRST released in cycle %0d", vif.cycle));
    wait_output_frames(2, (w + 8) * FRAME_WORDS);

    // Re-lock after loss of frame
    env.wait_phase(150);
    line.channel.offset = (line.channel.offset + 1 + line_random.below(LINE_W - 1)) % LINE_W;
    env.report.note($sformatf("offset moved to %0d in cycle %0d", line.channel.offset, vif.cycle));
    env.wait_frames(6);
    wait_output_frames(2, (w + 8) * FRAME_WORDS);

    // Compare the ports, not the counters
    set_error_ratio(0.0);
    wait_output_frames(1, 3 * FRAME_WORDS);
    stop_traffic(drops);
    rx_env.check_end_to_end(1'b0, drops);
    rx_env.check_gcc_end_to_end();
    check_primer_skipped(w);
    env.report.note($sformatf("%0d words predicted during RX_SRST, none expected on m_client",
                              rx_env.scoreboard.held_words));
  endtask

  // GCC end to end with backpressure, then with overflow
  task automatic test_rx_gcc();
    int w;
    int window;
    int mode;
    w = 2;
    window = w;
    watchdog_cycles = 50 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code == 1;
          burst_length == 0;
          gcc_overflow == 0;
          gcc_valid_percent >= 70;
          gcc_ready_percent <= 95;
        } == 0)
      env.abort("scenario constraints failed");
    mode = rx_env.scenario.chan;
    start_e2e(rx_env.scenario, w);
    rx_env.scoreboard.check_latency = 1'b1;
    wait_output_frames(6, (w + 10) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code == 1;
          burst_length == 0;
          gcc_overflow == 1;
          chan == mode;
        } == 0)
      env.abort("scenario constraints failed");
    apply_scenario(rx_env.scenario);
    rx_env.scoreboard.gcc_lossy = 1'b1;
    rx_env.gcc_drops_allowed = 1'b1;
    wait_output_frames(8, 10 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();

    // Stop the GCC source and drain, so that the last GCC_DROP read counts every drop
    env.gcc.enabled = 1'b0;
    env.gcc_sink.ready_percent = 100;
    env.report.note($sformatf("GCC source stopped and m_gcc drained from cycle %0d", vif.cycle));
    wait_output_frames(w + 6, (w + 10) * FRAME_WORDS);
    finish_e2e(1'b0, 1);
  endtask

  // W from 6 to 2 in mid-stream
  task automatic test_rx_w_change();
    int frames;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 80;
    watchdog_cycles = (frames + 24) * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == 6;
          ratio_code inside {[0 : 1]};
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, 6);
    wait_output_frames(3, 14 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    env.apb.write(REG_RX_CFG, 32'd2);
    env.report.note($sformatf("W changed to 2 in cycle %0d", vif.cycle));
    for (int f = 0; f < frames; f += 20) begin
      wait_output_frames(20, 24 * FRAME_WORDS);
      wait_output_phase(150);
      rx_env.read_counters();
      env.report.note($sformatf("%0d frames after the change, latency so far %0d..%0d",
                                f + 20, rx_env.scoreboard.latency_low,
                                rx_env.scoreboard.latency_high));
    end
    finish_e2e(1'b1, 2);
    env.report.check(rx_env.predictor.model.core.catchup_frames == 72, $sformatf(
                     "the model caught up in %0d frames, expected 72",
                     rx_env.predictor.model.core.catchup_frames));
  endtask

  // Parse a test name of the form rx_ratio_<r>_w<W>, rx_burst_<L>_w<W> or rx_bursts_w<W>
  function automatic int name_w(string name);
    return name.getc(name.len() - 1) - "0";
  endfunction

  function automatic int name_ratio(string name);
    if (name.substr(9, 12) == "1e-4") return 1;
    if (name.substr(9, 12) == "1e-3") return 2;
    if (name.substr(9, 12) == "2e-3") return 3;
    return -1;
  endfunction

  function automatic int name_burst(string name);
    string field;
    int value;
    field = name.substr(9, name.len() - 4);
    value = field.atoi();
    return value;
  endfunction

  // Take the line handles and clear the port counts
  function automatic void init_rx_tests();
    prbs_start = -1;
    prbs_flips = 0;
    rx_srst_cycles = 0;
    m_client_in_srst = 0;
    line = rx_env.line;
    channel = line.channel;
    line_random = line.random;
  endfunction

  // Run a receive test by name
  task automatic run_rx_test(string name);
    if (name.len() > 9 && name.substr(0, 8) == "rx_clean_") begin
      test_rx_clean(name_w(name));
    end else if (name.len() > 9 && name.substr(0, 8) == "rx_ratio_") begin
      if (name_ratio(name) < 0) $fatal(1, "tb_top: unknown test %s", name);
      test_rx_ratio(name_ratio(name), name_w(name));
    end else if (name.len() > 9 && name.substr(0, 8) == "rx_burst_") begin
      test_rx_burst(name_burst(name), name_w(name));
    end else if (name.len() > 10 && name.substr(0, 9) == "rx_bursts_") begin
      test_rx_bursts(name_w(name));
    end else begin
      case (name)
        "rx_lock_offsets": test_rx_lock_offsets();
        "rx_lof_relock": test_rx_lof_relock();
        "rx_limit_hunt": test_rx_limit_hunt();
        "rx_prbs": test_rx_prbs();
        "rx_line_loopback": test_rx_line_loopback();
        "rx_srst": test_rx_srst();
        "rx_relock_1e-3": test_rx_relock(2);
        "rx_relock_2e-3": test_rx_relock(3);
        "rx_flush_w2": test_rx_flush(W_MIN);
        "rx_flush_w6": test_rx_flush(W_MAX);
        "rx_gcc_e2e": test_rx_gcc();
        "rx_first_frame": test_rx_first_frame();
        "rx_w_change_6_2": test_rx_w_change();
        default: $fatal(1, "tb_top: unknown test %s", name);
      endcase
    end
  endtask
