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

  // First read that shows a published run, in cycles after its receive boundary
  localparam int PRE_FEC_SHOW = 1;
  localparam int PRE_FEC_POLL_PHASE = 150;
  localparam int PRE_FEC_RESET_CYCLES = 60;

  // A PRE_FEC run with the boundary that publishes it, or would have
  typedef struct {
    int lock;
    int index;
    longint boundary;
    longint value;
    bit published;
  } pre_fec_run_t;

  typedef struct {
    int cycle;
    logic [31:0] value;
    string what;
  } pre_fec_read_t;

  int cut_reads;
  pre_fec_read_t pre_fec_reads[$];

  // Cycles from which a run in progress is cut: each loss of frame of the model and the first
  // cycle of each receive reset, which is the cycle after the CTRL write
  function automatic void pre_fec_cuts(output longint cuts[$]);
    logic [31:0] ctrl;
    ctrl = '0;
    foreach (rx_env.predictor.aligner.lof_events[i])
      cuts.push_back(rx_env.predictor.aligner.lof_events[i].cycle);
    foreach (env.log.apb[i]) begin
      apb_access_t access;
      access = env.log.apb[i];
      if (!access.write || access.slverr || access.addr != REG_CTRL) continue;
      ctrl = merge_write(ctrl, access.data, access.strb, write_mask(REG_CTRL));
      if (ctrl[CTRL_RX_SRST]) cuts.push_back(longint'(access.cycle) + 1);
    end
    cuts.sort();
  endfunction

  // Runs of the model. Each lock starts runs of 64 output frames with its
  // first output frame. A run completes at the receive boundary of the frame after its 64th and
  // is published there, unless loss of frame or a receive reset cut the lock in or before that
  // cycle.
  function automatic void pre_fec_runs(output pre_fec_run_t runs[$]);
    acf_rx_predictor model;
    longint cuts[$];
    model = rx_env.predictor;
    pre_fec_cuts(cuts);
    foreach (model.aligner.sync_cycles[k]) begin
      longint from;
      longint upto;
      longint starts[$];
      longint ends[$];
      from = model.aligner.sync_cycles[k];
      upto = k + 1 < model.aligner.sync_cycles.size() ? model.aligner.sync_cycles[k+1] :
          longint'(32'h7FFF_FFFF);
      foreach (cuts[i])
      if (cuts[i] > from && cuts[i] < upto) begin
        upto = cuts[i];
        break;
      end

      // Collect the frames output in this lock
      foreach (model.frame_starts[i])
        if (model.frame_starts[i] >= from && model.frame_starts[i] < upto) starts.push_back(model.frame_starts[i]);
      foreach (model.frame_ends[i])
        if (model.frame_ends[i] >= from && model.frame_ends[i] < upto) ends.push_back(model.frame_ends[i]);

      // Close the runs whose next frame started in the lock
      for (int r = 0; (r + 1) * pre_fec_run < starts.size() && (r + 1) * pre_fec_run <= ends.size(); r++) begin
        pre_fec_run_t run;
        run.lock = k;
        run.index = r;
        run.boundary = starts[(r+1)*pre_fec_run] + RX_BOUNDARY_LAT;
        run.value = acf_tb_rx_env::sum_between(model.corr_ones, starts[r*pre_fec_run] - 1,
                                               ends[(r+1)*pre_fec_run-1]) +
            acf_tb_rx_env::sum_between(model.corr_zeros, starts[r*pre_fec_run] - 1,
                                       ends[(r+1)*pre_fec_run-1]);
        run.published = run.boundary < upto;
        runs.push_back(run);
      end
    end
  endfunction

  // Value that a read of PRE_FEC in a cycle returns: the last published
  // run whose boundary is at least PRE_FEC_SHOW cycles earlier, zero before the first
  function automatic longint pre_fec_model(int cycle);
    pre_fec_run_t runs[$];
    longint value;
    pre_fec_runs(runs);
    value = 0;
    foreach (runs[i]) if (runs[i].published && runs[i].boundary + PRE_FEC_SHOW <= cycle) value = runs[i].value;
    return value;
  endfunction

  function automatic longint pre_fec_distance(longint boundary, int cycle);
    return boundary > cycle ? boundary - cycle : cycle - boundary;
  endfunction

  // Cycles from a read to the nearest run boundary of the model, for the report
  function automatic string pre_fec_place(int cycle);
    pre_fec_run_t runs[$];
    int nearest;
    pre_fec_runs(runs);
    nearest = -1;
    foreach (runs[i])
    if (nearest < 0 || pre_fec_distance(runs[i].boundary, cycle) <
        pre_fec_distance(runs[nearest].boundary, cycle))
      nearest = i;
    if (nearest < 0) return "no run boundary yet";
    return $sformatf("B %0d of lock %0d run %0d (%0s)", cycle - runs[nearest].boundary,
                     runs[nearest].lock, runs[nearest].index,
                     runs[nearest].published ? "published" : "dropped");
  endfunction

  // Compare one PRE_FEC read with the model
  function automatic void pre_fec_check(pre_fec_read_t read);
    longint expected;
    expected = pre_fec_model(read.cycle);
    cut_reads++;
    env.report.check(longint'(read.value) == expected, $sformatf(
                     "cycle %0d, %s, %s: PRE_FEC %0d, model %0d", read.cycle, read.what,
                     pre_fec_place(read.cycle), read.value, expected));
    if (longint'(read.value) != expected)
      rx_env.scoreboard.record_failure(read.cycle, $sformatf("PRE_FEC %0d", expected),
                                       $sformatf("PRE_FEC %0d", read.value));
    env.report.note($sformatf("cycle %0d, %s, %s: PRE_FEC %0d, model %0d", read.cycle, read.what,
                              pre_fec_place(read.cycle), read.value, expected));
  endfunction

  // Read PRE_FEC and compare it with the model
  task automatic cut_read(string when);
    logic [31:0] value;
    env.apb.read(reg_pre_fec, value);
    pre_fec_reads.push_back('{cycle: last_access(), value: value, what: when});
    pre_fec_check(pre_fec_reads[$]);
  endtask

  // Keep the PRE_FEC reads of a timed plan and compare them with the model
  function automatic void pre_fec_take(timed_access_t done[$]);
    foreach (done[i]) begin
      if (done[i].write || done[i].addr != reg_pre_fec) continue;
      pre_fec_reads.push_back('{cycle: done[i].cycle, value: done[i].data, what: done[i].what});
      pre_fec_check(pre_fec_reads[$]);
    end
  endfunction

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

  // Lock at W = 2 on a line that is clean except for placed flips
  task automatic pre_fec_start();
    pre_fec_reads.delete();
    cut_reads = 0;
    if (rx_env.scenario.randomize() with {
          w == CUT_W;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("scenario constraints failed");
    start_e2e(rx_env.scenario, CUT_W);
  endtask

  // Wait for a lock of the model and give the transmit frame after its primer, which is the
  // first frame the lock outputs, and the index that frame will take among the output frames
  task automatic pre_fec_wait_lock(int lock, output int first_counter, output int first_index);
    int primer;
    int stop;
    first_counter = -1;
    first_index = -1;
    stop = vif.cycle + 12 * FRAME_WORDS;
    while (rx_env.predictor.aligner.sync_cycles.size() <= lock && vif.cycle < stop) @(posedge vif.clk);
    env.report.check(rx_env.predictor.aligner.sync_cycles.size() > lock, $sformatf(
                     "cycle %0d: the model never reached lock %0d", vif.cycle, lock));
    if (rx_env.predictor.aligner.sync_cycles.size() <= lock) return;
    first_index = rx_env.predictor.frame_starts.size();
    primer = -1;
    foreach (line.frame_start[counter])
    if (line.frame_start[counter] <= rx_env.predictor.aligner.sync_cycles[lock] &&
        (primer < 0 || line.frame_start[counter] > line.frame_start[primer]))
      primer = counter;
    first_counter = primer + 1;
    env.report.check(primer >= 0 && (!line.frame_start.exists(first_counter) ||
                     line.frame_start[first_counter] < line.frame_start[primer]), $sformatf(
                     "cycle %0d: frame %0d after the primer %0d already sent", vif.cycle,
                     first_counter, primer));
    env.report.note($sformatf("cycle %0d: lock %0d of the model on primer frame %0d", vif.cycle,
                              lock, primer));
  endtask

  // Draw the flips of a run and place them in its transmit frames
  function automatic void pre_fec_place_run(acf_tb_pre_fec_run plan, int avoid, int first_counter);
    plan.avoid_total = avoid;
    if (plan.randomize() == 0) env.abort("PRE_FEC run constraints failed");
    foreach (plan.flips[i])
      line.add_row_burst(first_counter + plan.flips[i].frame_counter, plan.flips[i].row,
                         plan.flips[i].column, 1);
    env.report.note($sformatf("%0d single flips in transmit frames %0d..%0d, rows %0d and %0d at the ends",
                              plan.total(), first_counter, first_counter + pre_fec_run - 1,
                              plan.first_row, plan.last_row));
  endfunction

  // Wait until the 64th frame of a run starts and give the receive boundary of the frame after
  // it, one frame later while the output runs back to back
  task automatic pre_fec_boundary_ahead(int first_index, int run, output int boundary);
    int last;
    int stop;
    last = first_index + (run + 1) * pre_fec_run - 1;
    boundary = -1;
    stop = vif.cycle + (pre_fec_run + 8) * FRAME_WORDS;
    while (rx_env.predictor.frame_starts.size() <= last && vif.cycle < stop) @(posedge vif.clk);
    env.report.check(rx_env.predictor.frame_starts.size() > last, $sformatf(
                     "cycle %0d: output frame %0d never started", vif.cycle, last));
    if (rx_env.predictor.frame_starts.size() <= last) return;
    boundary = int'(rx_env.predictor.frame_starts[last]) + FRAME_WORDS + RX_BOUNDARY_LAT;
  endtask

  // The frame after the run started where the plan put its boundary
  function automatic void pre_fec_check_boundary(int first_index, int run, int boundary);
    int next;
    next = first_index + (run + 1) * pre_fec_run;
    env.report.check(rx_env.predictor.frame_starts.size() > next &&
                     int'(rx_env.predictor.frame_starts[next]) + RX_BOUNDARY_LAT == boundary,
                     $sformatf("output frame %0d did not start for a boundary in cycle %0d", next,
                               boundary));
  endfunction

  // Every published or dropped run of the model with its flips
  function automatic void pre_fec_check_runs(int expected_totals[$], bit expected_published[$]);
    pre_fec_run_t runs[$];
    pre_fec_runs(runs);
    env.report.check(runs.size() == expected_totals.size(), $sformatf(
                     "the model completed %0d runs, the test planned %0d", runs.size(),
                     expected_totals.size()));
    foreach (runs[i]) begin
      if (i >= expected_totals.size()) break;
      env.report.check(runs[i].value == expected_totals[i] &&
                       runs[i].published == expected_published[i], $sformatf(
                       "model run %0d of lock %0d: %0d corrected bits, %0s at cycle %0d; planned %0d flips, %0s",
                       runs[i].index, runs[i].lock, runs[i].value,
                       runs[i].published ? "published" : "dropped", runs[i].boundary,
                       expected_totals[i], expected_published[i] ? "published" : "dropped"));
    end
  endfunction

  // Reads of PRE_FEC in the cycle before a run boundary and in the cycle after it, then in
  // the boundary cycle of the next run and two cycles after it
  task automatic test_pre_fec_latency();
    acf_tb_pre_fec_run plans[2];
    int first_counter;
    int first_index;
    int offsets[2][2] = '{'{-1, 1}, '{0, 2}};
    int totals[$];
    bit published[$];
    read_header();
    watchdog_cycles = (2 * pre_fec_run + 30) * FRAME_WORDS;
    pre_fec_start();
    rx_env.scoreboard.check_latency = 1'b1;
    pre_fec_wait_lock(0, first_counter, first_index);
    if (first_counter < 0) return;
    foreach (plans[r]) begin
      plans[r] = new(seed + 7 * r, pre_fec_run);
      pre_fec_place_run(plans[r], r == 0 ? 0 : plans[r-1].total(),
                        first_counter + r * pre_fec_run);
      totals.push_back(plans[r].total());
      published.push_back(1'b1);
    end

    // Read zero in the first frame of the first run
    wait_output_frames(1, (CUT_W + 8) * FRAME_WORDS);
    wait_output_phase(PRE_FEC_POLL_PHASE);
    cut_read("first frame of the first run");

    // Read around each run end
    foreach (plans[r]) begin
      timed_access_t plan[$];
      timed_access_t done[$];
      int boundary;
      pre_fec_boundary_ahead(first_index, r, boundary);
      if (boundary < 0) return;
      env.report.note($sformatf("run %0d: boundary due in cycle %0d", r, boundary));
      for (int k = 0; k < $size(offsets, 2); k++)
        plan.push_back(timed_read(boundary + offsets[r][k], reg_pre_fec, $sformatf(
                                  "run %0d, B %0d", r, offsets[r][k])));
      timed_accesses(plan, done);
      pre_fec_take(done);
      pre_fec_check_boundary(first_index, r, boundary);
    end

    wait_output_phase(PRE_FEC_POLL_PHASE);
    cut_read("second frame after the second run");
    finish_e2e(1'b1, 2);
    cut_read("end of the test");
    pre_fec_check_runs(totals, published);
  endtask

  // RX_SRST written in the boundary cycle of a run, which publishes it, then after a re-lock
  // in the cycle before a boundary, which makes that boundary the first cycle of the reset and
  // drops the run
  task automatic test_pre_fec_srst_edge();
    acf_tb_pre_fec_run plans[2];
    int totals[$];
    bit published[$];
    int write_offsets[2] = '{0, -1};
    int last_counter;
    int last_index;
    read_header();
    watchdog_cycles = (2 * pre_fec_run + 40) * FRAME_WORDS;
    pre_fec_start();
    foreach (plans[lock]) begin
      timed_access_t plan[$];
      timed_access_t done[$];
      int first_counter;
      int first_index;
      int boundary;
      int write;
      logic [31:0] ctrl;

      // Place the flips of the first run of this lock
      pre_fec_wait_lock(lock, first_counter, first_index);
      if (first_counter < 0) return;
      plans[lock] = new(seed + 11 * lock, pre_fec_run);
      pre_fec_place_run(plans[lock], lock == 0 ? 0 : plans[lock-1].total(), first_counter);
      totals.push_back(plans[lock].total());
      published.push_back(write_offsets[lock] >= 0);
      wait_output_frames(2, (CUT_W + 8) * FRAME_WORDS);
      wait_output_phase(PRE_FEC_POLL_PHASE);
      cut_read($sformatf("second frame of lock %0d", lock));

      // Write RX_SRST at the planned offset from the boundary and read in the reset
      pre_fec_boundary_ahead(first_index, 0, boundary);
      if (boundary < 0) return;
      write = boundary + write_offsets[lock];
      env.ctrl[CTRL_RX_SRST] = 1'b1;
      ctrl = env.ctrl;
      plan.push_back(timed_write(write, REG_CTRL, ctrl, "RX_SRST set"));
      plan.push_back(timed_read(write + 2, reg_pre_fec, "in RX_SRST"));
      plan.push_back(timed_read(write + 4, reg_pre_fec, "in RX_SRST"));
      env.report.note($sformatf("lock %0d: boundary due in cycle %0d, RX_SRST written in cycle %0d",
                                lock, boundary, write));
      timed_accesses(plan, done);
      pre_fec_take(done);
      pre_fec_check_boundary(first_index, 0, boundary);
      env.wait_cycles(PRE_FEC_RESET_CYCLES);
      cut_read("late in RX_SRST");
      rx_reset(1'b0);
      cut_read("after RX_SRST");
    end

    // Check that PRE_FEC keeps the published run into the next lock
    pre_fec_wait_lock(2, last_counter, last_index);
    wait_output_frames(2, (CUT_W + 10) * FRAME_WORDS);
    wait_output_phase(PRE_FEC_POLL_PHASE);
    cut_read("second frame of the last lock");
    finish_e2e(1'b0, 1);
    cut_read("end of the test");
    pre_fec_check_runs(totals, published);
  endtask

  // Run a PRE_FEC cut test by name, returning zero for an unknown name
  task automatic run_pre_fec_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "rx_pre_fec_cut_lof": test_pre_fec_cut_lof();
      "rx_pre_fec_cut_srst": test_pre_fec_cut_srst();
      "rx_pre_fec_latency": test_pre_fec_latency();
      "rx_pre_fec_srst_edge": test_pre_fec_srst_edge();
      default: found = 1'b0;
    endcase
  endtask
