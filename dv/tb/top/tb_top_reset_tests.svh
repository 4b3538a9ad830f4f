// Reset tests of the top-level testbench

  localparam int RESET_RATIO_CODE = 2;
  localparam int RESET_HEAD_PHASES = 16;

  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
  } reset_access_t;

  acf_tb_reset_scenario reset_step;
  int access_cycles[$];
  logic [31:0] access_values[$];
  int block_rule_errors;
  int block_rule_reported;

  function automatic void block_rule_fail(string what);
    block_rule_errors++;
    if (block_rule_reported++ < REPORT_LIMIT) $display("tb_top: FAIL %s", what);
  endfunction

  // Check that no receive port offers a transfer while rst_n holds the block
  task automatic watch_block_reset();
    bit low_seen;
    low_seen = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) low_seen = 1'b1;
      if (!low_seen) continue;
      if (vif.rst_n === 1'b1 && vif.cycle > env.log.reset_release) continue;
      if (vif.m_client_tvalid !== 1'b0 || vif.m_gcc_tvalid !== 1'b0)
        block_rule_fail($sformatf(
                        "cycle %0d, block out of reset from %0d: m_client_tvalid %b m_gcc_tvalid %b, expected low",
                        vif.cycle, env.log.reset_release, vif.m_client_tvalid, vif.m_gcc_tvalid));
    end
  endtask

  // Run APB accesses back to back, each waiting for pready
  task automatic run_accesses(reset_access_t accesses[$], int sink_ready = -1);
    access_cycles.delete();
    access_values.delete();
    foreach (accesses[i]) begin
      int done;

      // Set up in the cycle after the previous completion
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = accesses[i].write;
      vif.paddr = accesses[i].addr;
      vif.pwdata = accesses[i].write ? accesses[i].data : 32'h0;
      vif.pstrb = accesses[i].write ? 4'hF : 4'h0;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1'b1;

      // Wait for completion
      done = -1;
      while (done < 0) begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) done = vif.cycle;
      end
      if (i == 0 && sink_ready >= 0) env.gcc_sink.ready_percent = sink_ready;
      access_cycles.push_back(done);
      access_values.push_back(vif.prdata);
      env.report.check(vif.pslverr === 1'b0, $sformatf(
                       "cycle %0d: access to 0x%03h completed with pslverr %b", done,
                       accesses[i].addr, vif.pslverr));
      env.log.apb.push_back('{cycle: done, addr: accesses[i].addr,
                             data: accesses[i].write ? accesses[i].data : vif.prdata,
                             strb: accesses[i].write ? 4'hF : 4'h0, write: accesses[i].write,
                             slverr: 1'b0});
      if (accesses[i].write && accesses[i].addr == reg_ctrl) env.ctrl = accesses[i].data;
    end
    @(negedge vif.clk);
    env.apb.idle();
  endtask

  // Check the mask write and read that follow the end of a reset
  function automatic void check_mask_accesses(int first_write, int first_index, string what);
    env.report.check(access_cycles[first_index] == first_write &&
                     access_cycles[first_index + 1] == first_write + 2, $sformatf(
                     "%s: IRQ_MASK write completed in cycle %0d and read in %0d, expected %0d and %0d",
                     what, access_cycles[first_index], access_cycles[first_index + 1], first_write,
                     first_write + 2));
    env.report.check(access_values[first_index + 1] == reset_step.mask_value, $sformatf(
                     "%s: IRQ_MASK read 0x%08h in cycle %0d, written 0x%08h", what,
                     access_values[first_index + 1], access_cycles[first_index + 1],
                     reset_step.mask_value));
  endfunction

  // First accepted word and byte on the transmit ports after a cycle
  function automatic void first_transmit_beats(int after, output int client_first,
                                               output int gcc_first);
    client_first = -1;
    foreach (env.log.client_beats[i])
      if (env.log.client_beats[i].cycle > after && client_first < 0)
        client_first = env.log.client_beats[i].cycle;
    gcc_first = -1;
    foreach (env.log.gcc_beats[i])
      if (env.log.gcc_beats[i].cycle > after && gcc_first < 0) gcc_first = env.log.gcc_beats[i].cycle;
  endfunction

  // Draw the reset step and the traffic around it
  task automatic draw_reset_step(string name);
    int forced_kind;
    bit head;
    head = name == "rs_frame_head";
    case (name)
      "rs_rst_n": forced_kind = RESET_BLOCK;
      "rs_tx_srst": forced_kind = RESET_TRANSMIT;
      "rs_rx_srst": forced_kind = RESET_RECEIVE;
      default: forced_kind = -1;
    endcase
    // Draw the head phase in a call of its own, which leaves the draws of the other tests unchanged
    if (head) begin
      if (reset_step.randomize() with {phase < RESET_HEAD_PHASES;} == 0)
        env.abort("reset scenario constraints failed");
    end else if (reset_step.randomize() with {
          forced_kind < 0 || kind == forced_kind;
        } == 0)
      env.abort("reset scenario constraints failed");
    env.report.note(reset_step.describe());
    if (rx_env.scenario.randomize() with {
          w == reset_step.start_w;
          ratio_code == RESET_RATIO_CODE;
          burst_length == 0;
          gcc_overflow == 0;
          chan == CHAN_1X400;
          gcc_valid_percent >= 40;
          gcc_ready_percent >= 80;
        } == 0)
      env.abort("scenario constraints failed");
  endtask

  // Start the mode change of the step
  task automatic start_step_change();
    case (reset_step.change)
      CHANGE_WINDOW: env.apb.write(reg_rx_cfg, 32'(reset_step.next_w));
      CHANGE_CHAN: begin
        set_dests(reset_step.next_chan);
        env.apb.write(reg_tx_cfg, 32'(reset_step.next_chan));
      end
      default: begin
        env.apb.write(reg_tx_cfg, {29'h0, reset_step.tx_bypass, 2'(CHAN_1X400)});
        env.apb.write(reg_rx_cfg, {28'h0, reset_step.rx_bypass, 3'(reset_step.start_w)});
      end
    endcase
    env.report.note($sformatf("cycle %0d: %s started", last_access(), reset_step.change_name()));
  endtask

  // Block reset with a held APB write, then a read and the transmit ports at once
  task automatic reset_block(int target, inout irq_mark_t mark);
    int reset_start;
    int released;
    int client_first;
    int gcc_first;
    reset_access_t accesses[$];
    accesses.push_back('{write: 1'b1, addr: reg_irq_mask, data: reset_step.mask_value});
    accesses.push_back('{write: 1'b0, addr: reg_irq_mask, data: 32'h0});
    env.gcc_sink.ready_percent = 100;

    // Assert rst_n in the chosen cycle
    wait_until_cycle(target - 1);
    @(posedge vif.clk);
    reset_start = vif.cycle;
    fork
      env.clock_reset.reset(reset_step.length);
      run_accesses(accesses);
    join
    released = env.log.reset_release;
    env.report.note($sformatf("rst_n low from cycle %0d for %0d cycles, block out of reset in cycle %0d",
                              reset_start + 1, reset_step.length, released));
    check_mask_accesses(released, 0, "after rst_n");

    // Registers and counters restart
    restart_after_rst_n(mark);

    // Transmit ports take a transfer in the first cycle they may
    first_transmit_beats(reset_start, client_first, gcc_first);
    env.report.check(client_first == released + 1 && gcc_first == released + 1, $sformatf(
                     "first s_client word in cycle %0d and s_gcc byte in %0d after rst_n, expected %0d",
                     client_first, gcc_first, released + 1));
  endtask

  // Transmit soft reset, then CTRL, IRQ_MASK and STATUS back to back at its end
  task automatic reset_transmit(int target);
    int set_cycle;
    int release_cycle;
    int client_first;
    int gcc_first;
    int chan;
    logic [31:0] status;
    reset_access_t accesses[$];
    chan = reset_step.change == CHANGE_CHAN ? reset_step.next_chan : int'(CHAN_1X400);

    // Set TX_SRST so that the write completes in the chosen cycle
    wait_until_cycle(target - 2);
    env.ctrl[CTRL_TX_SRST] = 1'b1;
    accesses.push_back('{write: 1'b1, addr: reg_ctrl, data: env.ctrl});
    run_accesses(accesses);
    set_cycle = access_cycles[0];
    env.report.note($sformatf("TX_SRST set in cycle %0d", set_cycle));

    // Release and access at once
    wait_until_cycle(set_cycle + reset_step.length - 2);
    env.log.t0_online = -1;
    env.ctrl[CTRL_TX_SRST] = 1'b0;
    accesses.delete();
    accesses.push_back('{write: 1'b1, addr: reg_ctrl, data: env.ctrl});
    accesses.push_back('{write: 1'b1, addr: reg_irq_mask, data: reset_step.mask_value});
    accesses.push_back('{write: 1'b0, addr: reg_irq_mask, data: 32'h0});
    accesses.push_back('{write: 1'b0, addr: reg_status, data: 32'h0});
    run_accesses(accesses);
    release_cycle = access_cycles[0];
    env.report.note($sformatf("TX_SRST released in cycle %0d after %0d cycles", release_cycle,
                              release_cycle - set_cycle));
    check_mask_accesses(release_cycle + 2, 1, "after TX_SRST");
    status = access_values[3];
    env.report.check(int'((status >> status_tx_chan) & 32'h3) == chan &&
                     !status[status_tx_announcing], $sformatf(
                     "cycle %0d: STATUS 0x%08h after TX_SRST, expected channelization %0d without announcement",
                     access_cycles[3], status, chan));

    // Transmit ports take a transfer in the first cycle they may
    first_transmit_beats(set_cycle, client_first, gcc_first);
    env.report.check(client_first == release_cycle + 2 && gcc_first == release_cycle + 2,
                     $sformatf("first s_client word in cycle %0d and s_gcc byte in %0d after TX_SRST, expected %0d",
                               client_first, gcc_first, release_cycle + 2));
    wait_frame_zero();
    env.report.note($sformatf("frame 0 on tx_line_data in cycle %0d, %0d after the release",
                              env.log.t0_online, env.log.t0_online - release_cycle));
  endtask

  // Receive soft reset across a byte held on m_gcc, which is taken in the first cycle after it
  task automatic reset_receive(int target);
    int set_cycle;
    int release_cycle;
    bit held;
    logic [31:0] status;
    reset_access_t accesses[$];

    // Stop the GCC sink one frame ahead, so that a byte waits on m_gcc without a FIFO overflow,
    // or else take every byte, so that one may be taken in the cycle of the CTRL write
    wait_until_cycle(target - 2 - FRAME_WORDS);
    env.gcc_sink.ready_percent = reset_step.hold_gcc ? 0 : 100;

    // Set RX_SRST so that the write completes in the chosen cycle
    wait_until_cycle(target - 2);
    env.ctrl[CTRL_RX_SRST] = 1'b1;
    accesses.push_back('{write: 1'b1, addr: reg_ctrl, data: env.ctrl});
    run_accesses(accesses);
    set_cycle = access_cycles[0];
    held = vif.m_gcc_tvalid === 1'b1;
    env.report.note($sformatf("RX_SRST set in cycle %0d, m_gcc byte held %0d, byte taken in that cycle %0d",
                              set_cycle, held, taken_in(set_cycle)));
    if (reset_step.hold_gcc)
      env.report.check(held, $sformatf("cycle %0d: no byte on m_gcc to hold across RX_SRST",
                                       set_cycle));
    env.wait_cycles(3);
    flush_gcc_expectations(1'b1);

    // Release and access at once
    wait_until_cycle(set_cycle + reset_step.length - 2);
    env.ctrl[CTRL_RX_SRST] = 1'b0;
    accesses.delete();
    accesses.push_back('{write: 1'b1, addr: reg_ctrl, data: env.ctrl});
    accesses.push_back('{write: 1'b1, addr: reg_irq_mask, data: reset_step.mask_value});
    accesses.push_back('{write: 1'b0, addr: reg_irq_mask, data: 32'h0});
    accesses.push_back('{write: 1'b0, addr: reg_status, data: 32'h0});
    run_accesses(accesses, 100);
    release_cycle = access_cycles[0];
    env.report.note($sformatf("RX_SRST released in cycle %0d after %0d cycles", release_cycle,
                              release_cycle - set_cycle));
    check_mask_accesses(release_cycle + 2, 1, "after RX_SRST");
    status = access_values[3];
    env.report.check(status[1:0] inside {ALIGN_HUNT, ALIGN_PRESYNC} && !status[status_in_frame],
                     $sformatf("cycle %0d: STATUS 0x%08h right after RX_SRST, expected hunt or presync out of frame",
                               access_cycles[3], status));
    if (reset_step.hold_gcc && held)
      env.report.check(taken_in(release_cycle + 1), $sformatf(
                       "held m_gcc byte not taken in cycle %0d, first cycle after RX_SRST",
                       release_cycle + 1));
    env.gcc_sink.ready_percent = rx_env.scenario.gcc_ready_percent;
  endtask

  // Wait for the model to lock again after the reset. A transmit reset whose new frame 0 keeps
  // the phase of the old frames shows the aligner fewer bad markers than N_LOSS, so the receiver
  // holds frame through loss and never locks again.
  task automatic wait_relock(int locks, int losses);
    int limit;
    int stop;
    limit = 12 * FRAME_WORDS;
    stop  = vif.cycle + limit;
    while (rx_env.predictor.aligner.sync_cycles.size() <= locks && vif.cycle < stop) begin
      if (reset_step.kind == RESET_TRANSMIT && vif.cycle >= line_t0 + 2 * FRAME_WORDS &&
          rx_env.predictor.aligner.lof_events.size() == losses &&
          rx_env.predictor.aligner.state == ALIGN_SYNC) begin
        env.report.note($sformatf(
                        "cycle %0d: the receiver held frame through the transmit reset, whose frame 0 kept the old frame phase",
                        vif.cycle));
        return;
      end
      @(posedge vif.clk);
    end
    env.report.check(rx_env.predictor.aligner.sync_cycles.size() > locks, $sformatf(
                     "cycle %0d: the model did not lock again within %0d cycles", vif.cycle, limit));
  endtask

  // One reset of a random kind, cycle and length into a mode change, then relock against the model
  task automatic test_reset(string name);
    int locks;
    int losses;
    int change_frame;
    int target;
    irq_mark_t mark;
    watchdog_cycles = 90 * FRAME_WORDS;
    reset_step = new(seed * 11 + 5);
    draw_reset_step(name);
    start_line_run(rx_env.scenario, reset_step.start_w, 32'h0, 32'd100);
    mark = irq_mark_now();
    wait_output_frames(3, 12 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();

    // Start the change early in a transmit frame, so that it applies from the next
    env.wait_phase(150);
    start_step_change();

    change_frame = (vif.cycle - env.log.t0_online) / FRAME_WORDS;
    target = env.log.t0_online + (change_frame + 1 + reset_step.reset_frame) * FRAME_WORDS +
        reset_step.phase;
    env.report.note($sformatf("reset placed in cycle %0d, frame %0d after the change", target,
                              reset_step.reset_frame + 1));

    // Offer words on both transmit ports through a reset of the transmit path
    if (reset_step.kind != RESET_RECEIVE) begin
      env.client.valid_percent = 100;
      env.gcc.valid_percent = 100;
    end
    locks = rx_env.predictor.aligner.sync_cycles.size();
    losses = rx_env.predictor.aligner.lof_events.size();
    case (reset_step.kind)
      RESET_BLOCK: reset_block(target, mark);
      RESET_TRANSMIT: reset_transmit(target);
      default: reset_receive(target);
    endcase
    env.wait_cycles(4);
    env.client.valid_percent = rx_env.scenario.valid_percent;
    env.gcc.valid_percent = rx_env.scenario.gcc_valid_percent;
    if (env.log.t0_online < 0) wait_frame_zero();
    line_t0 = env.log.t0_online;

    // Relock, deliver and compare with the model
    wait_relock(locks, losses);
    wait_output_frames(4, 16 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();

    // Let the BEI of the last uncorrectable frames come back round the loop while the model
    // still predicts, because the receiver raises its interrupt after the model stops
    set_error_ratio(0.0);
    wait_output_frames(W_MAX + 4, (2 * W_MAX + 8) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_line_run(mark);
    env.report.check(block_rule_errors == 0, $sformatf(
                     "%0d receive port offers while rst_n held the block", block_rule_errors));
    env.report.note($sformatf("reset scenario coverage %.1f%%", reset_step.reset_cg.get_inst_coverage()));
  endtask

  // Start the port rule checks and run a reset test by name
  task automatic run_reset_test(string name);
    read_header();
    rule_errors = 0;
    rule_reported = 0;
    block_rule_errors = 0;
    block_rule_reported = 0;
    bei_watch_done = 1'b0;
    fork
      watch_reset_rules();
      watch_block_reset();
    join_none
    case (name)
      "rs_rst_n", "rs_tx_srst", "rs_rx_srst", "rs_random", "rs_frame_head": test_reset(name);
      default: begin
        bit found;
        run_soft_test(name, found);
        if (!found) $fatal(1, "tb_top: unknown test %s", name);
      end
    endcase
  endtask
