// Receive soft reset tests of the top-level testbench

  localparam int SOFT_W = 2;
  localparam int SOFT_FRAME_END_STEPS = 6;
  localparam int SOFT_DAMAGE_FRAMES = 160;
  localparam int SOFT_RUN_BURSTS = 5;
  localparam int SOFT_HELD_BURSTS = 4;
  localparam int SOFT_STROBE_CYCLES = 2;
  localparam int SOFT_BURST_MIN = 3;
  localparam int SOFT_BURST_MAX = 8;
  localparam int SOFT_WAIT_LIMIT = 64;
  // rst_n low for this many cycles, and frames of the line that pass before the release
  localparam int SOFT_BLOCK_RESET_MIN = 3;
  localparam int SOFT_BLOCK_RESET_MAX = 20;
  localparam int SOFT_HELD_FRAMES = 3;
  // Placements of the CTRL write that sets RX_SRST around a block reset
  localparam int SOFT_SETUP_IN_RESET = 0;
  localparam int SOFT_SETUP_BEFORE_RELEASE = 1;
  localparam int SOFT_SETUP_AT_RELEASE = 2;
  localparam string SOFT_SETUP_NAMES[3] = '{
      "setup and access phase under rst_n", "setup phase in R - 1", "setup phase in R"
  };
  // STATUS fields of the receive path, which read zero from c + 3 under RX_SRST
  localparam logic [31:0] SOFT_STATUS_RECEIVE = 32'h0000_8FFF;
  localparam int SOFT_STATUS_SETTLE = 3;
  localparam int SOFT_IRQ_BITS[6] = '{0, 1, 4, 5, 8, 10};

  // One completed access of a soft reset test
  typedef struct {
    int cycle;
    int kind;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
    bit slverr;
    bit irq;
  } soft_record_t;

  acf_tb_srst_access soft_access;
  acf_tb_srst_step soft_step;
  acf_tb_srst_damage soft_damage;
  soft_record_t soft_records[$];
  int soft_releases[$];
  int soft_placed[OFFSETS];
  int soft_first_kinds[ACCESS_KINDS];
  int soft_masked[4];
  int soft_prbs_from;
  int soft_wrong;
  int soft_checked;
  count_step_t soft_no_events[$];

  // Draw one access for the RX_SRST value of its cycle, with a kind, gap or RX_SRST data bit
  // imposed, or -1 to leave them free
  function automatic srst_plan_t soft_draw(bit rx_srst, int kind = -1, int gap = -1,
                                          bit allow_set = 1'b0, int srst_bit = -1);
    soft_access.rx_srst = rx_srst;
    soft_access.allow_set = allow_set;
    soft_access.forced_kind = kind;
    soft_access.forced_gap = gap;
    soft_access.forced_bit = srst_bit;
    if (soft_access.randomize() == 0) env.abort("soft reset access constraints failed");
    if (soft_access.plan.kind == ACCESS_CTRL_MASKED)
      soft_masked[{rx_srst, soft_access.plan.data[CTRL_RX_SRST]}]++;
    return soft_access.plan;
  endfunction

  // Append accesses drawn for one RX_SRST value
  function automatic void soft_draw_some(ref srst_plan_t plan[$], input int count, input bit rx_srst);
    repeat (count) plan.push_back(soft_draw(rx_srst));
  endfunction

  // Cycles from the setup phase of the first access to the completion of another, with
  // pready high throughout
  function automatic int soft_lead(const ref srst_plan_t plan[$], input int index);
    int lead;
    lead = 1;
    for (int i = 1; i <= index; i++) lead += 2 + plan[i].gap;
    return lead;
  endfunction

  // Idle cycle, quiet or with a CTRL write under psel low that would flip RX_SRST
  task automatic soft_idle(bit noise);
    env.apb.idle();
    if (!noise) return;
    vif.pwrite = 1'b1;
    vif.paddr = REG_CTRL;
    vif.pwdata = line_random.next();
    vif.pwdata[CTRL_RX_SRST] = !env.ctrl[CTRL_RX_SRST];
    vif.pwdata[CTRL_TX_SRST] = env.ctrl[CTRL_TX_SRST];
    vif.pstrb = 4'hF;
  endtask

  function automatic bit soft_is_counter(logic [11:0] addr);
    foreach (RECEIVE_COUNTERS[i]) if (RECEIVE_COUNTERS[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Run accesses, the first with its setup phase in a given cycle and each later one after
  // its idle cycles. An access completes in the first access cycle with pready high.
  task automatic soft_run(srst_plan_t plan[$], int first_setup, output int cycles[$]);
    cycles.delete();
    env.report.check(vif.cycle < first_setup, $sformatf(
                     "cycle %0d: too late for a setup phase in cycle %0d", vif.cycle, first_setup));
    while (vif.cycle < first_setup) @(negedge vif.clk);
    foreach (plan[i]) begin
      int limit;
      soft_record_t record;

      // Idle cycles, then the setup phase
      if (i > 0) begin
        @(negedge vif.clk);
        repeat (plan[i].gap) begin
          soft_idle(plan[i].noise);
          @(negedge vif.clk);
        end
      end
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = plan[i].write;
      vif.paddr = plan[i].addr;
      vif.pwdata = plan[i].data;
      vif.pstrb = plan[i].write ? plan[i].strobe : 4'h0;
      vif.pprot = plan[i].prot;

      // Access phase, held until pready
      @(negedge vif.clk);
      vif.penable = 1'b1;
      limit = vif.cycle + SOFT_WAIT_LIMIT;
      do @(posedge vif.clk); while (vif.pready !== 1'b1 && vif.cycle < limit);
      if (vif.pready !== 1'b1) env.abort($sformatf("cycle %0d: pready low for %0d cycles",
                                                   vif.cycle, SOFT_WAIT_LIMIT));

      // Log the access for the models, as it acts in its completing cycle
      record = '{cycle: vif.cycle, kind: plan[i].kind, write: plan[i].write, addr: plan[i].addr,
                 data: plan[i].write ? plan[i].data : vif.prdata,
                 strobe: plan[i].write ? plan[i].strobe : 4'h0, slverr: vif.pslverr === 1'b1,
                 irq: vif.irq === 1'b1};
      env.log.apb.push_back('{cycle: record.cycle, addr: record.addr, data: record.data,
                              strb: record.strobe, write: record.write, slverr: record.slverr});
      soft_records.push_back(record);
      cycles.push_back(record.cycle);
      if (record.write && !record.slverr && record.addr == REG_CTRL)
        env.ctrl = merge_write(env.ctrl, record.data, record.strobe, write_mask(REG_CTRL));
      if (!record.write && !record.slverr && soft_is_counter(record.addr))
        rx_env.note_counter_read(record.addr, record.data, record.cycle);
    end
    @(negedge vif.clk);
    env.apb.idle();
  endtask

  // Block reset release in force in a cycle
  function automatic int soft_release_at(int cycle);
    int release_cycle;
    release_cycle = soft_releases[0];
    foreach (soft_releases[i]) if (soft_releases[i] <= cycle) release_cycle = soft_releases[i];
    return release_cycle;
  endfunction

  // Register value that a read in a cycle returns, from the writes since the block reset
  function automatic logic [31:0] soft_reg_at(logic [11:0] addr, int cycle);
    logic [31:0] value;
    int release_cycle;
    value = reset_value(addr);
    release_cycle = soft_release_at(cycle);
    foreach (env.log.apb[i]) begin
      apb_access_t access;
      access = env.log.apb[i];
      if (access.cycle >= cycle) break;
      if (access.cycle < release_cycle || !access.write || access.slverr || access.addr != addr)
        continue;
      value = merge_write(value, access.data, access.strb, write_mask(addr));
    end
    return value;
  endfunction

  // Cycle of the last CTRL write that set RX_SRST before a cycle, or -1
  function automatic int soft_set_before(int cycle);
    logic [31:0] ctrl;
    int set_cycle;
    int release_cycle;
    ctrl = '0;
    set_cycle = -1;
    release_cycle = soft_release_at(cycle);
    foreach (env.log.apb[i]) begin
      apb_access_t access;
      logic [31:0] next;
      access = env.log.apb[i];
      if (access.cycle >= cycle) break;
      if (access.cycle < release_cycle || !access.write || access.slverr || access.addr != REG_CTRL)
        continue;
      next = merge_write(ctrl, access.data, access.strb, write_mask(REG_CTRL));
      if (next[CTRL_RX_SRST] && !ctrl[CTRL_RX_SRST]) set_cycle = access.cycle;
      ctrl = next;
    end
    return set_cycle;
  endfunction

  // Last cycle before another in which a write of one cleared an IRQ_STATUS bit, or the
  // block reset release
  function automatic int soft_irq_cleared(int irq_index, int cycle);
    int cleared;
    cleared = soft_release_at(cycle);
    foreach (env.log.apb[i]) begin
      apb_access_t access;
      access = env.log.apb[i];
      if (access.cycle >= cycle) break;
      if (access.cycle < cleared || !access.write || access.slverr || access.addr != REG_IRQ_STATUS)
        continue;
      if (access.strb[irq_index/8] && access.data[irq_index]) cleared = access.cycle;
    end
    return cleared;
  endfunction

  function automatic void soft_fail(int cycle, string what, string expected, string got);
    soft_wrong++;
    env.report.check(1'b0, $sformatf("cycle %0d, %s: expected %s, got %s", cycle, what, expected,
                                     got));
    if (soft_wrong <= 4) rx_env.scoreboard.record_failure(cycle, $sformatf("%s %s", what, expected),
                                                          got);
  endfunction

  // STATUS against the receive state that the specification gives for the cycle
  function automatic void soft_check_status(soft_record_t record);
    logic [31:0] value;
    logic [31:0] ctrl;
    logic [1:0] state;
    bit in_frame;
    int set_cycle;
    value = record.data;
    state = value[1:0];
    ctrl = soft_reg_at(REG_CTRL, record.cycle);
    if (ctrl[CTRL_RX_SRST]) begin
      set_cycle = soft_set_before(record.cycle);
      if (record.cycle < set_cycle + SOFT_STATUS_SETTLE) return;
      soft_checked++;
      if ((value & SOFT_STATUS_RECEIVE) != 0)
        soft_fail(record.cycle, "STATUS under RX_SRST", "receive fields zero", $sformatf("0x%08h",
                                                                                         value));
      return;
    end
    soft_checked++;
    in_frame = rx_env.feedback.in_frame_at(record.cycle);
    if (value[STATUS_IN_FRAME] != in_frame ||
        (in_frame && !(state inside {ALIGN_SYNC, ALIGN_LOSS})) ||
        (!in_frame && !(state inside {ALIGN_HUNT, ALIGN_PRESYNC})))
      soft_fail(record.cycle, "STATUS", in_frame ? "in frame, sync or loss" :
                "out of frame, hunt or presync", $sformatf("0x%08h", value));
    if (rx_env.predictor.aligner.lof_events.size() == 0 && value[STATUS_LOF])
      soft_fail(record.cycle, "STATUS.LOF", "0 without a loss of frame", "1");
  endfunction

  // IRQ_STATUS bits of the counted receive events, cleared by writes and rst_n
  function automatic logic [31:0] soft_irq_model(int cycle);
    logic [31:0] bits;
    bits = '0;
    foreach (SOFT_IRQ_BITS[i]) begin
      int b;
      int cleared;
      b = SOFT_IRQ_BITS[i];
      cleared = soft_irq_cleared(b, cycle);
      case (b)
        0: bits[b] = meet_irq_model(rx_env.predictor.uncorr, SHOW_FRAME_END, cleared, cycle);
        1: bits[b] = meet_irq_model(rx_env.predictor.deferred, SHOW_DEFERRED - MODEL_DEFERRED_LAG,
                                    cleared, cycle);
        5: bits[b] = meet_irq_model(rx_env.predictor.aligner.lof_events, SHOW_LOF, cleared, cycle);
        8: bits[b] = meet_irq_model(rx_env.predictor.bei, SHOW_BEI, cleared, cycle);
        10: bits[b] = soft_prbs_from >= 0 && meet_irq_model(prbs_checks, SHOW_PRBS, cleared, cycle);
        default: bits[b] = meet_irq_model(soft_no_events, 0, cleared, cycle);
      endcase
    end
    return bits;
  endfunction

  // Bits of IRQ_STATUS that a read checks: bit 10 only once the checker is known to be in use
  function automatic logic [31:0] soft_irq_checked(int cycle);
    logic [31:0] bits;
    bits = '0;
    foreach (SOFT_IRQ_BITS[i]) bits[SOFT_IRQ_BITS[i]] = 1'b1;
    if (soft_prbs_from >= 0 && soft_irq_cleared(10, cycle) <= soft_prbs_from) bits[10] = 1'b0;
    return bits;
  endfunction

  // Check every read against the models, then forget the accesses. The frame bits of
  // IRQ_STATUS are compared with the interrupt mark in the last read of a run only.
  function automatic void soft_check_records(irq_mark_t mark, bit final_read);
    foreach (soft_records[i]) begin
      soft_record_t record;
      logic [31:0] expected;
      record = soft_records[i];
      soft_checked++;
      if (record.slverr != !mapped(record.addr))
        soft_fail(record.cycle, $sformatf("pslverr of the %s at 0x%03h", ACCESS_NAMES[record.kind],
                                          record.addr), $sformatf("%0d", !mapped(record.addr)),
                  $sformatf("%0d", record.slverr));
      if (record.write) continue;
      if (!mapped(record.addr)) begin
        if (record.data != 0)
          soft_fail(record.cycle, $sformatf("read of 0x%03h", record.addr), "zero", $sformatf(
                    "0x%08h", record.data));
        continue;
      end
      case (record.addr)
        REG_ID: expected = ID_VALUE;
        REG_CTRL, REG_TX_CFG, REG_RX_CFG, REG_ALIGN_CFG, REG_LINE_CFG, REG_IRQ_MASK:
          expected = soft_reg_at(record.addr, record.cycle);
        REG_STATUS: begin
          soft_check_status(record);
          continue;
        end
        REG_IRQ_STATUS: begin
          logic [31:0] mask;
          logic [31:0] checked;
          checked = soft_irq_checked(record.cycle);
          expected = soft_irq_model(record.cycle);
          if (final_read && i == soft_records.size() - 1) begin
            checked |= IRQ_FRAME_BITS;
            expected |= expected_irq(mark) & IRQ_FRAME_BITS;
          end
          if ((record.data & checked) != (expected & checked))
            soft_fail(record.cycle, $sformatf("IRQ_STATUS bits 0x%03h", checked), $sformatf(
                      "0x%03h", expected & checked), $sformatf("0x%03h", record.data & checked));
          mask = soft_reg_at(REG_IRQ_MASK, record.cycle);
          if (record.irq != ((record.data & mask) != 0))
            soft_fail(record.cycle, $sformatf("irq with IRQ_STATUS 0x%03h and IRQ_MASK 0x%03h",
                                              record.data, mask), $sformatf(
                      "%0d", (record.data & mask) != 0), $sformatf("%0d", record.irq));
          continue;
        end
        default: continue;
      endcase
      if (record.data != expected)
        soft_fail(record.cycle, $sformatf("read of 0x%03h", record.addr), $sformatf("0x%08h",
                                                                                   expected),
                  $sformatf("0x%08h", record.data));
    end
    env.report.note($sformatf("cycle %0d: %0d accesses checked against the models, %0d wrong",
                              vif.cycle, soft_records.size(), soft_wrong));
    soft_records.delete();
  endfunction

  // Check that the model placed D(f, 319) of a frame offset cycles after a CTRL write, and that
  // the frame finished output exactly when the write left it the time to
  function automatic void soft_check_place(int write, int offset, bit flushed);
    bit started;
    bit finished;
    longint finish;
    finish = longint'(write + offset);
    started = 1'b0;
    finished = 1'b0;
    foreach (rx_env.predictor.frame_starts[i])
      if (rx_env.predictor.frame_starts[i] == finish - (FRAME_WORDS - 1)) started = 1'b1;
    foreach (rx_env.predictor.frame_ends[i])
      if (rx_env.predictor.frame_ends[i] == finish) finished = 1'b1;
    env.report.check(started && finished == (!flushed || offset <= 1), $sformatf(
                     "model: frame with D(f, 319) due in cycle %0d, write in %0d: started %0d, finished %0d",
                     finish, write, started, finished));
    if (started && flushed) soft_placed[offset-OFFSET_FIRST]++;
  endfunction

  // Completion cycle of an access that puts D(f, 319) of a coming output frame offset cycles
  // after it, and the setup phase of the first access lead cycles before that
  function automatic int soft_place(int offset, int lead);
    int finish;
    finish = int'(rx_env.predictor.frame_starts[$]) + FRAME_WORDS - 1;
    while (finish - offset - lead < vif.cycle + 4) finish += FRAME_WORDS;
    return finish - offset;
  endfunction

  // Run accesses with one of them completing in a chosen cycle
  task automatic soft_run_at(srst_plan_t plan[$], int anchor, int write);
    int cycles[$];
    soft_run(plan, write - soft_lead(plan, anchor), cycles);
    env.report.check(cycles[anchor] == write, $sformatf(
                     "%s completed in cycle %0d, planned for %0d", ACCESS_NAMES[plan[anchor].kind],
                     cycles[anchor], write));
  endtask

  // Drop the GCC bytes that a reset flushed, as the other reset tests do, once it acts
  task automatic soft_flush_gcc_after(int write);
    if (vif.cycle < write + 4) wait_until_cycle(write + 4);
    flush_gcc_expectations(1'b1);
  endtask

  // Set RX_SRST in a cycle placed against a frame end, with accesses around the write
  task automatic soft_set(int offset, int leading, int trailing, output int write);
    srst_plan_t plan[$];
    soft_draw_some(plan, leading, 1'b0);
    plan.push_back(soft_draw(1'b0, ACCESS_CTRL_SET));
    soft_draw_some(plan, trailing, 1'b1);
    write = soft_place(offset, soft_lead(plan, leading));
    soft_run_at(plan, leading, write);
    soft_flush_gcc_after(write);
    env.report.note($sformatf("cycle %0d: RX_SRST set, D(f, 319) due in %0d", write, write + offset));
  endtask

  // Clear RX_SRST no earlier than a cycle, with the first access after it in the cycle after
  // the write, as the next setup phase. The first access may set RX_SRST again, which is then
  // held and cleared once more.
  task automatic soft_clear(int due, int leading, int trailing);
    bit allow_set;
    allow_set = 1'b1;
    forever begin
      srst_plan_t plan[$];
      int cycles[$];
      int lead;
      int release_cycle;
      bit again;
      soft_draw_some(plan, leading, 1'b1);
      plan.push_back(soft_draw(1'b1, ACCESS_CTRL_CLEAR));
      plan.push_back(soft_draw(1'b0, -1, 0, allow_set));
      again = plan[$].kind == ACCESS_CTRL_SET;
      soft_draw_some(plan, trailing, again);
      lead = soft_lead(plan, leading);
      if (due - lead < vif.cycle + 2) due = vif.cycle + 2 + lead;
      soft_run(plan, due - lead, cycles);
      release_cycle = cycles[leading];
      soft_first_kinds[plan[leading+1].kind]++;
      env.report.check(release_cycle == due && cycles[leading+1] == release_cycle + 2, $sformatf(
                       "RX_SRST cleared in cycle %0d, planned for %0d, first access after it completed in %0d",
                       release_cycle, due, cycles[leading+1]));
      env.report.note($sformatf("cycle %0d: RX_SRST cleared, %s set up in cycle %0d", release_cycle,
                                ACCESS_NAMES[plan[leading+1].kind], release_cycle + 1));
      if (!again) return;
      soft_flush_gcc_after(cycles[leading+1]);
      env.report.note($sformatf("cycle %0d: RX_SRST set again by the first access", cycles[leading+1]));
      due = cycles[leading+1] + REPEAT_HOLD_MIN + line_random.below(REPEAT_HOLD_MAX - REPEAT_HOLD_MIN);
      allow_set = 1'b0;
    end
  endtask

  // Accesses that change no RX_SRST, around a CTRL write placed against a frame end
  task automatic soft_burst_running(int srst_bit);
    srst_plan_t plan[$];
    int write;
    int anchor;
    if (soft_step.randomize() == 0) env.abort("soft reset step constraints failed");
    soft_draw_some(plan, soft_step.leading, 1'b0);
    anchor = plan.size();
    plan.push_back(soft_draw(1'b0, ACCESS_CTRL_MASKED, -1, 1'b0, srst_bit));
    soft_draw_some(plan, soft_step.trailing, 1'b0);
    write = soft_place(soft_step.offset, soft_lead(plan, anchor));
    soft_run_at(plan, anchor, write);
    env.report.note($sformatf("cycle %0d: CTRL written without byte 0, RX_SRST bit %0d, D(f, 319) due in %0d",
                              write, srst_bit, write + soft_step.offset));
    env.wait_cycles(4);
    soft_check_place(write, soft_step.offset, 1'b0);
  endtask

  // Accesses that change no RX_SRST while it holds
  task automatic soft_burst_held(int srst_bit);
    srst_plan_t plan[$];
    int cycles[$];
    soft_draw_some(plan, line_random.below(SOFT_BURST_MAX), 1'b1);
    plan.push_back(soft_draw(1'b1, ACCESS_CTRL_MASKED, -1, 1'b0, srst_bit));
    soft_draw_some(plan, SOFT_BURST_MIN + line_random.below(SOFT_BURST_MAX - SOFT_BURST_MIN), 1'b1);
    soft_run(plan, vif.cycle + 2 + line_random.below(8), cycles);
    env.report.note($sformatf("cycle %0d: %0d accesses under RX_SRST, CTRL written without byte 0 and RX_SRST bit %0d",
                              cycles[0], plan.size(), srst_bit));
  endtask

  // Lock with squares on the transmitted frames and the PRBS checker counting the line
  task automatic soft_start(int w, bit prbs, output irq_mark_t mark);
    soft_access = new(seed * 3 + 1);
    soft_step = new(seed * 5 + 2);
    soft_damage = new(seed * 7 + 3, SOFT_DAMAGE_FRAMES);
    soft_records.delete();
    soft_releases = '{env.log.reset_release};
    soft_prbs_from = -1;
    soft_wrong = 0;
    soft_checked = 0;
    foreach (soft_placed[i]) soft_placed[i] = 0;
    foreach (soft_first_kinds[i]) soft_first_kinds[i] = 0;
    foreach (soft_masked[i]) soft_masked[i] = 0;
    if (soft_damage.randomize() == 0) env.abort("soft reset damage constraints failed");
    foreach (soft_damage.bursts[i])
      line.add_row_burst(soft_damage.bursts[i].frame_counter, soft_damage.bursts[i].row,
                         soft_damage.bursts[i].column, soft_damage.bursts[i].length);
    env.report.note($sformatf("squares of %0d bits in %0d%% of the transmit frames, %0d in each",
                              SQUARE_SIDE, soft_damage.percent, soft_damage.squares));
    fork
      check_prbs_stream();
    join_none
    soft_access.window = w;
    soft_access.chan = rx_env.scenario.chan;
    start_line_run(rx_env.scenario, w, prbs ? 32'h1 << LINE_PRBS_CHK : 32'h0, 32'd100);
    mark = irq_mark_now();
    wait_output_frames(2, 12 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();

    // The checker is in use from the boundary after the LINE_CFG write, so its count is
    // compared from the first read after an output frame
    if (prbs) begin
      rx_env.read_counter(REG_PRBS_ERR);
      soft_prbs_from = last_access();
      soft_access.prbs_on = 1'b1;
    end
  endtask

  // Let the output run out and compare the ports, counters, interrupts and reads
  task automatic soft_finish(irq_mark_t mark);
    srst_plan_t plan[$];
    int cycles[$];
    set_error_ratio(0.0);
    wait_output_frames(2, 12 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    if (soft_prbs_from >= 0) rx_env.read_counter(REG_PRBS_ERR);

    // Read IRQ_STATUS once more, with irq
    plan.push_back(soft_draw(env.ctrl[CTRL_RX_SRST], ACCESS_REGISTER_READ));
    plan[0].addr = REG_IRQ_STATUS;
    soft_run(plan, vif.cycle + 2, cycles);
    env.client.enabled = 1'b0;
    env.gcc.enabled = 1'b0;
    env.gcc_sink.ready_percent = 100;
    env.wait_cycles(2 * FRAME_WORDS);
    env.scoreboard.check_feedback_only(vif.cycle - 1);
    soft_check_records(mark, 1'b1);
    rx_env.predicting = 1'b0;
    rx_env.check_ports();
    rx_env.check_counters();
    if (soft_prbs_from >= 0)
      rx_env.check_counter("PRBS_ERR", REG_PRBS_ERR, prbs_checks, SHOW_PRBS);
    soft_note_total("UNCORR", REG_UNCORR, rx_env.predictor.uncorr, SHOW_FRAME_END);
    soft_note_total("RX_FRAMES", REG_RX_FRAMES, rx_env.predictor.frames_out, SHOW_FRAME_END);
    soft_note_total("BEI_ACC", REG_BEI_ACC, rx_env.predictor.bei, SHOW_BEI);
    env.report.check(soft_checked > 0 && soft_wrong == 0, $sformatf(
                     "%0d of %0d access checks differ from the models", soft_wrong, soft_checked));
    env.report.check(rule_errors == 0, $sformatf("%0d port rule violations around the resets",
                                                 rule_errors));
    env.report.check(block_rule_errors == 0, $sformatf(
                     "%0d receive port offers while rst_n held the block", block_rule_errors));
    env.report.check(env.log.reset_port_errors == 0, "handshake signal high during rst_n");
    env.report.note($sformatf("first accesses after a release:%s", soft_kind_list(soft_first_kinds)));
    env.report.note($sformatf("access coverage %.1f%%", soft_access.access_cg.get_inst_coverage()));
    if (soft_step.step != 0)
      env.report.note($sformatf("step coverage %.1f%%", soft_step.step_cg.get_inst_coverage()));
  endtask

  // Total of the reads of a counter since the last block reset beside the model
  function automatic void soft_note_total(string name, logic [11:0] addr,
                                          const ref count_step_t steps[$], input int show);
    int first;
    int last;
    first = rx_env.counter_cycles[addr][0];
    last = rx_env.counter_cycles[addr][rx_env.counter_cycles[addr].size()-1];
    env.report.note($sformatf("%s read %0d from cycle %0d to %0d, model %0d", name,
                              read_total(addr), first, last,
                              acf_tb_rx_env::sum_between(steps, first - show, last - show)));
  endfunction

  function automatic string soft_kind_list(int counts[ACCESS_KINDS]);
    string text;
    text = "";
    foreach (counts[k]) if (counts[k] != 0) text = {text, $sformatf(" %s %0d", ACCESS_NAMES[k], counts[k])};
    return text;
  endfunction

  // One set and clear of RX_SRST, with D(f, 319) at an offset from the setting write
  task automatic soft_frame_end_step(int forced_offset);
    int write;
    int locks;
    if (soft_step.randomize() with {offset == forced_offset;} == 0)
      env.abort("soft reset step constraints failed");
    env.report.note(soft_step.describe());
    locks = rx_env.predictor.aligner.sync_cycles.size();
    soft_set(soft_step.offset, soft_step.leading, soft_step.trailing, write);
    soft_clear(write + soft_step.hold, soft_step.clear_leading, soft_step.clear_trailing);
    soft_check_place(write, soft_step.offset, 1'b1);

    // Lock again and let the output settle into whole frames
    wait_model_lock(locks, 8 * FRAME_WORDS);
    wait_output_frames(soft_step.settle_frames, (SOFT_W + 8) * FRAME_WORDS);
  endtask

  // RX_SRST set with every frame end offset from -1 to 2 and cleared again, with the accesses
  // around both writes at random spacing
  task automatic test_soft_frame_end();
    int offsets[$];
    irq_mark_t mark;
    watchdog_cycles = 100 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == SOFT_W;
          ratio_code inside {[1 : 2]};
          burst_length == 0;
          gcc_overflow == 0;
          gcc_valid_percent >= 40;
          gcc_ready_percent >= 80;
        } == 0)
      env.abort("scenario constraints failed");
    soft_start(SOFT_W, 1'b1, mark);

    // Every offset once in a drawn order, then drawn ones
    for (int k = OFFSET_FIRST; k <= OFFSET_LAST; k++) offsets.push_back(k);
    for (int i = offsets.size() - 1; i > 0; i--) begin
      int j;
      int kept;
      j = line_random.below(i + 1);
      kept = offsets[i];
      offsets[i] = offsets[j];
      offsets[j] = kept;
    end
    while (offsets.size() < SOFT_FRAME_END_STEPS)
      offsets.push_back(OFFSET_FIRST + line_random.below(OFFSETS));
    foreach (offsets[i]) soft_frame_end_step(offsets[i]);
    soft_finish(mark);
    foreach (soft_placed[i])
      env.report.check(soft_placed[i] > 0, $sformatf("no RX_SRST with D(f, 319) = c + %0d",
                                                     i + OFFSET_FIRST));
  endtask

  // Writes of CTRL without the byte of RX_SRST and of other registers with its bit position
  // set, while the receive path runs and while RX_SRST holds it
  task automatic test_soft_strobe();
    int write;
    int locks;
    irq_mark_t mark;
    int window;
    window = 2 + line_random.below(2);
    watchdog_cycles = 100 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code inside {[1 : 2]};
          burst_length == 0;
          gcc_overflow == 0;
          gcc_valid_percent >= 40;
          gcc_ready_percent >= 80;
        } == 0)
      env.abort("scenario constraints failed");
    soft_start(window, 1'b1, mark);
    for (int round = 0; round < SOFT_STROBE_CYCLES; round++) begin
      for (int b = 0; b < SOFT_RUN_BURSTS; b++) soft_burst_running(b % 2);
      if (soft_step.randomize() == 0) env.abort("soft reset step constraints failed");
      locks = rx_env.predictor.aligner.sync_cycles.size();
      soft_set(soft_step.offset, soft_step.leading, soft_step.trailing, write);
      for (int b = 0; b < SOFT_HELD_BURSTS; b++) soft_burst_held(b % 2);
      soft_clear(vif.cycle + 20, soft_step.clear_leading, soft_step.clear_trailing);
      soft_check_place(write, soft_step.offset, 1'b1);
      wait_model_lock(locks, 8 * FRAME_WORDS);
      wait_output_frames(1, (window + 8) * FRAME_WORDS);
    end
    for (int b = 0; b < SOFT_RUN_BURSTS; b++) soft_burst_running(b % 2);
    soft_finish(mark);
    foreach (soft_masked[i])
      env.report.check(soft_masked[i] > 0, $sformatf(
                       "no CTRL write without byte 0 with RX_SRST %0d and its data bit %0d",
                       i / 2, i % 2));
    env.report.note($sformatf("CTRL writes without byte 0 by RX_SRST and data bit: 00 %0d, 01 %0d, 10 %0d, 11 %0d",
                              soft_masked[0], soft_masked[1], soft_masked[2], soft_masked[3]));
  endtask

  // Count the receive counters afresh after rst_n. Nothing is counted while the path is
  // held, so every read up to the first clear is zero.
  task automatic soft_restart(output irq_mark_t mark);
    flush_gcc_expectations(1'b0);
    env.ctrl = soft_reg_at(REG_CTRL, vif.cycle + 1);
    mark = irq_mark_now();
    rx_env.read_counters();
    foreach (rx_env.counter_reads[addr])
      foreach (rx_env.counter_reads[addr][i])
        env.report.check(rx_env.counter_reads[addr][i] == 0, $sformatf(
                         "counter 0x%03h reads %0d in cycle %0d after rst_n", addr,
                         rx_env.counter_reads[addr][i], rx_env.counter_cycles[addr][i]));
  endtask

  // A CTRL write that sets RX_SRST and waits through rst_n, or is set up as the block leaves
  // it, then the receive path held until a later write clears RX_SRST
  task automatic soft_rst_n_case(int placement, inout irq_mark_t mark);
    srst_plan_t plan[$];
    int cycles[$];
    int length;
    int start;
    int release_cycle;
    int setup;
    int locks;
    int frame_zero;
    logic [31:0] status;

    // Close the counts and reads so far, which rst_n clears
    wait_output_phase(150);
    rx_env.read_counters();
    rx_env.check_counters();
    soft_check_records(mark, 1'b0);
    rx_env.counter_reads.delete();
    rx_env.counter_cycles.delete();

    // Place the setup phase against the release R, three cycles after rst_n rises
    length = SOFT_BLOCK_RESET_MIN + line_random.below(SOFT_BLOCK_RESET_MAX - SOFT_BLOCK_RESET_MIN + 1);
    plan.push_back(soft_draw(1'b0, ACCESS_CTRL_SET));
    plan.push_back(soft_draw(1'b1, ACCESS_CTRL_READ, 0));
    soft_draw_some(plan, line_random.below(4), 1'b1);
    locks = rx_env.predictor.aligner.sync_cycles.size();
    @(posedge vif.clk);
    start = vif.cycle;
    release_cycle = start + length + RESET_RELEASE_CYCLES;
    case (placement)
      SOFT_SETUP_IN_RESET: setup = start + 1 + line_random.below(length - 2);
      SOFT_SETUP_BEFORE_RELEASE: setup = release_cycle - 1;
      default: setup = release_cycle;
    endcase
    fork
      env.clock_reset.reset(length);
      soft_run(plan, setup, cycles);
    join
    env.report.note($sformatf("rst_n low for %0d cycles, block out of reset in cycle %0d, RX_SRST written with its %s in cycle %0d, completed in %0d",
                              length, env.log.reset_release, SOFT_SETUP_NAMES[placement], setup,
                              cycles[0]));
    env.report.check(env.log.reset_release == release_cycle, $sformatf(
                     "block out of reset in cycle %0d, planned for %0d", env.log.reset_release,
                     release_cycle));
    env.report.check(cycles[0] == (placement == SOFT_SETUP_AT_RELEASE ? release_cycle + 1 : release_cycle),
                     $sformatf("CTRL write with its %s completed in cycle %0d, R is %0d",
                               SOFT_SETUP_NAMES[placement], cycles[0], release_cycle));
    soft_releases.push_back(env.log.reset_release);
    soft_restart(mark);

    // Hold the path over three markers, with the window set again and accesses that change
    // no RX_SRST. No CTRL write carries RX_SRST one here, so that a lost write shows.
    soft_access.allow_keep = 1'b0;
    env.apb.write(REG_RX_CFG, 32'(SOFT_W));
    wait_frame_zero();
    line_t0 = env.log.t0_online;
    frame_zero = line_t0;
    for (int b = 0; b < 2; b++) soft_burst_held(b % 2);
    wait_until_cycle(frame_zero + SOFT_HELD_FRAMES * FRAME_WORDS + line_random.below(FRAME_WORDS));
    env.apb.read(REG_STATUS, status);
    env.report.check(status[1:0] == ALIGN_HUNT && !status[STATUS_IN_FRAME], $sformatf(
                     "cycle %0d: STATUS 0x%08h %0d frames after rst_n with RX_SRST set, expected hunt",
                     last_access(), status, SOFT_HELD_FRAMES));
    env.report.check(rx_env.predictor.aligner.sync_cycles.size() == locks, $sformatf(
                     "model: %0d locks while RX_SRST held the path after rst_n",
                     rx_env.predictor.aligner.sync_cycles.size() - locks));

    // Clear, lock and deliver
    soft_access.allow_keep = 1'b1;
    soft_clear(vif.cycle + 20, line_random.below(4), 1 + line_random.below(4));
    wait_model_lock(locks, 8 * FRAME_WORDS);
    wait_output_frames(2, (SOFT_W + 8) * FRAME_WORDS);
  endtask

  // RX_SRST written by an access that waits through rst_n, or is set up in R - 1 or in R
  task automatic test_soft_rst_n();
    int order[$];
    irq_mark_t mark;
    watchdog_cycles = 100 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == SOFT_W;
          ratio_code inside {[1 : 2]};
          burst_length == 0;
          gcc_overflow == 0;
          chan == CHAN_1X400;
          gcc_valid_percent >= 40;
          gcc_ready_percent >= 80;
        } == 0)
      env.abort("scenario constraints failed");
    soft_start(SOFT_W, 1'b0, mark);
    order = '{SOFT_SETUP_IN_RESET, SOFT_SETUP_BEFORE_RELEASE, SOFT_SETUP_AT_RELEASE};
    for (int i = order.size() - 1; i > 0; i--) begin
      int j;
      int kept;
      j = line_random.below(i + 1);
      kept = order[i];
      order[i] = order[j];
      order[j] = kept;
    end
    foreach (order[i]) soft_rst_n_case(order[i], mark);
    soft_finish(mark);
  endtask

  // Run a soft reset test by name, returning zero for an unknown name
  task automatic run_soft_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "rs_srst_frame_end": test_soft_frame_end();
      "rs_srst_strobe": test_soft_strobe();
      "rs_srst_rst_n": test_soft_rst_n();
      default: found = 1'b0;
    endcase
  endtask
