// Line, defect and reset tests of the top-level testbench

  localparam int RESET_TEST_W = 3;
  localparam int PRE_FEC_EARLY_FRAME = 32;
  localparam int PRE_FEC_READ_FRAME = 66;
  localparam int PRE_FEC_LAST_FRAME = 72;
  localparam int TX_SETTING_LEAD = 12;
  localparam string IRQ_NAMES[11] = '{
      "UNCORR", "DEFER", "UNDERRUN", "TX_DROP", "GCC_DROP", "LOF", "LOMF", "BDI", "BEI",
      "MODE_MISMATCH", "PRBS_ERR"
  };
  localparam string RESET_NAMES[8] = '{
      "CTRL", "TX_CFG", "RX_CFG", "ALIGN_CFG", "LINE_CFG", "ERR_GAP", "ERR_BURST", "IRQ_MASK"
  };

  typedef struct {
    longint cycle;
    int frames;
  } irq_mark_t;

  // Register header values, read through the C header
  logic [11:0] reg_ctrl;
  logic [11:0] reg_tx_cfg;
  logic [11:0] reg_rx_cfg;
  logic [11:0] reg_line_cfg;
  logic [11:0] reg_err_gap;
  logic [11:0] reg_irq_status;
  logic [11:0] reg_irq_mask;
  logic [11:0] reg_status;
  logic [11:0] reg_pre_fec;
  int status_lof;
  int status_in_frame;
  int status_tx_chan;
  int status_tx_announcing;
  int status_lomf;
  int status_rx_bdi;
  int pre_fec_run;
  int irq_bit[string];
  logic [31:0] irq_receive_mask;
  logic [31:0] irq_all_mask;

  // Port rule counts
  int rule_errors;
  int rule_reported;
  int m_gcc_taken[$];
  bit gcc_pending;
  logic [7:0] gcc_pending_data;
  int line_t0;
  int line_origin;
  count_step_t prbs_checks[$];
  client_beat_t out_words[$];
  int client_valid_in_rx_srst;
  int client_ready_in_rx_srst;
  bit out_users[$];
  bit bei_watch_done;

  // Look a symbol up in the register header
  function automatic int unsigned header(string name);
    int unsigned value;
    if (acf_regs_lookup(name, value) == 0) begin
      env.report.check(1'b0, $sformatf("register header lacks %s", name));
      return 0;
    end
    return value;
  endfunction

  function automatic void read_header();
    reg_ctrl = 12'(header("ACF_CTRL_OFFSET"));
    reg_tx_cfg = 12'(header("ACF_TX_CFG_OFFSET"));
    reg_rx_cfg = 12'(header("ACF_RX_CFG_OFFSET"));
    reg_line_cfg = 12'(header("ACF_LINE_CFG_OFFSET"));
    reg_err_gap = 12'(header("ACF_ERR_GAP_OFFSET"));
    reg_irq_status = 12'(header("ACF_IRQ_STATUS_OFFSET"));
    reg_irq_mask = 12'(header("ACF_IRQ_MASK_OFFSET"));
    reg_status = 12'(header("ACF_STATUS_OFFSET"));
    reg_pre_fec = 12'(header("ACF_PRE_FEC_OFFSET"));
    status_lof = int'(header("ACF_STATUS_LOF_SHIFT"));
    status_in_frame = int'(header("ACF_STATUS_IN_FRAME_SHIFT"));
    status_tx_chan = int'(header("ACF_STATUS_TX_CHAN_SHIFT"));
    status_tx_announcing = int'(header("ACF_STATUS_TX_ANNOUNCING_SHIFT"));
    status_lomf = int'(header("ACF_STATUS_LOMF_SHIFT"));
    status_rx_bdi = int'(header("ACF_STATUS_RX_BDI_SHIFT"));
    pre_fec_run = int'(header("ACF_PRE_FEC_RUN_FRAMES"));
    foreach (IRQ_NAMES[i]) irq_bit[IRQ_NAMES[i]] = int'(header({"ACF_IRQ_", IRQ_NAMES[i], "_BIT"}));
    irq_all_mask = header("ACF_IRQ_ALL_MASK");

    // Fill words and transmit drops are not modelled here
    irq_receive_mask = irq_all_mask & ~(32'h1 << irq_bit["UNDERRUN"]) & ~(32'h1 << irq_bit["TX_DROP"]);
  endfunction

  function automatic void rule_fail(string what);
    rule_errors++;
    if (rule_reported++ < REPORT_LIMIT) $display("tb_top: FAIL %s", what);
  endfunction

  // Register value in force in a cycle, counted from the last block reset
  function automatic logic [31:0] ctrl_in(int cycle);
    return rx_env.reg_before(REG_CTRL, cycle);
  endfunction

  // Check the port rules of the soft resets and of rst_n at every rising edge
  task automatic watch_reset_rules();
    logic [31:0] ctrl_now;
    logic [31:0] ctrl_before;
    logic [31:0] ctrl_two_before;
    bit reset_low_seen;
    ctrl_before = '0;
    ctrl_two_before = '0;
    reset_low_seen = 1'b0;
    gcc_pending = 1'b0;
    forever begin
      int cycle;
      bit released;
      bit line_loop;
      logic [31:0] line_cfg_now;
      @(posedge vif.clk);
      cycle = vif.cycle;

      // Quiet ports and irq under rst_n
      if (vif.rst_n !== 1'b1) begin
        if (reset_low_seen && (vif.pready !== 1'b0 || vif.irq !== 1'b0))
          rule_fail($sformatf("cycle %0d with rst_n low: pready %b irq %b", cycle, vif.pready,
                              vif.irq));
        reset_low_seen = 1'b1;
        gcc_pending = 1'b0;
        ctrl_before = '0;
        ctrl_two_before = '0;
        continue;
      end
      released = cycle >= env.log.reset_release;
      if (!released) begin
        if (vif.pready !== 1'b0 || vif.s_client_tready !== 1'b0 || vif.s_gcc_tready !== 1'b0)
          rule_fail($sformatf(
                    "cycle %0d, block in reset until %0d: pready %b s_client_tready %b s_gcc_tready %b",
                    cycle, env.log.reset_release, vif.pready, vif.s_client_tready,
                    vif.s_gcc_tready));
        gcc_pending = 1'b0;
        continue;
      end

      // Transmit handshakes only from the cycle after the block leaves reset
      if (reset_low_seen && cycle < env.log.reset_release + 1 &&
          (vif.s_client_tready !== 1'b0 || vif.s_gcc_tready !== 1'b0))
        rule_fail($sformatf("cycle %0d, %0d after the block left reset: s_client_tready %b s_gcc_tready %b",
                            cycle, cycle - env.log.reset_release, vif.s_client_tready,
                            vif.s_gcc_tready));
      if (reset_low_seen && cycle == env.log.reset_release + 1 &&
          (vif.s_client_tready !== 1'b1 || vif.s_gcc_tready !== 1'b1))
        rule_fail($sformatf("cycle %0d, first cycle after the block left reset: s_client_tready %b s_gcc_tready %b, expected high",
                            cycle, vif.s_client_tready, vif.s_gcc_tready));

      ctrl_now = ctrl_in(cycle);
      line_cfg_now = rx_env.reg_before(REG_LINE_CFG, cycle);
      line_loop = line_cfg_now[LINE_LOOPBACK];

      // Receive soft reset and the cycle after it
      if (ctrl_now[CTRL_RX_SRST]) begin
        if (vif.s_client_tvalid === 1'b1) client_valid_in_rx_srst++;
        if (vif.s_client_tready === 1'b1) client_ready_in_rx_srst++;
      end
      if (ctrl_now[CTRL_RX_SRST] || ctrl_before[CTRL_RX_SRST]) begin
        if (vif.m_client_tvalid !== 1'b0)
          rule_fail($sformatf("cycle %0d under RX_SRST: m_client_tvalid %b", cycle,
                              vif.m_client_tvalid));
        if (vif.m_gcc_tvalid === 1'b1 && !gcc_pending)
          rule_fail($sformatf("cycle %0d under RX_SRST: new byte %02h offered on m_gcc", cycle,
                              vif.m_gcc_tdata));
      end

      // A byte offered on m_gcc stays until taken
      if (gcc_pending && (vif.m_gcc_tvalid !== 1'b1 || vif.m_gcc_tdata !== gcc_pending_data))
        rule_fail($sformatf("cycle %0d: m_gcc byte %02h withdrawn before it was taken (tvalid %b data %02h)",
                            cycle, gcc_pending_data, vif.m_gcc_tvalid, vif.m_gcc_tdata));
      if (vif.m_gcc_tvalid === 1'b1 && vif.m_gcc_tready === 1'b1) m_gcc_taken.push_back(cycle);
      gcc_pending = vif.m_gcc_tvalid === 1'b1 && vif.m_gcc_tready !== 1'b1;
      gcc_pending_data = vif.m_gcc_tdata;

      // Transmit soft reset, up to the cycle after its release
      if (ctrl_now[CTRL_TX_SRST] || ctrl_before[CTRL_TX_SRST]) begin
        if (vif.s_client_tready !== 1'b0 || vif.s_gcc_tready !== 1'b0)
          rule_fail($sformatf("cycle %0d under TX_SRST: s_client_tready %b s_gcc_tready %b", cycle,
                              vif.s_client_tready, vif.s_gcc_tready));
      end
      if (ctrl_now[CTRL_TX_SRST] && !line_loop && vif.tx_line_data !== '0)
        rule_fail($sformatf("cycle %0d under TX_SRST: tx_line_data not zero (%0d ones)", cycle,
                            $countones(vif.tx_line_data)));
      if (ctrl_two_before[CTRL_TX_SRST] && !ctrl_before[CTRL_TX_SRST] && !ctrl_now[CTRL_TX_SRST] &&
          (vif.s_client_tready !== 1'b1 || vif.s_gcc_tready !== 1'b1))
        rule_fail($sformatf("cycle %0d, second cycle after TX_SRST: s_client_tready %b s_gcc_tready %b, expected high",
                            cycle, vif.s_client_tready, vif.s_gcc_tready));
      ctrl_two_before = ctrl_before;
      ctrl_before = ctrl_now;
    end
  endtask

  // Write CTRL, act on the edge that completes it, then run a read in the next access
  task automatic ctrl_write_read(logic [31:0] value, int sink_ready, logic [11:0] read_addr,
                                 output int write_cycle, output logic [31:0] rdata,
                                 output int read_cycle);
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = 1'b1;
    vif.paddr = reg_ctrl;
    vif.pwdata = value;
    vif.pstrb = 4'hF;
    vif.pprot = 3'b000;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    @(posedge vif.clk);
    write_cycle = vif.cycle;
    if (sink_ready >= 0) env.gcc_sink.ready_percent = sink_ready;
    env.report.check(vif.pready === 1'b1 && vif.pslverr === 1'b0, $sformatf(
                     "cycle %0d: CTRL write with pready %b pslverr %b", write_cycle, vif.pready,
                     vif.pslverr));
    env.log.apb.push_back('{cycle: write_cycle, addr: reg_ctrl, data: value, strb: 4'hF,
                           write: 1'b1, slverr: 1'b0});
    env.ctrl = value;

    // Read in the access that follows at once
    @(negedge vif.clk);
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = read_addr;
    vif.pwdata = '0;
    vif.pstrb = '0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    @(posedge vif.clk);
    read_cycle = vif.cycle;
    rdata = vif.prdata;
    env.report.check(vif.pready === 1'b1 && vif.pslverr === 1'b0, $sformatf(
                     "cycle %0d: read of 0x%03h right after CTRL with pready %b pslverr %b",
                     read_cycle, read_addr, vif.pready, vif.pslverr));
    env.log.apb.push_back('{cycle: read_cycle, addr: read_addr, data: rdata, strb: 4'h0,
                           write: 1'b0, slverr: 1'b0});
    @(negedge vif.clk);
    env.apb.idle();
  endtask

  function automatic bit taken_in(int cycle);
    foreach (m_gcc_taken[i]) if (m_gcc_taken[i] == cycle) return 1'b1;
    return 1'b0;
  endfunction

  // Wait for frame 0 on tx_line_data after a reset
  task automatic wait_frame_zero();
    int stop;
    stop = vif.cycle + 4 * FRAME_WORDS;
    while (env.log.t0_online < 0 && vif.cycle < stop) @(posedge vif.clk);
    if (env.log.t0_online < 0) env.abort("no frame 0 on tx_line_data after the reset");
  endtask

  // Drop the expected GCC bytes that a reset flushed, keeping the byte held on m_gcc
  function automatic void flush_gcc_expectations(bit keep_held);
    gcc_expect_t held;
    bit keep;
    keep = keep_held && vif.m_gcc_tvalid === 1'b1 && rx_env.predictor.gcc.size() != 0;
    if (keep) held = rx_env.predictor.gcc[0];
    rx_env.predictor.gcc.delete();
    if (keep) rx_env.predictor.gcc.push_back(held);
    env.report.note($sformatf("cycle %0d: GCC expectations flushed, %0d byte kept", vif.cycle, keep));
  endfunction

  // First transmit frame that a setting write completed in a cycle reaches
  function automatic int first_frame_of(int cycle);
    return (cycle - line_t0 + TX_SETTING_LEAD) / FRAME_WORDS + 1;
  endfunction

  // Lock the receiver with error insertion set up while the transmitter is in reset
  task automatic start_line_run(acf_tb_scenario step, int w, logic [31:0] line_cfg,
                                logic [31:0] gap);
    env.tx_reset(1'b1);
    rx_reset(1'b1);
    env.apb.write(reg_rx_cfg, 32'(w));
    env.apb.write(REG_ALIGN_CFG, ALIGN_CFG_RESET);
    env.apb.write(reg_line_cfg, 32'h0);
    env.apb.write(reg_irq_status, 32'hFFFF_FFFF);
    line.channel.offset = step.offset;
    line.keep_words = 1'b1;
    apply_scenario(step);
    set_dests(step.chan);
    rx_env.predicting = 1'b1;
    rx_reset(1'b0);
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.tx_start(2'(step.chan));
    line_t0 = env.log.t0_online;

    // Set the line after frame 0, so that frame 0 is found on tx_line_data
    env.wait_phase(150);
    env.apb.write(reg_err_gap, gap);
    env.apb.write(reg_line_cfg, line_cfg);
    line_origin = first_frame_of(last_access());
    env.report.note($sformatf("line settings from transmit frame %0d", line_origin));
    rx_env.read_counters();
    rx_env.scoreboard.latency_w = w;
  endtask

  // Interrupt bits that the model expects from the receive events after a mark
  function automatic logic [31:0] expected_irq(irq_mark_t mark);
    logic [31:0] bits;
    acf_rx_predictor model;
    bit last_bdi;
    bit last_lomf;
    model = rx_env.predictor;
    bits = '0;
    foreach (model.uncorr[i])
      if (model.uncorr[i].cycle > mark.cycle && model.uncorr[i].amount != 0) bits[irq_bit["UNCORR"]] = 1'b1;
    foreach (model.deferred[i])
      if (model.deferred[i].cycle > mark.cycle && model.deferred[i].amount != 0) bits[irq_bit["DEFER"]] = 1'b1;
    foreach (model.aligner.lof_events[i])
      if (model.aligner.lof_events[i].cycle > mark.cycle && model.aligner.lof_events[i].amount != 0)
        bits[irq_bit["LOF"]] = 1'b1;
    foreach (model.bei[i])
      if (model.bei[i].cycle > mark.cycle && model.bei[i].amount != 0) bits[irq_bit["BEI"]] = 1'b1;
    last_bdi = 1'b0;
    last_lomf = 1'b0;
    foreach (model.model.deframer.frames[k]) begin
      frame_record_t record;
      record = model.model.deframer.frames[k];
      if (k >= mark.frames) begin
        if (record.bdi && !last_bdi) bits[irq_bit["BDI"]] = 1'b1;
        if (record.lomf && !last_lomf) bits[irq_bit["LOMF"]] = 1'b1;
        if (record.mode_mismatch) bits[irq_bit["MODE_MISMATCH"]] = 1'b1;
      end
      last_bdi = record.bdi;
      last_lomf = record.lomf;
    end
    return bits;
  endfunction

  function automatic irq_mark_t irq_mark_now();
    irq_mark_t mark;
    mark.cycle = vif.cycle;
    mark.frames = int'(rx_env.predictor.model.deframer.frames.size());
    return mark;
  endfunction

  // Restart the expectations after rst_n and require every counter at zero
  task automatic restart_after_rst_n(output irq_mark_t mark);
    flush_gcc_expectations(1'b0);
    env.ctrl = '0;
    set_dests(CHAN_1X400);
    mark = irq_mark_now();
    rx_env.check_counters();
    rx_env.counter_reads.delete();
    rx_env.counter_cycles.delete();
    rx_env.read_counters();
    foreach (rx_env.counter_reads[addr])
      env.report.check(rx_env.counter_reads[addr][0] == 0, $sformatf(
                       "counter 0x%03h reads %0d after rst_n", addr, rx_env.counter_reads[addr][0]));
  endtask

  // Compare the receive interrupt bits with the model, then check mask and clear bit by bit
  task automatic check_irq(irq_mark_t mark);
    logic [31:0] expected;
    logic [31:0] value;
    expected = expected_irq(mark);
    bei_watch_done = 1'b1;
    env.apb.write(reg_irq_mask, 32'h0);
    env.apb.read(reg_irq_status, value);
    env.report.check((value & irq_receive_mask) == expected, $sformatf(
                     "cycle %0d: IRQ_STATUS 0x%08h, receive bits 0x%03h, model 0x%03h",
                     last_access(), value, value & irq_receive_mask, expected));
    env.report.note($sformatf("IRQ_STATUS 0x%08h, model receive bits 0x%03h", value, expected));
    for (int b = 0; b < 32; b++) begin
      if (!expected[b]) continue;
      env.wait_cycles(2);
      env.report.check(vif.irq === 1'b0, $sformatf(
                       "cycle %0d: irq %b with IRQ_MASK zero", vif.cycle, vif.irq));
      env.apb.write(reg_irq_mask, 32'h1 << b);
      env.wait_cycles(2);
      env.report.check(vif.irq === 1'b1, $sformatf(
                       "cycle %0d: irq %b with bit %0d set and enabled", vif.cycle, vif.irq, b));
      env.apb.write(reg_irq_status, 32'h1 << b);
      env.wait_cycles(2);
      env.report.check(vif.irq === 1'b0, $sformatf(
                       "cycle %0d: irq %b after bit %0d was cleared", vif.cycle, vif.irq, b));
      env.apb.read(reg_irq_status, value);
      env.report.check(!value[b], $sformatf(
                       "cycle %0d: IRQ_STATUS 0x%08h, bit %0d still set after its clear",
                       last_access(), value, b));
      env.apb.write(reg_irq_mask, 32'h0);
    end
  endtask

  // Stop the traffic, let the output run out and compare with the model
  task automatic finish_line_run(irq_mark_t mark);
    set_error_ratio(0.0);
    wait_output_frames(2, 12 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    env.client.enabled = 1'b0;
    env.gcc.enabled = 1'b0;
    env.gcc_sink.ready_percent = 100;
    env.wait_cycles(2 * FRAME_WORDS);
    env.scoreboard.check_feedback_only(vif.cycle - 1);
    rx_env.predicting = 1'b0;
    rx_env.check_ports();
    rx_env.check_counters();
    env.report.note($sformatf("totals read/model: BEI_ACC %0d/%0d, RX_FRAMES %0d/%0d",
                              read_total(REG_BEI_ACC),
                              acf_tb_rx_env::sum_between(rx_env.predictor.bei, -1, vif.cycle),
                              read_total(REG_RX_FRAMES),
                              acf_tb_rx_env::sum_between(rx_env.predictor.frames_out, -1, vif.cycle)));
    check_irq(mark);
    env.report.check(rule_errors == 0, $sformatf("%0d port rule violations around the resets",
                                                 rule_errors));
    env.report.check(env.log.reset_port_errors == 0, "handshake signal high during rst_n");
  endtask

  // Wait until the model is in sync again after a reset
  task automatic wait_model_lock(int locks_before, int limit);
    int stop;
    stop = vif.cycle + limit;
    while (rx_env.predictor.aligner.sync_cycles.size() <= locks_before && vif.cycle < stop)
      @(posedge vif.clk);
    env.report.check(rx_env.predictor.aligner.sync_cycles.size() > locks_before, $sformatf(
                     "cycle %0d: the model did not lock again within %0d cycles", vif.cycle, limit));
  endtask

  // Pick a scenario for the reset tests
  task automatic reset_scenario();
    if (rx_env.scenario.randomize() with {
          w == RESET_TEST_W;
          ratio_code == 2;
          burst_length == 0;
          gcc_overflow == 0;
          chan == CHAN_1X400;
          gcc_valid_percent >= 40;
          gcc_ready_percent >= 80;
        } == 0)
      env.abort("scenario constraints failed");
  endtask

  // Run traffic with errors for three output frames, then start a change of mode and W
  task automatic start_reset_run(int next_w, output irq_mark_t mark);
    reset_scenario();
    start_line_run(rx_env.scenario, RESET_TEST_W, 32'h0, 32'd100);
    mark = irq_mark_now();
    wait_output_frames(3, 12 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    start_mode_change(next_w);
  endtask

  // Move to another channelization and window while traffic runs
  task automatic start_mode_change(int w);
    int chan;
    chan = 1 + line_random.below(2);
    set_dests(chan);
    env.apb.write(reg_tx_cfg, 32'(chan));
    env.apb.write(reg_rx_cfg, 32'(w));
    env.report.note($sformatf("cycle %0d: channelization %0d and W %0d written", last_access(),
                              chan, w));
  endtask

  // Receive soft reset in mid-traffic with errors and a mode change under way
  task automatic test_line_rx_srst();
    int set_cycle;
    int release_cycle;
    int read_cycle;
    int hold;
    int locks;
    int beats_before;
    bit held;
    logic [31:0] value;
    irq_mark_t mark;
    watchdog_cycles = 70 * FRAME_WORDS;
    start_reset_run(RESET_TEST_W + 1, mark);
    env.wait_cycles(FRAME_WORDS / 2 + line_random.below(FRAME_WORDS));

    // Wait for the channelization switch. During the announcement a word for a
    // newly announced channel fills its FIFO and holds s_client_tready low until
    // the switch, which would hide whether RX_SRST stops the transmit path.
    do begin
      env.apb.read(reg_status, value);
    end while (value[status_tx_announcing]);
    env.report.note($sformatf("cycle %0d: announcement over, STATUS 0x%08h", last_access(), value));

    // Hold a byte on m_gcc into the reset
    env.gcc_sink.ready_percent = 0;
    for (int i = 0; i < 2 * FRAME_WORDS && vif.m_gcc_tvalid !== 1'b1; i++) @(posedge vif.clk);
    env.wait_cycles(2);
    held = vif.m_gcc_tvalid === 1'b1;
    env.report.check(held, "no byte on m_gcc to hold across RX_SRST");
    beats_before = env.log.client_beats.size();
    locks = rx_env.predictor.aligner.sync_cycles.size();
    env.ctrl[CTRL_RX_SRST] = 1'b1;
    ctrl_write_read(env.ctrl, -1, reg_status, set_cycle, value, read_cycle);
    env.report.note($sformatf("RX_SRST set in cycle %0d", set_cycle));
    env.report.check(value[1:0] == ALIGN_HUNT && !value[status_in_frame] && !value[status_lof],
                     $sformatf("cycle %0d: STATUS 0x%08h at RX_SRST, expected hunt, out of frame, no LOF",
                               read_cycle, value));
    env.wait_cycles(4);
    flush_gcc_expectations(1'b1);
    hold = 50 + line_random.below(FRAME_WORDS);
    env.wait_cycles(hold);

    // Release and take the held byte in the first cycle after
    env.ctrl[CTRL_RX_SRST] = 1'b0;
    ctrl_write_read(env.ctrl, 100, reg_status, release_cycle, value, read_cycle);
    env.report.note($sformatf("RX_SRST released in cycle %0d after %0d cycles", release_cycle,
                              release_cycle - set_cycle));
    env.report.check(read_cycle == release_cycle + 2, $sformatf(
                     "read after the release completed in cycle %0d, write in %0d", read_cycle,
                     release_cycle));
    env.report.check(value[1:0] inside {ALIGN_HUNT, ALIGN_PRESYNC} && !value[status_in_frame],
                     $sformatf("cycle %0d: STATUS 0x%08h right after RX_SRST", read_cycle, value));
    env.report.check(env.log.client_beats.size() > beats_before, $sformatf(
                     "s_client took no word during RX_SRST (tvalid in %0d cycles, tready in %0d)",
                     client_valid_in_rx_srst, client_ready_in_rx_srst));
    if (held)
      env.report.check(taken_in(release_cycle + 1), $sformatf("held m_gcc byte not taken in cycle %0d, first cycle after RX_SRST",
                                 release_cycle + 1));
    env.gcc_sink.ready_percent = rx_env.scenario.gcc_ready_percent;

    // Relock and deliver against the model
    wait_model_lock(locks, 8 * FRAME_WORDS);
    wait_output_frames(4, 14 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_line_run(mark);
  endtask

  // Transmit soft reset in mid-traffic, across a channelization announcement
  task automatic test_line_tx_srst();
    int set_cycle;
    int release_cycle;
    int read_cycle;
    int locks;
    int chan;
    int client_first;
    int gcc_first;
    logic [31:0] value;
    irq_mark_t mark;
    watchdog_cycles = 70 * FRAME_WORDS;
    start_reset_run(RESET_TEST_W, mark);
    chan = int'(rx_env.reg_before(reg_tx_cfg, vif.cycle + 1) & 32'h3);
    env.wait_frames(1, 20 + line_random.below(FRAME_WORDS - 40));
    env.apb.read(reg_status, value);
    env.report.note($sformatf("cycle %0d: STATUS 0x%08h before TX_SRST", last_access(), value));
    env.report.check(value[status_tx_announcing], $sformatf(
                     "cycle %0d: no announcement under way before TX_SRST", last_access()));

    // Offer words on both transmit ports through the reset
    env.client.valid_percent = 100;
    env.gcc.valid_percent = 100;
    locks = rx_env.predictor.aligner.sync_cycles.size();
    env.ctrl[CTRL_TX_SRST] = 1'b1;
    ctrl_write_read(env.ctrl, -1, reg_status, set_cycle, value, read_cycle);
    env.report.note($sformatf("TX_SRST set in cycle %0d", set_cycle));
    env.wait_cycles(2 * FRAME_WORDS + line_random.below(FRAME_WORDS));
    env.log.t0_online = -1;
    env.ctrl[CTRL_TX_SRST] = 1'b0;
    ctrl_write_read(env.ctrl, -1, reg_status, release_cycle, value, read_cycle);
    env.report.note($sformatf("TX_SRST released in cycle %0d", release_cycle));
    env.report.check(int'((value >> status_tx_chan) & 32'h3) == chan && !value[status_tx_announcing],
                     $sformatf("cycle %0d: STATUS 0x%08h after TX_SRST, expected channelization %0d without announcement",
                               read_cycle, value, chan));
    env.wait_cycles(4);
    env.client.valid_percent = rx_env.scenario.valid_percent;
    env.gcc.valid_percent = rx_env.scenario.gcc_valid_percent;

    // First transfers after the release
    client_first = -1;
    foreach (env.log.client_beats[i])
      if (env.log.client_beats[i].cycle > set_cycle && client_first < 0)
        client_first = env.log.client_beats[i].cycle;
    gcc_first = -1;
    foreach (env.log.gcc_beats[i])
      if (env.log.gcc_beats[i].cycle > set_cycle && gcc_first < 0) gcc_first = env.log.gcc_beats[i].cycle;
    env.report.check(client_first == release_cycle + 2 && gcc_first == release_cycle + 2, $sformatf(
                     "first s_client word in cycle %0d and s_gcc byte in %0d, expected %0d",
                     client_first, gcc_first, release_cycle + 2));
    wait_frame_zero();
    env.report.note($sformatf("frame 0 on tx_line_data in cycle %0d, %0d after the release",
                              env.log.t0_online, env.log.t0_online - release_cycle));
    line_t0 = env.log.t0_online;

    // Relock on the new frame 0 and deliver against the model
    wait_model_lock(locks, 12 * FRAME_WORDS);
    wait_output_frames(4, 14 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_line_run(mark);
  endtask

  // TX_SRST and RX_SRST set by one CTRL write and cleared by one, then rst_n asserted while
  // both are set again, which clears CTRL so that both paths run when the block leaves reset
  task automatic test_line_srst_both();
    int set_cycle;
    int release_cycle;
    int read_cycle;
    int locks;
    int client_first;
    int gcc_first;
    int cycles;
    int released;
    logic [31:0] value;
    irq_mark_t mark;
    watchdog_cycles = 100 * FRAME_WORDS;
    start_reset_run(RESET_TEST_W, mark);
    env.wait_cycles(FRAME_WORDS / 2 + line_random.below(FRAME_WORDS));

    // Set both soft resets in one write, with both transmit sources offering
    env.client.valid_percent = 100;
    env.gcc.valid_percent = 100;
    locks = rx_env.predictor.aligner.sync_cycles.size();
    env.ctrl[CTRL_TX_SRST] = 1'b1;
    env.ctrl[CTRL_RX_SRST] = 1'b1;
    ctrl_write_read(env.ctrl, -1, reg_ctrl, set_cycle, value, read_cycle);
    env.report.note($sformatf("TX_SRST and RX_SRST set in cycle %0d", set_cycle));
    env.report.check(value == 32'h3, $sformatf("cycle %0d: CTRL 0x%08h after setting both bits",
                                               read_cycle, value));
    env.wait_cycles(4);
    flush_gcc_expectations(1'b1);
    env.wait_cycles(2 * FRAME_WORDS + line_random.below(FRAME_WORDS));

    // Clear both in one write
    env.log.t0_online = -1;
    env.ctrl[CTRL_TX_SRST] = 1'b0;
    env.ctrl[CTRL_RX_SRST] = 1'b0;
    ctrl_write_read(env.ctrl, -1, reg_status, release_cycle, value, read_cycle);
    env.report.note($sformatf("TX_SRST and RX_SRST cleared in cycle %0d", release_cycle));
    env.report.check(value[1:0] inside {ALIGN_HUNT, ALIGN_PRESYNC} && !value[status_in_frame],
                     $sformatf("cycle %0d: STATUS 0x%08h right after the release", read_cycle,
                               value));
    env.wait_cycles(4);

    // Check the first transfers and frame 0 after the release
    client_first = -1;
    foreach (env.log.client_beats[i])
      if (env.log.client_beats[i].cycle > set_cycle && client_first < 0)
        client_first = env.log.client_beats[i].cycle;
    gcc_first = -1;
    foreach (env.log.gcc_beats[i])
      if (env.log.gcc_beats[i].cycle > set_cycle && gcc_first < 0) gcc_first = env.log.gcc_beats[i].cycle;
    env.report.check(client_first == release_cycle + 2 && gcc_first == release_cycle + 2, $sformatf(
                     "first s_client word in cycle %0d and s_gcc byte in %0d, expected %0d",
                     client_first, gcc_first, release_cycle + 2));
    env.client.valid_percent = rx_env.scenario.valid_percent;
    env.gcc.valid_percent = rx_env.scenario.gcc_valid_percent;
    wait_frame_zero();
    env.report.check(env.log.t0_online == release_cycle + FRAME0_AFTER_SRST, $sformatf(
                     "frame 0 on tx_line_data in cycle %0d, expected %0d", env.log.t0_online,
                     release_cycle + FRAME0_AFTER_SRST));
    line_t0 = env.log.t0_online;

    // Relock on the new frame 0 and deliver against the model
    wait_model_lock(locks, 12 * FRAME_WORDS);
    wait_output_frames(3, 14 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();

    // Set both again and assert rst_n while they are set
    env.client.valid_percent = 100;
    env.gcc.valid_percent = 100;
    env.ctrl[CTRL_TX_SRST] = 1'b1;
    env.ctrl[CTRL_RX_SRST] = 1'b1;
    ctrl_write_read(env.ctrl, -1, reg_status, set_cycle, value, read_cycle);
    env.wait_cycles(20 + line_random.below(FRAME_WORDS));
    locks = rx_env.predictor.aligner.sync_cycles.size();
    cycles = 3 + line_random.below(20);
    env.log.t0_online = -1;
    env.clock_reset.reset(cycles);
    released = env.log.reset_release;
    env.report.note($sformatf("rst_n low for %0d cycles with both soft resets set, block out of reset in cycle %0d",
                              cycles, released));
    wait_until_cycle(released);
    restart_after_rst_n(mark);
    env.apb.read(reg_ctrl, value);
    env.report.check(value == 0, $sformatf("cycle %0d: CTRL 0x%08h after rst_n", last_access(),
                                           value));

    // Check that both paths run from the release
    client_first = -1;
    foreach (env.log.client_beats[i])
      if (env.log.client_beats[i].cycle > set_cycle && client_first < 0)
        client_first = env.log.client_beats[i].cycle;
    env.report.check(client_first == released + 1, $sformatf(
                     "first s_client word after rst_n in cycle %0d, expected %0d", client_first,
                     released + 1));
    env.client.valid_percent = rx_env.scenario.valid_percent;
    env.gcc.valid_percent = rx_env.scenario.gcc_valid_percent;
    wait_frame_zero();
    env.report.check(env.log.t0_online == released + FRAME0_AFTER_RESET, $sformatf(
                     "frame 0 on tx_line_data in cycle %0d after rst_n, expected %0d",
                     env.log.t0_online, released + FRAME0_AFTER_RESET));
    line_t0 = env.log.t0_online;
    wait_model_lock(locks, 12 * FRAME_WORDS);
    wait_output_frames(3, 16 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_line_run(mark);
  endtask

  // Report where the received BEI interrupt first rises against the output frames of the model
  task automatic watch_bei_irq();
    int start;
    int finish;
    while (vif.irq !== 1'b1 && !bei_watch_done) @(posedge vif.clk);
    if (bei_watch_done) begin
      env.report.note("BEI interrupt not raised before the interrupt check");
      return;
    end
    start = -1;
    finish = -1;
    foreach (rx_env.predictor.frame_starts[i]) start = int'(rx_env.predictor.frame_starts[i]);
    foreach (rx_env.predictor.frame_ends[i]) finish = int'(rx_env.predictor.frame_ends[i]);
    env.report.note($sformatf(
                    "cycle %0d: BEI interrupt raised, last output frame started in cycle %0d, last finished in %0d, model BEI steps %0d",
                    vif.cycle, start, finish, rx_env.predictor.bei.size()));
  endtask

  // Block reset in mid-traffic with an access waiting on every port
  task automatic test_line_rst_n();
    int locks;
    int cycles;
    int completed;
    int client_first;
    int gcc_first;
    int released;
    int reset_start;
    logic [31:0] value;
    irq_mark_t mark;
    watchdog_cycles = 80 * FRAME_WORDS;
    start_reset_run(RESET_TEST_W + 2, mark);
    env.wait_cycles(FRAME_WORDS / 2 + line_random.below(FRAME_WORDS));
    rx_env.read_counters();
    env.client.valid_percent = 100;
    env.gcc.valid_percent = 100;
    locks = rx_env.predictor.aligner.sync_cycles.size();

    // Assert rst_n and start an APB read that must wait for the block
    cycles = 3 + line_random.below(20);
    @(posedge vif.clk);
    reset_start = vif.cycle;
    fork
      env.clock_reset.reset(cycles);
      begin
        @(negedge vif.clk);
        vif.psel = 1'b1;
        vif.penable = 1'b0;
        vif.pwrite = 1'b0;
        vif.paddr = REG_ID;
        @(negedge vif.clk);
        vif.penable = 1'b1;
        completed = -1;
        while (completed < 0) begin
          @(posedge vif.clk);
          if (vif.pready === 1'b1) begin
            completed = vif.cycle;
            value = vif.prdata;
          end
        end
        @(negedge vif.clk);
        env.apb.idle();
      end
    join
    released = env.log.reset_release;
    env.report.note($sformatf("rst_n low for %0d cycles, block out of reset in cycle %0d", cycles,
                              released));
    env.log.apb.push_back('{cycle: completed, addr: REG_ID, data: value, strb: 4'h0, write: 1'b0,
                           slverr: 1'b0});
    env.report.check(completed == released && value == ID_VALUE, $sformatf(
                     "APB read held over rst_n completed in cycle %0d with 0x%08h, expected cycle %0d",
                     completed, value, released));

    // Registers and counters back at their reset values
    restart_after_rst_n(mark);
    foreach (RESET_NAMES[i]) begin
      logic [31:0] expected;
      expected = header({"ACF_", RESET_NAMES[i], "_RESET"});
      env.apb.read(12'(header({"ACF_", RESET_NAMES[i], "_OFFSET"})), value);
      env.report.check(value == expected, $sformatf("cycle %0d: %s 0x%08h after rst_n, expected 0x%08h",
                                                    last_access(), RESET_NAMES[i], value, expected));
    end
    env.apb.read(reg_irq_status, value);
    env.report.check((value & irq_receive_mask) == 0, $sformatf(
                     "cycle %0d: IRQ_STATUS 0x%08h after rst_n", last_access(), value));
    env.apb.write(reg_irq_mask, 32'h1 << irq_bit["BEI"]);
    fork
      watch_bei_irq();
    join_none

    // First transfers after the release
    client_first = -1;
    foreach (env.log.client_beats[i])
      if (env.log.client_beats[i].cycle > reset_start && client_first < 0)
        client_first = env.log.client_beats[i].cycle;
    gcc_first = -1;
    foreach (env.log.gcc_beats[i])
      if (env.log.gcc_beats[i].cycle > reset_start && gcc_first < 0)
        gcc_first = env.log.gcc_beats[i].cycle;
    env.report.check(client_first == released + 1 && gcc_first == released + 1, $sformatf(
                     "first s_client word in cycle %0d and s_gcc byte in %0d, expected %0d",
                     client_first, gcc_first, released + 1));
    env.client.valid_percent = rx_env.scenario.valid_percent;
    env.gcc.valid_percent = rx_env.scenario.gcc_valid_percent;
    wait_frame_zero();
    line_t0 = env.log.t0_online;
    env.report.note($sformatf("frame 0 on tx_line_data in cycle %0d", line_t0));

    // Relock at the reset settings and deliver against the model
    wait_model_lock(locks, 12 * FRAME_WORDS);
    wait_output_frames(4, 16 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_line_run(mark);
  endtask

  // Flips that error insertion by gap places in one transmitted frame, split by the sent value
  function automatic void inserted_flips(int frame, int gap, output longint ones,
                                         output longint zeros, output int unseen);
    longint base;
    longint n;
    int start;
    ones = 0;
    zeros = 0;
    unseen = 0;
    if (frame < line_origin) return;
    base = longint'(frame - line_origin) * BITS_PER_FRAME;
    start = line_t0 + FRAME_WORDS * frame;
    for (n = base + (gap - 1 - base % gap); n < base + BITS_PER_FRAME; n += gap) begin
      int position;
      int cycle;
      position = int'(n - base);
      cycle = start + position / LINE_W;
      if (!line.tx_seen.exists(cycle)) begin
        unseen++;
        continue;
      end
      if (line.tx_seen[cycle][position%LINE_W]) ones++;
      else zeros++;
    end
  endfunction

  // Corrected bits of output frames first .. last in the model
  function automatic longint model_corrected(int first, int last);
    longint from;
    longint upto;
    acf_rx_predictor model;
    model = rx_env.predictor;
    from = model.frame_starts[first];
    upto = model.frame_ends[last];
    return acf_tb_rx_env::sum_between(model.corr_ones, from - 1, upto) +
        acf_tb_rx_env::sum_between(model.corr_zeros, from - 1, upto);
  endfunction

  // Sum of the reads of a counter after its first read
  function automatic longint read_total(logic [11:0] addr);
    longint total;
    total = 0;
    foreach (rx_env.counter_reads[addr][i]) if (i > 0) total += rx_env.counter_reads[addr][i];
    return total;
  endfunction

  // Read counters at random times until the model has output a number of frames
  task automatic read_at_random(int frames, int limit);
    logic [11:0] counters[8];
    int stop;
    counters = '{REG_CORR_ONES, REG_CORR_ZEROS, REG_UNCORR, REG_DEFERRED, REG_RX_FRAMES,
                 REG_BEI_ACC, REG_GCC_DROP, REG_LOF_EVENTS};
    stop = vif.cycle + limit;
    while (frames_out() < frames && vif.cycle < stop) begin
      env.wait_cycles(1 + line_random.below(600));
      rx_env.read_counter(counters[line_random.below(8)]);
    end
    env.report.check(frames_out() >= frames, $sformatf(
                     "cycle %0d: the model output %0d frames, %0d expected", vif.cycle, frames_out(),
                     frames));
  endtask

  // Read PRE_FEC and compare with the last completed run of the model
  task automatic check_pre_fec(int runs_done, output logic [31:0] value, output longint expected);
    env.apb.read(reg_pre_fec, value);
    expected = runs_done == 0 ? 0 :
        model_corrected(pre_fec_run * (runs_done - 1), pre_fec_run * runs_done - 1);
    env.report.check(longint'(value) == expected, $sformatf(
                     "cycle %0d: PRE_FEC %0d after %0d output frames, model %0d", last_access(),
                     value, frames_out(), expected));
  endtask

  // BDI and BEI of each output frame against the prediction for the transmit frame that
  // carried them through the line loop. Frames that kept an uncorrectable codeword are skipped,
  // because their overhead can be wrong.
  function automatic void check_bei_loop(int first);
    acf_rx_predictor model;
    epoch_t epochs[$];
    int wrong;
    int nonzero;
    int checked;
    int unmodelled;
    longint total;
    model = rx_env.predictor;
    wrong = 0;
    nonzero = 0;
    checked = 0;
    unmodelled = 0;
    total = 0;
    env.scoreboard.clear_feedback();
    env.scoreboard.build_epochs(vif.cycle - 1, epochs);
    env.scoreboard.find_sent_frames(epochs);
    foreach (model.model.deframer.frames[k]) begin
      frame_record_t record;
      int sent;
      bit bdi;
      int bei;
      bit modelled;
      if (k < first || k >= model.frame_ends.size()) continue;
      record = model.model.deframer.frames[k];
      if (record.uncorr ||
          acf_tb_rx_env::sum_between(model.uncorr, model.frame_ends[k] - 1, model.frame_ends[k]) != 0)
        continue;
      sent = line_t0 + FRAME_WORDS * int'(record.counter);
      env.scoreboard.predict_feedback(sent, bdi, bei, modelled);
      if (!modelled) begin
        unmodelled++;
        continue;
      end
      checked++;
      total += record.bei;
      if (record.bei != 0) nonzero++;
      if (record.bdi != bdi || int'(record.bei) != bei) begin
        wrong++;
        if (wrong <= 4)
          $display("tb_top: FAIL frame %0d sent in cycle %0d carries BDI %0d BEI %0d, expected BDI %0d BEI %0d",
                   record.counter, sent, record.bdi, record.bei, bdi, bei);
      end
    end
    env.report.check(checked > 0 && unmodelled == 0, $sformatf(
                     "BEI loop: %0d output frames checked, %0d sent after the receive model stopped",
                     checked, unmodelled));
    env.report.check(wrong == 0, $sformatf(
                     "%0d of %0d output frames carry a BDI or BEI other than the prediction for their transmit frame",
                     wrong, checked));
    env.report.note($sformatf("BEI loop: %0d clean output frames checked, %0d with nonzero BEI, %0d counts",
                              checked, nonzero, total));
  endfunction

  // Error insertion at a ratio, decoded through the line loop, with PRE_FEC as an estimate
  task automatic test_line_ratio(string ratio_name);
    real ratio;
    int gap;
    int stop_frame;
    int window;
    logic [31:0] value;
    longint expected;
    longint run_value;
    longint ones;
    longint zeros;
    longint run_inserted;
    int unseen;
    irq_mark_t mark;
    ratio = ratio_name.atoreal();
    gap = ratio >= 1.0e-4 ? int'(1.0 / ratio) : 0;
    window = 2;
    watchdog_cycles = (PRE_FEC_LAST_FRAME + 40) * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    rx_env.scoreboard.check_latency = 1'b1;
    if (gap != 0) begin
      env.report.note($sformatf("error insertion with ERR_GAP %0d", gap));
      start_line_run(rx_env.scenario, window, 32'h1 << LINE_ERR_RATIO, 32'(gap));
    end else begin
      env.report.note($sformatf("random line errors at %.0e in the channel", ratio));
      start_line_run(rx_env.scenario, window, 32'h0, 32'd100);
      set_error_ratio(ratio);
    end
    mark = irq_mark_now();

    // PRE_FEC holds zero until the first run completes
    read_at_random(PRE_FEC_EARLY_FRAME, (PRE_FEC_EARLY_FRAME + 12) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    check_pre_fec(0, value, expected);

    // Then the sum of the first run
    read_at_random(PRE_FEC_READ_FRAME, (PRE_FEC_READ_FRAME - PRE_FEC_EARLY_FRAME + 8) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    check_pre_fec(1, value, expected);
    run_value = value;
    read_at_random(PRE_FEC_LAST_FRAME, (PRE_FEC_LAST_FRAME - PRE_FEC_READ_FRAME + 8) * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    check_pre_fec(1, value, expected);

    // Stop the errors at the next transmit frame
    env.wait_phase(150);
    env.apb.write(reg_line_cfg, 32'h0);
    set_error_ratio(0.0);
    stop_frame = first_frame_of(last_access()) - 1;
    env.report.note($sformatf("errors stop after transmit frame %0d", stop_frame));
    wait_output_frames(window + 4, (window + 8) * FRAME_WORDS);

    // Inserted flips in the output frames and in the first run
    run_inserted = -1;
    if (gap != 0) begin
      longint total_ones;
      longint total_zeros;
      int missing;
      total_ones = 0;
      total_zeros = 0;
      missing = 0;
      run_inserted = 0;
      foreach (rx_env.predictor.model.deframer.frames[k]) begin
        int frame;
        frame = int'(rx_env.predictor.model.deframer.frames[k].counter);
        if (frame > stop_frame) continue;
        inserted_flips(frame, gap, ones, zeros, unseen);
        total_ones += ones;
        total_zeros += zeros;
        missing += unseen;
        if (k < pre_fec_run) run_inserted += ones + zeros;
      end
      env.report.check(missing == 0, $sformatf("%0d inserted positions fall outside the kept line words", missing));
      rx_env.read_counters();
      if (rx_env.predictor.uncorr_frames == 0) begin
        env.report.check(read_total(REG_CORR_ONES) == total_ones &&
                         read_total(REG_CORR_ZEROS) == total_zeros, $sformatf(
                         "CORR_ONES %0d and CORR_ZEROS %0d, inserted %0d sent zeros and %0d sent ones",
                         read_total(REG_CORR_ONES), read_total(REG_CORR_ZEROS), total_ones,
                         total_zeros));
        env.report.check(run_value == run_inserted, $sformatf(
                         "PRE_FEC %0d, %0d bits inserted in the first run", run_value, run_inserted));
      end
      env.report.note($sformatf(
                      "inserted in the output frames: %0d on sent zeros, %0d on sent ones; CORR_ONES %0d, CORR_ZEROS %0d, %0d uncorrectable frames in the model",
                      total_ones, total_zeros, read_total(REG_CORR_ONES),
                      read_total(REG_CORR_ZEROS), rx_env.predictor.uncorr_frames));
    end
    env.report.note($sformatf(
                    "PRE_FEC table: injected %.0e, ERR_GAP %0d, PRE_FEC %0d over %0d frames, estimate %.3e, inserted in the run %0d",
                    ratio, gap, run_value, pre_fec_run,
                    real'(run_value) / (real'(pre_fec_run) * real'(BITS_PER_FRAME)), run_inserted));
    check_bei_loop(0);
    finish_line_run(mark);
  endtask

  // Wait for the falling edge before a cycle
  task automatic wait_until_cycle(int cycle);
    do @(negedge vif.clk); while (vif.cycle < cycle);
  endtask

  // Restart the transmitter three times so that frame 0 starts where the next marker was due,
  // which keeps the receiver in frame and breaks the frame counter sequence
  task automatic test_line_lomf_bdi();
    int delay;
    int release_write;
    int write_cycle;
    int read_cycle;
    int lomf_polls;
    int bdi_polls;
    int first_after;
    bit lomf_seen;
    bit bdi_seen;
    logic [31:0] value;
    irq_mark_t mark;
    watchdog_cycles = 60 * FRAME_WORDS;
    reset_scenario();
    start_line_run(rx_env.scenario, RESET_TEST_W, 32'h0, 32'd100);
    set_error_ratio(0.0);
    release_write = -1;
    foreach (env.log.apb[i])
      if (env.log.apb[i].write && env.log.apb[i].addr == reg_ctrl && env.log.apb[i].cycle < line_t0)
        release_write = env.log.apb[i].cycle;
    delay = line_t0 - release_write;
    env.report.note($sformatf("frame 0 follows the TX_SRST release by %0d cycles", delay));
    mark = irq_mark_now();
    wait_output_frames(3, 12 * FRAME_WORDS);
    polls.delete();

    // Three restarts at consecutive frame boundaries
    for (int restart = 0; restart < 3; restart++) begin
      int marker;
      marker = env.log.t0_online + FRAME_WORDS * ((vif.cycle - env.log.t0_online) / FRAME_WORDS + 1);
      wait_until_cycle(marker - delay - 8);
      env.ctrl[CTRL_TX_SRST] = 1'b1;
      ctrl_write_read(env.ctrl, -1, reg_status, write_cycle, value, read_cycle);
      wait_until_cycle(marker - delay - 2);
      env.log.t0_online = -1;
      env.ctrl[CTRL_TX_SRST] = 1'b0;
      ctrl_write_read(env.ctrl, -1, reg_status, write_cycle, value, read_cycle);
      wait_frame_zero();
      env.report.check(env.log.t0_online == marker, $sformatf(
                       "restart %0d: frame 0 in cycle %0d, marker due in %0d", restart,
                       env.log.t0_online, marker));
    end
    line_t0 = env.log.t0_online;

    // Watch LOMF and the returned BDI
    poll_status((RESET_TEST_W + 8) * FRAME_WORDS);
    lomf_polls = 0;
    bdi_polls = 0;
    foreach (polls[i]) begin
      if (polls[i].value[status_lomf]) lomf_polls++;
      if (polls[i].value[status_rx_bdi]) bdi_polls++;
      if (!polls[i].value[status_in_frame])
        env.report.check(1'b0, $sformatf("cycle %0d: STATUS 0x%08h, out of frame after a restart",
                                         polls[i].cycle, polls[i].value));
    end
    lomf_seen = 1'b0;
    bdi_seen = 1'b0;
    foreach (rx_env.predictor.model.deframer.frames[k]) begin
      lomf_seen |= rx_env.predictor.model.deframer.frames[k].lomf;
      bdi_seen |= rx_env.predictor.model.deframer.frames[k].bdi;
    end
    env.report.note($sformatf("STATUS polls: %0d with LOMF, %0d with RX_BDI; model LOMF %0d, BDI %0d",
                              lomf_polls, bdi_polls, lomf_seen, bdi_seen));
    env.report.check(lomf_seen && bdi_seen, "the model saw no loss of multiframe or no BDI");
    first_after = 0;
    foreach (rx_env.predictor.model.deframer.frames[k])
      if (rx_env.predictor.model.deframer.frames[k].counter == 0) first_after = k;
    check_bei_loop(first_after);
    env.report.check(lomf_polls > 0 && bdi_polls > 0, $sformatf(
                     "STATUS.LOMF seen in %0d polls and STATUS.RX_BDI in %0d", lomf_polls, bdi_polls));
    wait_output_frames(2, 8 * FRAME_WORDS);
    wait_output_phase(150);
    rx_env.read_counters();
    finish_line_run(mark);
  endtask

  // Check rx_line_data as a PRBS31 stream, one prediction per bit from the bits 28 and 31 before
  task automatic check_prbs_stream();
    logic [30:0] history;
    history = '0;
    forever begin
      int errors;
      line_t word;
      @(posedge vif.clk);
      word = vif.rx_line_data;
      errors = 0;
      for (int i = 0; i < LINE_W; i++) begin
        if (word[i] != (history[27] ^ history[30])) errors++;
        history = {history[29:0], word[i]};
      end
      if (errors != 0) prbs_checks.push_back('{cycle: vif.cycle, amount: errors});
    end
  endtask

  // Flips of one frame from a burst and from a gap counted since the origin frame
  function automatic int frame_flips(int frame, int gap, int word, int position, int length);
    int count;
    longint base;
    count = 0;
    if (frame < line_origin) return 0;
    base = longint'(frame - line_origin) * BITS_PER_FRAME;
    for (int bit_index = 0; bit_index < BITS_PER_FRAME; bit_index++) begin
      bit by_gap;
      bit by_burst;
      by_gap = gap != 0 && (base + bit_index) % gap == gap - 1;
      by_burst = bit_index / LINE_W == word && bit_index % LINE_W >= position &&
          bit_index % LINE_W < position + length;
      if (by_gap || by_burst) count++;
    end
    return count;
  endfunction

  // PRBS31 through the line with a burst and a gap, counted by PRBS_ERR at random reads
  task automatic test_line_prbs_burst();
    int gap;
    int word;
    int position;
    int length;
    int frames;
    int stop_frame;
    int expected_flips;
    int lead;
    int due;
    logic [31:0] burst;
    logic [31:0] cfg;
    watchdog_cycles = 30 * FRAME_WORDS;
    gap = 100 + line_random.below(5000);
    word = line_random.below(FRAME_WORDS);
    position = line_random.below(LINE_W);
    length = 1 + line_random.below(200);
    frames = 6;
    burst = (32'(position) << header("ACF_ERR_BURST_POS_SHIFT")) |
        (32'(length) << header("ACF_ERR_BURST_LEN_SHIFT")) |
        (32'(word) << header("ACF_ERR_BURST_WORD_SHIFT"));
    cfg = (32'h1 << LINE_PRBS_GEN) | (32'h1 << LINE_PRBS_CHK) | (32'h1 << LINE_ERR_RATIO) |
        (32'h1 << LINE_ERR_BURST);
    env.report.note($sformatf("ERR_GAP %0d, burst of %0d bits at bit %0d of word %0d", gap, length,
                              position, word));
    channel.offset = line_random.below(LINE_W);
    fork
      check_prbs_stream();
    join_none

    // Checker on while the receiver is out of frame, then the generator and both insertions
    env.tx_reset(1'b1);
    env.apb.write(reg_line_cfg, 32'h1 << LINE_PRBS_CHK);
    env.client.enabled = 1'b1;
    env.tx_start(CHAN_1X400);
    line_t0 = env.log.t0_online;
    env.wait_phase(150);
    env.apb.write(reg_err_gap, 32'(gap));
    env.apb.write(REG_ERR_BURST, burst);

    // Time LINE_CFG to the last cycle that reaches the next frame, or the first that misses it
    lead = TX_SETTING_LEAD + 1 - line_random.below(2);
    due = line_t0 + FRAME_WORDS * ((vif.cycle - line_t0) / FRAME_WORDS + 1) - lead;
    wait_until_cycle(due - 2);
    env.apb.write(reg_line_cfg, cfg);
    env.report.check(last_access() == due, $sformatf("LINE_CFG write completed in cycle %0d, due in %0d",
                                                     last_access(), due));
    line_origin = first_frame_of(last_access());
    prbs_reference = new();
    prbs_start = line_t0 + FRAME_WORDS * line_origin;
    env.report.note($sformatf("LINE_CFG written %0d cycles before word 0, settings from transmit frame %0d",
                              lead, line_origin));
    env.wait_frames(1, 150);
    rx_env.read_counter(REG_PRBS_ERR);
    for (int f = 0; f < frames; f++) begin
      env.wait_cycles(1 + line_random.below(FRAME_WORDS));
      rx_env.read_counter(REG_PRBS_ERR);
    end

    // Errors off from the next frame, then count the flips of the frames before
    env.wait_phase(150);
    env.apb.write(reg_line_cfg, (32'h1 << LINE_PRBS_GEN) | (32'h1 << LINE_PRBS_CHK));
    stop_frame = first_frame_of(last_access()) - 1;
    env.wait_frames(2, 150);
    rx_env.read_counter(REG_PRBS_ERR);
    expected_flips = 0;
    for (int f = line_origin; f <= stop_frame; f++)
      expected_flips += frame_flips(f, gap, word, position, length);
    env.report.check(prbs_flips == expected_flips, $sformatf(
                     "%0d flipped line bits in frames %0d..%0d, expected %0d, first in cycle %0d, frame %0d from cycle %0d",
                     prbs_flips, line_origin, stop_frame, expected_flips,
                     prbs_flip_cycles.size() != 0 ? prbs_flip_cycles[0] : -1, line_origin,
                     prbs_start));
    rx_env.check_counter("PRBS_ERR", REG_PRBS_ERR, prbs_checks, SHOW_PRBS);
    env.report.note($sformatf("%0d flips on the line, PRBS_ERR total %0d, bench checker %0d",
                              prbs_flips, read_total(REG_PRBS_ERR),
                              acf_tb_rx_env::sum_between(prbs_checks,
                                                         rx_env.counter_cycles[REG_PRBS_ERR][0] - 40,
                                                         vif.cycle)));
    env.report.check(rule_errors == 0, $sformatf("%0d port rule violations", rule_errors));
  endtask

  // Keep every m_client word
  task automatic record_m_client();
    forever begin
      @(posedge vif.clk);
      if (vif.m_client_tvalid === 1'b1) begin
        out_words.push_back('{cycle: vif.cycle, data: vif.m_client_tdata, dest: vif.m_client_tdest});
        out_users.push_back(vif.m_client_tuser === 1'b1);
      end
    end
  endtask

  // Client loopback on and off with a clean line underneath, checked against s_client
  task automatic test_line_client_loopback();
    int window;
    int on_cycle;
    int off_cycle;
    int source[longint];
    int order[$];
    int last_index[CHANNELS];
    int segment;
    int segments;
    int first_loop;
    int wrong;
    int gaps;
    int loop_words;
    int last_decoded;
    int boundary;
    bit previous_loop;
    logic [31:0] loop_cfg;
    window = 2;
    watchdog_cycles = 40 * FRAME_WORDS;
    if (rx_env.scenario.randomize() with {
          w == window;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    fork
      record_m_client();
    join_none
    start_line_run(rx_env.scenario, window, 32'h0, 32'd100);
    rx_env.predicting = 1'b0;
    loop_cfg = 32'h1 << header("ACF_LINE_CFG_CLIENT_LOOPBACK_SHIFT");

    // Decoded output, loopback for three frames, then decoded output again
    for (int i = 0; i < 4 * FRAME_WORDS && out_words.size() == 0; i++) @(posedge vif.clk);
    env.wait_cycles(2 * FRAME_WORDS + line_random.below(FRAME_WORDS));
    env.apb.write(reg_line_cfg, loop_cfg);
    on_cycle = last_access();
    env.wait_cycles(3 * FRAME_WORDS + line_random.below(FRAME_WORDS));
    env.apb.write(reg_line_cfg, 32'h0);
    off_cycle = last_access();
    env.report.note($sformatf("client loopback from cycle %0d to %0d", on_cycle, off_cycle));
    env.wait_cycles((window + 4) * FRAME_WORDS);
    env.client.enabled = 1'b0;
    env.wait_cycles(2 * FRAME_WORDS);

    // Classify each word by its distance from s_client
    foreach (env.log.client_beats[i]) source[longint'(env.log.client_beats[i].data[63:0])] = i;
    foreach (env.log.client_beats[i]) order.push_back(0);
    begin
      int count[CHANNELS];
      foreach (count[c]) count[c] = 0;
      foreach (env.log.client_beats[i]) order[i] = count[env.log.client_beats[i].dest]++;
    end
    foreach (last_index[c]) last_index[c] = -1;
    segment = 0;
    segments = 0;
    first_loop = -1;
    wrong = 0;
    gaps = 0;
    loop_words = 0;
    last_decoded = -1;
    previous_loop = 1'b0;
    foreach (out_words[k]) begin
      client_beat_t beat;
      int index;
      bit loop;
      beat = out_words[k];
      if (beat.data == '0) continue;
      if (!source.exists(longint'(beat.data[63:0])) ||
          env.log.client_beats[source[longint'(beat.data[63:0])]].data != beat.data) begin
        wrong++;
        if (wrong <= 2) $display("tb_top: FAIL m_client word in cycle %0d was never sent", beat.cycle);
        continue;
      end
      index = source[longint'(beat.data[63:0])];
      loop = beat.cycle - env.log.client_beats[index].cycle < FRAME_WORDS;
      if (k == 0 || loop != previous_loop) begin
        segments++;
        foreach (last_index[c]) last_index[c] = -1;
        if (loop && first_loop < 0) first_loop = k;
      end
      if (!loop && first_loop < 0) last_decoded = k;
      previous_loop = loop;
      if (loop) loop_words++;
      if (beat.dest != env.log.client_beats[index].dest || (loop && out_users[k])) begin
        wrong++;
        if (wrong <= 2)
          $display("tb_top: FAIL m_client cycle %0d: tdest %0d tuser %0d, word sent on channel %0d",
                   beat.cycle, beat.dest, out_users[k], env.log.client_beats[index].dest);
      end
      if (last_index[beat.dest] >= 0 && order[index] != last_index[beat.dest] + 1) begin
        gaps++;
        if (gaps <= 2)
          $display("tb_top: FAIL m_client cycle %0d: channel %0d word %0d follows word %0d",
                   beat.cycle, beat.dest, order[index], last_index[beat.dest]);
      end
      last_index[beat.dest] = order[index];
    end
    env.report.check(wrong == 0, $sformatf("%0d m_client words differ from s_client", wrong));
    env.report.check(gaps == 0, $sformatf("%0d words lost or repeated within a stretch", gaps));
    env.report.check(segments == 3 && loop_words > 0, $sformatf(
                     "%0d stretches of decoded and looped words, expected decoded, looped, decoded",
                     segments));

    // The switch falls on a frame boundary between the last decoded and the first looped word
    boundary = ((last_decoded + 1 + FRAME_SLOTS - 1) / FRAME_SLOTS) * FRAME_SLOTS;
    env.report.check(first_loop >= 0 && boundary <= first_loop, $sformatf(
                     "last decoded word %0d and first looped word %0d of m_client have no %0d-slot frame boundary between them",
                     last_decoded, first_loop, FRAME_SLOTS));
    env.report.note($sformatf("%0d words on m_client, %0d looped back, frame boundary at word %0d",
                              out_words.size(), loop_words, boundary));
    env.report.check(rule_errors == 0, $sformatf("%0d port rule violations", rule_errors));
  endtask

  // Start the port rule checks and run a line test by name
  task automatic run_line_test(string name);
    read_header();
    rule_errors = 0;
    rule_reported = 0;
    bei_watch_done = 1'b0;
    fork
      watch_reset_rules();
    join_none
    if (name.len() > 7 && name.substr(0, 6) == "ln_err_") begin
      test_line_ratio(name.substr(7, name.len() - 1));
    end else begin
      case (name)
        "ln_rx_srst": test_line_rx_srst();
        "ln_tx_srst": test_line_tx_srst();
        "ln_srst_both": test_line_srst_both();
        "ln_rst_n": test_line_rst_n();
        "ln_lomf_bdi": test_line_lomf_bdi();
        "ln_prbs_burst": test_line_prbs_burst();
        "ln_client_loopback": test_line_client_loopback();
        default: $fatal(1, "tb_top: unknown test %s", name);
      endcase
    end
  endtask
