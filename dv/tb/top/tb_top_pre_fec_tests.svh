// PRE_FEC runs cut before the boundary that publishes them

  localparam int CUT_W = 2;
  localparam int CUT_LATER_W = 3;
  localparam int CUT_POLL_PHASE = 150;
  localparam int CUT_PAUSE_WAIT = 100;
  localparam int CUT_RESET_CYCLES = 60;
  localparam int CUT_MARKER_BITS = 16;
  // The pause after block t ends when block t + 1 leaves the decoder, 54 cycles after the
  // first bit of frame t + 4 arrives, so the aligner judges the marker of that frame in it
  localparam int CUT_MARKER_AHEAD = 4;
  localparam int CUT_LAST_FLIPS[2][2] = '{'{40, 250}, '{97, 433}};

  int cut_reads;

  // Value that a read of PRE_FEC in a cycle returns by the specification. Each lock
  // starts runs of 64 output frames with its first output frame, and a run is published
  // at the boundary of the frame after its 64th only if that frame starts in the same lock.
  function automatic longint cut_pre_fec_model(int cycle);
    acf_rx_predictor model;
    longint value;
    model = rx_env.predictor;
    value = 0;
    foreach (model.aligner.sync_cycles[k]) begin
      longint from;
      longint upto;
      longint starts[$];
      longint ends[$];
      from = model.aligner.sync_cycles[k];
      upto = k + 1 < model.aligner.sync_cycles.size() ? model.aligner.sync_cycles[k+1] : longint'(cycle);
      foreach (model.frame_starts[i])
        if (model.frame_starts[i] >= from && model.frame_starts[i] < upto) starts.push_back(model.frame_starts[i]);
      foreach (model.frame_ends[i])
        if (model.frame_ends[i] >= from && model.frame_ends[i] < upto) ends.push_back(model.frame_ends[i]);
      for (int r = 0; (r + 1) * pre_fec_run <= ends.size() && (r + 1) * pre_fec_run < starts.size(); r++) begin
        longint boundary;
        longint first_start;
        longint last_end;
        boundary = starts[(r+1)*pre_fec_run] + RX_BOUNDARY_LAT;
        first_start = starts[r*pre_fec_run];
        last_end = ends[(r+1)*pre_fec_run-1];
        if (boundary < cycle)
          value = acf_tb_rx_env::sum_between(model.corr_ones, first_start - 1, last_end) +
              acf_tb_rx_env::sum_between(model.corr_zeros, first_start - 1, last_end);
      end
    end
    return value;
  endfunction

  // Read PRE_FEC and compare it with the model
  task automatic cut_read(string when);
    logic [31:0] value;
    longint expected;
    env.apb.read(reg_pre_fec, value);
    expected = cut_pre_fec_model(last_access());
    cut_reads++;
    env.report.check(longint'(value) == expected, $sformatf("cycle %0d, %s: PRE_FEC %0d, model %0d",
                                                            last_access(), when, value, expected));
    if (longint'(value) != expected)
      rx_env.scoreboard.record_failure(last_access(), $sformatf("PRE_FEC %0d", expected),
                                       $sformatf("PRE_FEC %0d", value));
    env.report.note($sformatf("cycle %0d, %s: PRE_FEC %0d, model %0d", last_access(), when, value,
                              expected));
  endtask

  // Lock at W = 2 with flips in the first and last frame of the first run, and make the
  // output pause after that run by raising W in the boundary of its 63rd frame. The new W
  // holds block 64 of the run back by one epoch, so nothing is output for about a frame
  // after the 64th. Returns the transmit frame that carries the first frame of the run.
  task automatic cut_start(bit lof, output int first);
    int primer;
    int stop;
    logic [31:0] align_cfg;
    cut_reads = 0;
    if (rx_env.scenario.randomize() with {
          w == CUT_W;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, CUT_W);

    // Declare loss of frame at the first bad marker
    if (lof) begin
      align_cfg = (ALIGN_CFG_RESET & ~header("ACF_ALIGN_CFG_N_LOSS_MASK")) |
          (32'h1 << header("ACF_ALIGN_CFG_N_LOSS_SHIFT"));
      env.apb.write(REG_ALIGN_CFG, align_cfg);
    end

    // Find the primer at sync, so that the flips land in frames not yet sent
    first = -1;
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
    foreach (BOUND_FIRST_FLIPS[i])
      line.add_row_burst(first, BOUND_FIRST_FLIPS[i][0], BOUND_FIRST_FLIPS[i][1], 1);
    foreach (CUT_LAST_FLIPS[i])
      line.add_row_burst(first + pre_fec_run - 1, CUT_LAST_FLIPS[i][0], CUT_LAST_FLIPS[i][1], 1);
    env.report.note($sformatf("sync on frame %0d, flips in frames %0d and %0d", primer, first,
                              first + pre_fec_run - 1));

    // Damage the marker that the aligner judges in the pause
    if (lof) begin
      line.add_row_burst(first + pre_fec_run - 1 + CUT_MARKER_AHEAD, 0, 0, CUT_MARKER_BITS);
      env.report.note($sformatf("marker of frame %0d damaged",
                                first + pre_fec_run - 1 + CUT_MARKER_AHEAD));
    end

    // PRE_FEC holds zero in the first frame of the run
    wait_output_frames(1, (CUT_W + 8) * FRAME_WORDS);
    wait_output_phase(CUT_POLL_PHASE);
    cut_read("second frame of the run");

    // Raise W in the 63rd frame of the run
    stop = vif.cycle + (pre_fec_run + 4) * FRAME_WORDS;
    while (rx_env.predictor.frame_starts.size() < pre_fec_run - 1 && vif.cycle < stop) @(posedge vif.clk);
    wait_output_phase(CUT_POLL_PHASE);
    env.apb.write(REG_RX_CFG, 32'(CUT_LATER_W));
    rx_env.scoreboard.latency_w = CUT_LATER_W;
    env.report.note($sformatf("cycle %0d: W %0d written in output frame %0d", last_access(),
                              CUT_LATER_W, rx_env.predictor.frame_starts.size() - 1));
    wait_output_frames(1, 4 * FRAME_WORDS);
    wait_output_phase(CUT_POLL_PHASE);
    cut_read("64th frame of the run");
  endtask

  // The run was complete in the model when it was cut, and the cut came before the next
  // frame started
  function automatic void cut_check_window(int cut, string what);
    acf_rx_predictor model;
    int ends_before;
    int starts_before;
    longint run_bits;
    longint placed;
    model = rx_env.predictor;
    ends_before = 0;
    starts_before = 0;
    foreach (model.frame_ends[i]) if (model.frame_ends[i] < cut) ends_before++;
    foreach (model.frame_starts[i]) if (model.frame_starts[i] < cut) starts_before++;
    env.report.check(ends_before == pre_fec_run && starts_before == pre_fec_run, $sformatf(
                     "%s in cycle %0d: %0d frames output and %0d started before it, expected %0d",
                     what, cut, ends_before, starts_before, pre_fec_run));
    if (ends_before != pre_fec_run) return;
    run_bits = model_corrected(0, pre_fec_run - 1);
    placed = longint'($size(BOUND_FIRST_FLIPS) + $size(CUT_LAST_FLIPS));
    env.report.check(run_bits == placed, $sformatf(
                     "model: %0d corrected bits in the cut run, %0d flips placed", run_bits,
                     placed));
    env.report.note($sformatf("%s in cycle %0d, %0d cycles after the 64th frame of the run ended, run of %0d corrected bits",
                              what, cut, cut - int'(model.frame_ends[pre_fec_run-1]), run_bits));
  endfunction

  // Reads after the cut, through the re-lock and into the next run
  task automatic cut_after();
    env.wait_frames(2);
    wait_output_frames(2, (CUT_LATER_W + 10) * FRAME_WORDS);
    wait_output_phase(CUT_POLL_PHASE);
    cut_read("second frame after the re-lock");
    finish_e2e(1'b0, 1);
    cut_read("end of the test");
    env.report.check(cut_reads >= 5, $sformatf("%0d reads of PRE_FEC", cut_reads));
  endtask

  // Loss of frame in the pause after the 64th frame of a run
  task automatic test_pre_fec_cut_lof();
    int first;
    int lof;
    read_header();
    watchdog_cycles = (pre_fec_run + 30) * FRAME_WORDS;
    cut_start(1'b1, first);
    if (first < 0) return;
    while (rx_env.predictor.aligner.lof_events.size() == 0 &&
           vif.cycle < line.frame_start[first] + (pre_fec_run + 2 * CUT_LATER_W + 4) * FRAME_WORDS)
      @(posedge vif.clk);
    env.report.check(rx_env.predictor.aligner.lof_events.size() == 1, "the model saw no loss of frame");
    if (rx_env.predictor.aligner.lof_events.size() == 0) return;
    lof = int'(rx_env.predictor.aligner.lof_events[0].cycle);
    cut_check_window(lof, "loss of frame");
    env.wait_cycles(8);
    cut_read("after the loss of frame");
    cut_after();
  endtask

  // RX_SRST in the pause after the 64th frame of a run
  task automatic test_pre_fec_cut_srst();
    int first;
    int srst;
    read_header();
    watchdog_cycles = (pre_fec_run + 30) * FRAME_WORDS;
    cut_start(1'b0, first);
    if (first < 0) return;
    while (rx_env.predictor.frame_ends.size() < pre_fec_run) @(posedge vif.clk);
    env.wait_cycles(CUT_PAUSE_WAIT);
    rx_reset(1'b1);
    srst = last_access();
    cut_check_window(srst, "RX_SRST");
    cut_read("in RX_SRST");
    env.wait_cycles(CUT_RESET_CYCLES);
    rx_reset(1'b0);
    cut_read("after RX_SRST");
    cut_after();
  endtask

  // Run a PRE_FEC cut test by name, returning zero for an unknown name
  task automatic run_pre_fec_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "rx_pre_fec_cut_lof": test_pre_fec_cut_lof();
      "rx_pre_fec_cut_srst": test_pre_fec_cut_srst();
      default: found = 1'b0;
    endcase
  endtask
