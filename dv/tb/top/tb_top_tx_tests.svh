// Transmit and register tests of the top-level testbench

  // Random client traffic in one channelization
  task automatic test_tx_traffic(logic [1:0] chan, logic [CHAN_W-1:0] dests[$], int valid_percent,
                                 int frames);
    env.tx_start(chan);
    env.client.dests = dests;
    env.client.valid_percent = valid_percent;
    env.client.enabled = 1'b1;
    env.gcc.valid_percent = 30;
    env.gcc.enabled = 1'b1;
    for (int f = 0; f < frames; f++) begin
      env.wait_frames(1);
      env.report.note($sformatf("frame %0d sent", f));
    end
    env.tx_finish();
  endtask

  // Transmit FEC bypass for a few frames
  task automatic test_tx_bypass();
    env.tx_start(CHAN_1X400);
    env.client.enabled = 1'b1;
    env.wait_frames(3);
    env.report.note("FEC bypass on");
    env.apb.write(REG_TX_CFG, 32'h4);
    env.wait_frames(3);
    env.report.note("FEC bypass off");
    env.apb.write(REG_TX_CFG, 32'h0);
    env.wait_frames(3);
    env.tx_finish();
  endtask

  // GCC bytes faster than a frame can carry, so s_gcc_tready must drop
  task automatic test_tx_gcc();
    env.tx_start(CHAN_1X400);
    env.client.enabled = 1'b1;
    env.gcc.valid_percent = 95;
    env.gcc.enabled = 1'b1;
    env.wait_frames(8);
    env.report.note("GCC source slowed down");
    env.gcc.valid_percent = 40;
    env.wait_frames(4);
    env.report.check(env.log.gcc_stalls.size() > 0, "s_gcc_tready never went low under overload");
    env.report.note(
        $sformatf(
        "%0d GCC bytes, %0d stall cycles", env.log.gcc_beats.size(), env.log.gcc_stalls.size()));
    env.tx_finish();
  endtask

  // Line PRBS31 generator on and off
  task automatic test_tx_prbs();
    env.tx_start(CHAN_1X400);
    env.client.enabled = 1'b1;
    env.wait_frames(2);
    env.report.note("PRBS generator on");
    env.apb.write(REG_LINE_CFG, 32'h1 << LINE_PRBS_GEN);
    env.wait_frames(3);
    env.report.note("PRBS generator off");
    env.apb.write(REG_LINE_CFG, 32'h0);
    env.wait_frames(2);
    env.tx_finish();
  endtask

  // Restart the error insertion at each TX_SRST. The first error after a restart
  // falls in bit ERR_GAP - 1 of word 0, clear of the marker.
  task automatic test_tx_srst_line();
    acf_tb_random random;
    random = new(seed);
    env.tx_start(CHAN_1X400);
    env.client.enabled = 1'b1;
    env.wait_frames(1);
    env.report.note("error ratio 1/777");
    env.apb.write(REG_ERR_GAP, 32'd777);
    env.apb.write(REG_LINE_CFG, 32'h1 << LINE_ERR_RATIO);
    repeat (2) begin
      env.wait_frames(2, 40 + random.below(200));
      env.report.note("TX_SRST set in mid-frame with error insertion on");
      env.tx_reset(1'b1);
      env.wait_cycles(40 + random.below(400));
      env.tx_reset(1'b0);
    end
    env.wait_frames(3);
    env.tx_finish();
  endtask

  // Restart the PRBS generator and the error insertion at each TX_SRST. The generator
  // replaces the marker, so the scoreboard takes frame 0 of these epochs from the reset
  // timing and compares every word from word 0 on with the model.
  task automatic test_tx_srst_prbs();
    acf_tb_random random;
    logic [31:0] prbs;
    int frame0;
    random = new(seed);
    prbs = 32'h1 << LINE_PRBS_GEN;
    env.tx_start(CHAN_1X400);
    env.client.enabled = 1'b1;
    env.wait_frames(1);

    // Generator and error insertion on in mid-epoch
    env.apb.write(REG_ERR_GAP, 32'(100 + random.below(2000)));
    env.apb.write(REG_LINE_CFG, prbs | (32'h1 << LINE_ERR_RATIO));
    env.wait_frames(2, 40 + random.below(200));

    // Reset with both running, then switch them off in the second frame after it
    env.report.note("TX_SRST with the PRBS generator and error insertion on");
    env.tx_reset(1'b1);
    env.wait_cycles(40 + random.below(400));
    env.tx_reset(1'b0);
    frame0 = env.log.apb[$].cycle + FRAME0_AFTER_SRST;
    wait_until_cycle(frame0 + FRAME_WORDS + 100 + random.below(100));
    env.apb.write(REG_LINE_CFG, 32'h0);

    // Reset with the generator switched on while TX_SRST holds
    wait_until_cycle(frame0 + 2 * FRAME_WORDS + 40 + random.below(200));
    env.report.note("TX_SRST with the PRBS generator switched on during it");
    env.tx_reset(1'b1);
    env.apb.write(REG_LINE_CFG, prbs);
    env.wait_cycles(40 + random.below(400));
    env.tx_reset(1'b0);
    frame0 = env.log.apb[$].cycle + FRAME0_AFTER_SRST;

    // Reset with the generator switched off during it, so that the last epoch has its marker
    wait_until_cycle(frame0 + FRAME_WORDS + 40 + random.below(200));
    env.report.note("TX_SRST with the PRBS generator switched off during it");
    env.tx_reset(1'b1);
    env.apb.write(REG_LINE_CFG, 32'h0);
    env.wait_cycles(40 + random.below(400));
    env.tx_reset(1'b0);
    env.wait_frames(2);
    env.tx_finish();
    env.report.check(env.scoreboard.prbs_epochs == 2, $sformatf(
                     "%0d epochs started with the PRBS generator, expected 2",
                     env.scoreboard.prbs_epochs));
  endtask

  // Error insertion by ratio, with gap changes and the lower limit
  task automatic test_tx_err_ratio();
    env.tx_start(CHAN_1X400);
    env.client.enabled = 1'b1;
    env.wait_frames(2);
    env.report.note("error ratio 1/100");
    env.apb.write(REG_LINE_CFG, 32'h1 << LINE_ERR_RATIO);
    env.wait_frames(2);
    env.report.note("error gap 777");
    env.apb.write(REG_ERR_GAP, 32'd777);
    env.wait_frames(2);
    env.report.note("error gap 10, taken as 100");
    env.apb.write(REG_ERR_GAP, 32'd10);
    env.wait_frames(2);
    env.report.note("error insertion off");
    env.apb.write(REG_LINE_CFG, 32'h0);
    env.wait_frames(2);
    env.tx_finish();
  endtask

  function automatic logic [31:0] burst_value(int pos, int len, int word);
    return {9'(word), 11'(len), 1'b0, 11'(pos)};
  endfunction

  // Error bursts, clipped at the word end, combined with the ratio
  task automatic test_tx_err_burst();
    env.tx_start(CHAN_1X400);
    env.client.enabled = 1'b1;
    env.apb.write(REG_ERR_BURST, burst_value(1200, 300, 5));
    env.wait_frames(2);
    env.report.note("burst at word 5, clipped at bit 1279");
    env.apb.write(REG_LINE_CFG, 32'h1 << LINE_ERR_BURST);
    env.wait_frames(2);
    env.report.note("burst of the whole of word 319");
    env.apb.write(REG_ERR_BURST, burst_value(0, 2047, 319));
    env.wait_frames(2);
    env.report.note("burst and ratio together on word 17");
    env.apb.write(REG_ERR_GAP, 32'd1000);
    env.apb.write(REG_ERR_BURST, burst_value(0, 700, 17));
    env.apb.write(REG_LINE_CFG, (32'h1 << LINE_ERR_BURST) | (32'h1 << LINE_ERR_RATIO));
    env.wait_frames(2);
    env.report.note("burst at word 400, never sent");
    env.apb.write(REG_LINE_CFG, 32'h1 << LINE_ERR_BURST);
    env.apb.write(REG_ERR_BURST, burst_value(10, 20, 400));
    env.wait_frames(2);
    env.apb.write(REG_LINE_CFG, 32'h0);
    env.wait_frames(1);
    env.tx_finish();
  endtask

  // Words for channels that the mode does not carry
  task automatic test_tx_inactive();
    test_tx_traffic(CHAN_2X200, '{2'd0, 2'd1, 2'd0, 2'd1, 2'd2, 2'd3}, 95, 8);
  endtask

  // Channelization changes with full FIFOs and words for dropped channels still arriving
  task automatic test_tx_chan_change();
    env.tx_start(CHAN_2X200);
    env.client.dests = '{2'd0, 2'd1};
    env.client.valid_percent = 100;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.wait_frames(3);
    env.report.note("change to 1x400G");
    env.apb.write(REG_TX_CFG, CHAN_1X400);
    env.wait_frames(6);
    env.report.note("change to 4x100G");
    env.client.dests = '{2'd0, 2'd1, 2'd2, 2'd3};
    env.apb.write(REG_TX_CFG, CHAN_4X100);
    env.wait_frames(6);
    env.report.note("change to 2x200G");
    env.apb.write(REG_TX_CFG, CHAN_2X200);
    env.wait_frames(6);
    env.tx_finish();
  endtask

  // TX_CFG.CHAN written in the cycle of a transmit boundary, which compares the old value, and
  // in the cycle before one. The third write lands while the second announcement runs, so it
  // waits for the switch and starts its own announcement four frames after the first one. Two
  // writes before one load close the test.
  task automatic test_tx_chan_boundary();
    logic [1:0] chans[3] = '{CHAN_1X400, CHAN_4X100, CHAN_2X200};
    int offsets[3] = '{0, -1, -1};
    int gaps[3] = '{6, 1, 8};
    int frame;
    env.tx_start(CHAN_2X200);
    env.client.dests = '{2'd0, 2'd1, 2'd2, 2'd3};
    env.client.valid_percent = 100;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    frame = (vif.cycle - env.log.t0_online) / FRAME_WORDS + 2;
    foreach (chans[i]) begin
      timed_access_t plan[$];
      timed_access_t done[$];
      int boundary;
      boundary = env.log.t0_online + FRAME_WORDS * frame - L_CFG;
      plan.push_back(timed_write(boundary + offsets[i], REG_TX_CFG, 32'(chans[i]), "TX_CFG.CHAN"));
      timed_accesses(plan, done);
      env.report.note($sformatf("cycle %0d: TX_CFG.CHAN %0d written %0d cycles from the boundary of frame %0d",
                                done[0].cycle, chans[i], offsets[i], frame));
      frame += gaps[i];
      env.wait_cycles(env.log.t0_online + FRAME_WORDS * frame - L_CFG - 40 - vif.cycle);
    end

    // Set FEC_BYPASS and clear it again before one load, so that no frame is bypassed
    begin
      timed_access_t plan[$];
      timed_access_t done[$];
      int boundary;
      boundary = env.log.t0_online + FRAME_WORDS * frame - L_CFG;
      plan.push_back(timed_write(boundary - 3, REG_TX_CFG, 32'(CHAN_2X200) | 32'h4,
                                 "FEC_BYPASS set"));
      plan.push_back(timed_write(boundary - 1, REG_TX_CFG, 32'(CHAN_2X200), "FEC_BYPASS cleared"));
      timed_accesses(plan, done);
      env.report.note($sformatf("cycles %0d and %0d: FEC_BYPASS set and cleared before the boundary of frame %0d",
                                done[0].cycle, done[1].cycle, frame));
    end
    env.wait_frames(6);
    env.tx_finish();
  endtask

  // Transmit soft reset in mid-traffic, then a transfer in the first cycle after it
  task automatic test_tx_srst();
    int release_cycle;
    int first_client;
    int first_gcc;
    env.tx_start(CHAN_2X200);
    env.client.dests = '{2'd0, 2'd1};
    env.client.valid_percent = 90;
    env.client.enabled = 1'b1;
    env.gcc.valid_percent = 50;
    env.gcc.enabled = 1'b1;
    env.wait_frames(4, 100);

    // Keep both sources valid across the reset
    env.client.valid_percent = 100;
    env.gcc.valid_percent = 100;
    env.wait_cycles(4);
    env.report.note("TX_SRST set in mid-frame");
    env.tx_reset(1'b1);
    env.wait_cycles(40);
    env.report.check(vif.s_client_tready === 1'b0 && vif.s_gcc_tready === 1'b0,
                     "tready high during TX_SRST");
    env.tx_reset(1'b0);
    release_cycle = env.log.apb[$].cycle;
    env.wait_cycles(10);
    first_client = -1;
    first_gcc = -1;
    foreach (env.log.client_beats[i])
      if (env.log.client_beats[i].cycle > release_cycle) begin
        first_client = env.log.client_beats[i].cycle;
        break;
      end
    foreach (env.log.gcc_beats[i])
      if (env.log.gcc_beats[i].cycle > release_cycle) begin
        first_gcc = env.log.gcc_beats[i].cycle;
        break;
      end
    env.report.check(first_client == release_cycle + 2, $sformatf(
                     "first s_client transfer after the reset in cycle %0d, expected %0d",
                     first_client,
                     release_cycle + 2
                     ));
    env.report.check(first_gcc == release_cycle + 2, $sformatf(
                     "first s_gcc transfer after the reset in cycle %0d, expected %0d",
                     first_gcc,
                     release_cycle + 2
                     ));
    env.client.valid_percent = 90;
    env.gcc.valid_percent = 50;
    env.wait_frames(4);
    env.tx_finish();
  endtask

  // Register file: reset values, masks, byte strobes, RC, RW1C and unmapped addresses
  task automatic test_apb_regs();
    logic [11:0] rw_regs[$];
    logic [11:0] unmapped[$];
    logic [31:0] value;
    logic [31:0] pattern;
    acf_tb_random random;
    random = new(seed);
    rw_regs = '{
        REG_TX_CFG,
        REG_RX_CFG,
        REG_ALIGN_CFG,
        REG_LINE_CFG,
        REG_ERR_GAP,
        REG_ERR_BURST,
        REG_IRQ_MASK
    };
    unmapped = '{12'h02C, 12'h058, 12'h05C, 12'h080, 12'h100, 12'h7FC, 12'hFFC};

    // Reset values
    env.report.note("reset values");
    env.apb.read(REG_ID, value);
    env.report.check(value == ID_VALUE, $sformatf("ID 0x%08h", value));
    env.apb.read(REG_CTRL, value);
    env.report.check(value == 32'h0, $sformatf("CTRL reset value 0x%08h", value));
    env.tx_reset(1'b1);
    foreach (rw_regs[i]) begin
      env.apb.read(rw_regs[i], value);
      env.report.check(value == reset_value(rw_regs[i]), $sformatf(
                       "reset value of 0x%03h: 0x%08h, expected 0x%08h",
                       rw_regs[i],
                       value,
                       reset_value(
                           rw_regs[i]
                       )
                       ));
    end
    for (logic [11:0] addr = REG_CORR_ONES; addr <= REG_RX_FRAMES; addr += 4) begin
      env.apb.read(addr, value);
      env.report.check(value == 32'h0, $sformatf("counter 0x%03h after reset: %0d", addr, value));
    end
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check((value & ~(32'h1 << IRQ_UNDERRUN)) == 32'h0, $sformatf(
                     "IRQ_STATUS after reset 0x%08h", value));
    env.apb.read(REG_STATUS, value);
    env.report.check(value[31:16] == 16'h0 && value[1:0] == ALIGN_HUNT && !value[2], $sformatf(
                     "STATUS after reset 0x%08h", value));
    env.clear_tx_counters();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      env.apb.read(REG_UNDERRUN + 12'(4 * ch), value);
      env.report.check(value == 32'h0, $sformatf(
                       "UNDERRUN%0d not cleared by its read: %0d", ch, value));
    end

    // Writable bits of every RW register
    env.report.note("RW masks");
    foreach (rw_regs[i]) begin
      pattern = random.next();
      for (int k = 0; k < 3; k++) begin
        logic [31:0] data;
        data = k == 0 ? 32'hFFFF_FFFF : (k == 1 ? 32'h0 : pattern);
        env.apb.write(rw_regs[i], data);
        env.apb.read(rw_regs[i], value);
        env.report.check(value == (data & write_mask(rw_regs[i])), $sformatf(
                         "0x%03h wrote 0x%08h read 0x%08h", rw_regs[i], data, value));
      end
      env.apb.write(rw_regs[i], reset_value(rw_regs[i]));
    end
    env.apb.write(REG_CTRL, 32'hFFFF_FFFF);
    env.apb.read(REG_CTRL, value);
    env.report.check(value == 32'h3, $sformatf("CTRL wrote all ones read 0x%08h", value));
    env.apb.write(REG_CTRL, 32'h1);
    env.apb.write(REG_ID, 32'h0);
    env.apb.read(REG_ID, value);
    env.report.check(value == ID_VALUE, "ID changed by a write");

    // Byte strobes
    env.report.note("byte strobes");
    env.apb.write(REG_ERR_BURST, 32'h0);
    env.apb.write(REG_ERR_BURST, 32'hFFFF_FFFF, 4'b0101);
    env.apb.read(REG_ERR_BURST, value);
    env.report.check(value == (32'h00FF_00FF & write_mask(REG_ERR_BURST)), $sformatf(
                     "ERR_BURST after a strobed write 0x%08h", value));
    env.apb.write(REG_ERR_BURST, 32'h1234_5678, 4'b1010);
    env.apb.read(REG_ERR_BURST, value);
    env.report.check(value == ((32'h12FF_56FF) & write_mask(REG_ERR_BURST)), $sformatf(
                     "ERR_BURST after a second strobed write 0x%08h", value));
    env.apb.write(REG_ERR_BURST, 32'h0);

    // Unmapped addresses
    env.report.note("unmapped addresses");
    foreach (unmapped[i]) begin
      env.apb.write(unmapped[i], 32'hFFFF_FFFF);
      env.apb.read(unmapped[i], value);
    end
    foreach (rw_regs[i]) begin
      env.apb.read(rw_regs[i], value);
      env.report.check(value == reset_value(rw_regs[i]), $sformatf(
                       "0x%03h changed to 0x%08h by an unmapped write", rw_regs[i], value));
    end

    // Fill words set IRQ bit 2 and count underruns
    env.report.note("RC and RW1C with fill words and drops");
    env.tx_reset(1'b0);
    env.client.dests = '{2'd0, 2'd0, 2'd3};
    env.client.valid_percent = 20;
    env.client.enabled = 1'b1;
    env.wait_phase(0);
    env.wait_frames(2);
    env.client.enabled = 1'b0;
    env.wait_cycles(8);
    env.tx_reset(1'b1);
    env.wait_cycles(8);
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check(value == ((32'h1 << IRQ_UNDERRUN) | (32'h1 << IRQ_TX_DROP)), $sformatf(
                     "IRQ_STATUS after fill words and drops 0x%08h", value));
    env.report.check(vif.irq === 1'b0, "irq high with IRQ_MASK zero");
    env.apb.write(REG_IRQ_MASK, 32'h1 << IRQ_UNDERRUN);
    env.wait_cycles(2);
    env.report.check(vif.irq === 1'b1, "irq low with an enabled status bit");
    env.apb.write(REG_IRQ_STATUS, 32'h0);
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check(value[IRQ_UNDERRUN] && value[IRQ_TX_DROP],
                     "IRQ_STATUS cleared by writing zero");
    env.apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_UNDERRUN);
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check(value == (32'h1 << IRQ_TX_DROP), $sformatf(
                     "IRQ_STATUS after clearing bit 2: 0x%08h", value));
    env.wait_cycles(2);
    env.report.check(vif.irq === 1'b0, "irq high after its status bit was cleared");
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.apb.read(REG_IRQ_STATUS, value);
    env.report.check(value == 32'h0, $sformatf("IRQ_STATUS after clearing all 0x%08h", value));
    env.apb.write(REG_IRQ_MASK, 32'h0);

    // RC counters hold their count until read, then read zero
    env.clear_tx_counters();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      env.apb.read(REG_TX_DROP + 12'(4 * ch), value);
      env.report.check(value == 32'h0, $sformatf(
                       "TX_DROP%0d not cleared by its read: %0d", ch, value));
    end
    env.report.note("checking the transmit line against the model");
    env.scoreboard.check_all(env.log.apb[$].cycle);

    // Reset the block in mid-traffic and read in its first cycle out of reset
    env.report.note("rst_n in mid-traffic");
    env.apb.write(REG_TX_CFG, CHAN_2X200);
    env.apb.write(REG_ERR_GAP, 32'd555);
    env.tx_reset(1'b0);
    env.client.dests = '{2'd0, 2'd1};
    env.client.valid_percent = 90;
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.wait_frames(1);
    env.clock_reset.reset(3);
    // Start the read so that it completes in the first cycle out of reset
    repeat (RESET_RELEASE_CYCLES - 2) @(posedge vif.clk);
    env.apb.read(REG_ID, value);
    env.report.check(env.log.apb[$].cycle == env.log.reset_release, $sformatf(
                     "first access after rst_n completed in cycle %0d, block out of reset from %0d",
                     env.log.apb[$].cycle,
                     env.log.reset_release
                     ));
    env.report.check(value == ID_VALUE, $sformatf(
                     "ID read in the first cycle after rst_n: 0x%08h", value));
    foreach (rw_regs[i]) begin
      env.apb.read(rw_regs[i], value);
      env.report.check(value == reset_value(rw_regs[i]), $sformatf(
                       "0x%03h after rst_n: 0x%08h", rw_regs[i], value));
    end
    env.apb.read(REG_CTRL, value);
    env.report.check(value == 32'h0, $sformatf("CTRL after rst_n: 0x%08h", value));
    env.client.enabled = 1'b0;
    env.gcc.enabled = 1'b0;
    env.wait_cycles(20);
    env.report.check(env.log.reset_port_errors == 0, "handshake signal high during rst_n");
  endtask

  // Run a transmit or register test by name
  task automatic run_tx_test(string name);
    case (name)
      "tx_400g": test_tx_traffic(CHAN_1X400, '{2'd0}, 85, 10);
      "tx_200g": test_tx_traffic(CHAN_2X200, '{2'd0, 2'd1}, 90, 10);
      "tx_100g": test_tx_traffic(CHAN_4X100, '{2'd0, 2'd1, 2'd2, 2'd3}, 95, 10);
      "tx_bypass": test_tx_bypass();
      "tx_gcc": test_tx_gcc();
      "tx_prbs": test_tx_prbs();
      "tx_err_ratio": test_tx_err_ratio();
      "tx_err_burst": test_tx_err_burst();
      "tx_inactive": test_tx_inactive();
      "tx_chan_change": test_tx_chan_change();
      "tx_chan_boundary": test_tx_chan_boundary();
      "tx_srst": test_tx_srst();
      "tx_srst_line": test_tx_srst_line();
      "tx_srst_prbs": test_tx_srst_prbs();
      "apb_regs": test_apb_regs();
      default: $fatal(1, "tb_top: unknown test %s", name);
    endcase
  endtask
