// Receive shadow sweeps of W and client loopback

  localparam int SWEEP_EPOCH_CYCLES = 320;
  localparam int SWEEP_DUE_PHASE = 48;
  localparam int SWEEP_GAIN_MAX = 18;
  localparam int SWEEP_OUT_TO_BOUNDARY = OUT_LAT + RX_BOUNDARY_LAT;
  localparam int SWEEP_LOOP_START = 2;
  localparam int SWEEP_FRAME_SPACING = 2;
  localparam int SWEEP_EPOCH_SPACING = 2;
  localparam int SWEEP_READ_PHASES[6] = '{60, 100, 150, 200, 250, 280};
  localparam int SWEEP_GUARD = 24;
  localparam int SWEEP_TAIL_EPOCHS = 3;
  localparam int SWEEP_TAIL_FRAMES = 2;
  localparam int SWEEP_LOOP_W = 2;
  localparam int SWEEP_STATUS_W_LSB = 7;
  localparam int SWEEP_CASES = 3;
  localparam int SWEEP_SEARCH_BLOCKS = 40;
  localparam int SWEEP_NEAR = 4;

  typedef struct {
    int number;
    longint start;
    int w;
  } sweep_epoch_t;

  typedef struct {
    int cycle;
    int w_in_use;
  } sweep_read_t;

  // A write at an offset from the receive boundary of a block or from an epoch start, a step
  // of blocks or epochs after the target of the write before. A write with near set goes to
  // the next boundary that falls up to four cycles after (1) or before (-1) an epoch start.
  typedef struct {
    bit at_epoch;
    int near;
    int step;
    int offset;
    logic [11:0] addr;
    logic [31:0] data;
    int target;
    int cycle;
  } sweep_write_t;

  typedef struct {
    int cycle;
    bit valid;
    client_t data;
    int dest;
    bit user;
  } sweep_beat_t;

  acf_tb_sweep_scenario sweep;
  sweep_epoch_t sweep_epochs[$];
  longint sweep_starts[int];
  int sweep_gains[int];
  int sweep_blocks[$];
  sweep_read_t sweep_reads[$];
  sweep_write_t sweep_done[$];
  bit sweep_reading;
  bit sweep_looping;
  sweep_beat_t sweep_loop_beats[$];
  bit sweep_loop_at[longint];
  int sweep_withheld[int];
  int sweep_decoded[int];

  // Note the epochs and the output starts of the receive model after each of its steps
  task automatic sweep_watch_model();
    int last;
    last = 0;
    forever begin
      acf_core_model core;
      @(negedge vif.clk);
      #(CLOCK_PERIOD / 4);
      core = rx_env.predictor.model.core;
      if (core.epoch != last && core.epoch != 0)
        sweep_epochs.push_back('{number: core.epoch, start: core.epoch_start, w: core.w_now});
      last = core.epoch;
      foreach (core.out_blocks[i]) begin
        int block;
        block = core.out_blocks[i].block;
        if (sweep_starts.exists(block)) continue;
        sweep_starts[block] = core.out_blocks[i].start;
        sweep_gains[block] = core.out_blocks[i].gain;
        sweep_blocks.push_back(block);
      end
    end
  endtask

  function automatic int sweep_epoch_now();
    return sweep_epochs.size() == 0 ? 0 : sweep_epochs[$].number;
  endfunction

  // Start of an epoch, recorded or still to come
  function automatic longint sweep_epoch_start(int number);
    if (sweep_epochs.size() == 0) return -1;
    foreach (sweep_epochs[i]) if (sweep_epochs[i].number == number) return sweep_epochs[i].start;
    return sweep_epochs[$].start + longint'(SWEEP_EPOCH_CYCLES) * (number - sweep_epochs[$].number);
  endfunction

  function automatic longint sweep_boundary(int block);
    return sweep_starts[block] + SWEEP_OUT_TO_BOUNDARY;
  endfunction

  function automatic bit sweep_near(longint at, longint other);
    return at > other - SWEEP_GUARD && at < other + SWEEP_GUARD;
  endfunction

  // A STATUS read completing in a cycle keeps clear of every boundary that can come near it:
  // the known ones, the one that follows the last known start, and the ones of blocks that
  // start at their due cycle in this epoch or the next
  function automatic bit sweep_quiet(longint at, longint write_cycle);
    int last;
    if (write_cycle >= 0 && sweep_near(at, write_cycle)) return 1'b0;
    for (int i = sweep_blocks.size() - 1; i >= 0 && i >= sweep_blocks.size() - 4; i--)
      if (sweep_near(at, sweep_boundary(sweep_blocks[i]))) return 1'b0;
    if (sweep_blocks.size() != 0) begin
      last = sweep_blocks[$];
      if (sweep_near(at, sweep_boundary(last) + SWEEP_EPOCH_CYCLES - sweep_gains[last])) return 1'b0;
    end
    for (int m = 0; m < 2; m++)
      if (sweep_near(at, sweep_epoch_start(sweep_epoch_now() + m) + SWEEP_DUE_PHASE + SWEEP_OUT_TO_BOUNDARY))
        return 1'b0;
    return 1'b1;
  endfunction

  task automatic sweep_read_status();
    logic [31:0] value;
    env.apb.read(REG_STATUS, value);
    sweep_reads.push_back('{cycle: last_access(), w_in_use: int'(value[SWEEP_STATUS_W_LSB+:3])});
  endtask

  // Complete a planned write in its cycle
  task automatic sweep_write_at(sweep_write_t entry);
    bit in_time;
    in_time = vif.cycle < entry.cycle - bound_lead;
    env.report.check(in_time, $sformatf("cycle %0d: too late for a write completing in cycle %0d",
                                        vif.cycle, entry.cycle));
    if (!in_time) return;
    wait_until_cycle(entry.cycle - bound_lead);
    env.apb.write(entry.addr, entry.data);
    env.report.check(last_access() == entry.cycle, $sformatf(
                     "write of 0x%03h completed in cycle %0d, planned for %0d", entry.addr,
                     last_access(), entry.cycle));
    entry.cycle = last_access();
    sweep_done.push_back(entry);
    env.report.note($sformatf("cycle %0d: 0x%08h written to 0x%03h, %0d cycles from %s %0d",
                              entry.cycle, entry.data, entry.addr, entry.offset,
                              entry.at_epoch ? "the start of epoch" : "the boundary of block",
                              entry.target));
  endtask

  // Cycles from the epoch start before a cycle, and to the epoch start after it
  function automatic void sweep_epoch_distance(longint cycle, output longint since_start,
                                               output longint to_next);
    longint start;
    start = sweep_epochs[$].start;
    while (start > cycle) start -= SWEEP_EPOCH_CYCLES;
    while (start + SWEEP_EPOCH_CYCLES <= cycle) start += SWEEP_EPOCH_CYCLES;
    since_start = cycle - start;
    to_next = start + SWEEP_EPOCH_CYCLES - cycle;
  endfunction

  // First known block after a given one whose boundary lies near an epoch start as asked,
  // still in time for a write, or -1
  function automatic int sweep_find_near(int from, int near, int offset);
    foreach (sweep_blocks[i]) begin
      longint since_start;
      longint to_next;
      int block;
      block = sweep_blocks[i];
      if (block <= from || sweep_boundary(block) + offset - bound_lead - 1 <= vif.cycle) continue;
      sweep_epoch_distance(sweep_boundary(block), since_start, to_next);
      if (near > 0 && since_start <= SWEEP_NEAR) return block;
      if (near < 0 && to_next <= SWEEP_NEAR) return block;
    end
    return -1;
  endfunction

  // Make the planned writes in their cycles, and read STATUS once an epoch in between while
  // reading is on
  task automatic sweep_drive(sweep_write_t plan[$], int tail_epochs);
    int k;
    int target_block;
    int target_epoch;
    int read_epoch;
    int stop_epoch;
    int search_from;
    int near_block;
    k = 0;
    search_from = -1;
    near_block = -1;
    target_block = -1;
    target_epoch = -1;
    read_epoch = sweep_epoch_now() + 1;
    stop_epoch = plan.size() == 0 ? sweep_epoch_now() + tail_epochs : 1 << 30;
    @(negedge vif.clk);
    #(CLOCK_PERIOD * 3 / 8);
    while (k < plan.size() || sweep_epoch_now() < stop_epoch) begin
      longint write_cycle;
      bit read_made;

      // Place the next write once the cycle of its boundary is known
      write_cycle = -1;
      if (k < plan.size()) begin
        if (plan[k].at_epoch) begin
          if (target_epoch < 0) target_epoch = sweep_epoch_now() + plan[k].step;
          write_cycle = sweep_epoch_start(target_epoch) + plan[k].offset;
        end else if (plan[k].near != 0) begin
          if (search_from < 0) search_from = target_block < 0 ? sweep_blocks[$] : target_block;
          if (near_block < 0) near_block = sweep_find_near(search_from, plan[k].near, plan[k].offset);
          if (near_block >= 0) begin
            target_block = near_block;
            write_cycle = sweep_boundary(target_block) + plan[k].offset;
          end else if (sweep_blocks[$] > search_from + SWEEP_SEARCH_BLOCKS) begin
            env.report.check(1'b0, $sformatf(
                             "no boundary %0s an epoch start in blocks %0d to %0d",
                             plan[k].near > 0 ? "just after" : "just before", search_from + 1,
                             sweep_blocks[$]));
            target_block = sweep_blocks[$];
            search_from = -1;
            k++;
            continue;
          end
        end else begin
          if (target_block < 0)
            target_block = (sweep_blocks.size() == 0 ? 0 : sweep_blocks[$]) + plan[k].step;
          if (sweep_starts.exists(target_block))
            write_cycle = sweep_boundary(target_block) + plan[k].offset;
        end
      end
      if (write_cycle >= 0 && vif.cycle >= write_cycle - bound_lead - 1) begin
        sweep_write_t entry;
        entry = plan[k];
        entry.target = plan[k].at_epoch ? target_epoch : target_block;
        entry.cycle = int'(write_cycle);
        sweep_write_at(entry);
        search_from = -1;
        near_block = -1;
        k++;
        if (k < plan.size() && plan[k].at_epoch && target_epoch >= 0) target_epoch += plan[k].step;
        if (k < plan.size() && !plan[k].at_epoch && plan[k].near == 0) target_block += plan[k].step;
        if (k == plan.size()) stop_epoch = sweep_epoch_now() + tail_epochs;
        continue;
      end

      // Read STATUS at the first quiet phase of the epoch
      read_made = 1'b0;
      if (sweep_reading && sweep_epochs.size() != 0 && sweep_epoch_now() >= read_epoch)
        foreach (SWEEP_READ_PHASES[p]) begin
          longint at;
          at = sweep_epochs[$].start + SWEEP_READ_PHASES[p];
          if (vif.cycle != at - bound_lead - 1 || !sweep_quiet(at, write_cycle)) continue;
          wait_until_cycle(int'(at) - bound_lead);
          sweep_read_status();
          read_epoch = sweep_epoch_now() + 1;
          read_made = 1'b1;
          break;
        end
      if (read_made) continue;
      @(negedge vif.clk);
      #(CLOCK_PERIOD * 3 / 8);
    end
  endtask

  // RX_CFG.W in the shadow at an epoch start, loaded at the last receive boundary before it.
  // No W is written between lock and the first boundary, so before it the register gives it.
  function automatic int sweep_shadow_w(longint start);
    longint load;
    load = start;
    foreach (rx_env.predictor.boundaries[i])
      if (rx_env.predictor.boundaries[i] < start) load = rx_env.predictor.boundaries[i];
    return w_of(rx_env.reg_before(REG_RX_CFG, int'(load)));
  endfunction

  // Window of every recorded epoch by the shadow rules and w_m = min(W_m, w_(m-1) + 1)
  function automatic void sweep_windows(output int expected[int]);
    foreach (sweep_epochs[i]) begin
      int m;
      int requested;
      m = sweep_epochs[i].number;
      if (m == 1 || !expected.exists(m - 1)) begin
        expected[m] = 1;
        continue;
      end
      requested = sweep_shadow_w(sweep_epochs[i].start);
      expected[m] = requested < expected[m-1] + 1 ? requested : expected[m-1] + 1;
    end
  endfunction

  // Epoch whose start is the last one before a cycle, as an index into the records
  function automatic int sweep_epoch_of(longint cycle);
    int found;
    found = -1;
    foreach (sweep_epochs[i]) if (sweep_epochs[i].start < cycle) found = i;
    return found;
  endfunction

  // The model's epochs and STATUS.W_IN_USE against the windows the specification gives
  function automatic void sweep_check_windows(const ref int expected[int]);
    int wrong_model;
    int wrong_port;
    int first;
    int last;
    bit read_in[int];
    wrong_model = 0;
    wrong_port = 0;
    env.report.check(sweep_epochs.size() > 2 && sweep_epochs[0].number == 1, $sformatf(
                     "%0d epochs recorded, the first numbered %0d", sweep_epochs.size(),
                     sweep_epochs.size() == 0 ? 0 : sweep_epochs[0].number));
    foreach (sweep_epochs[i]) begin
      if (i > 0)
        env.report.check(sweep_epochs[i].number == sweep_epochs[i-1].number + 1 &&
                         sweep_epochs[i].start == sweep_epochs[i-1].start + SWEEP_EPOCH_CYCLES ||
                         sweep_epochs[i-1].number == 1, $sformatf(
                         "epoch %0d starts in cycle %0d after epoch %0d in cycle %0d",
                         sweep_epochs[i].number, sweep_epochs[i].start, sweep_epochs[i-1].number,
                         sweep_epochs[i-1].start));
      if (sweep_epochs[i].w == expected[sweep_epochs[i].number]) continue;
      wrong_model++;
      if (wrong_model <= SWEEP_CASES)
        $display("tb_top: FAIL model epoch %0d from cycle %0d runs window %0d, the shadow rules give %0d",
                 sweep_epochs[i].number, sweep_epochs[i].start, sweep_epochs[i].w,
                 expected[sweep_epochs[i].number]);
    end
    env.report.check(wrong_model == 0, $sformatf("%0d model epochs off the window of the shadow rules",
                                                 wrong_model));

    foreach (sweep_reads[r]) begin
      int i;
      int want;
      i = sweep_epoch_of(sweep_reads[r].cycle);
      if (i < 0) continue;
      read_in[sweep_epochs[i].number] = 1'b1;
      want = expected[sweep_epochs[i].number];
      if (sweep_reads[r].w_in_use == want) continue;
      wrong_port++;
      if (wrong_port <= SWEEP_CASES)
        rx_env.scoreboard.record_failure(sweep_reads[r].cycle, $sformatf(
                                         "STATUS.W_IN_USE %0d in epoch %0d (started in cycle %0d)",
                                         want, sweep_epochs[i].number, sweep_epochs[i].start),
                                         $sformatf("%0d", sweep_reads[r].w_in_use));
    end
    env.report.check(wrong_port == 0, $sformatf("%0d of %0d STATUS reads off the window of the shadow rules",
                                                wrong_port, sweep_reads.size()));

    // Every epoch from the first write to the last read was read
    first = sweep_done.size() == 0 ? -1 : sweep_epoch_of(sweep_done[0].cycle);
    last = sweep_reads.size() == 0 ? -1 : sweep_epoch_of(sweep_reads[$].cycle);
    env.report.check(first >= 0 && last > first, $sformatf(
                     "STATUS read in epochs up to index %0d, first write in index %0d", last, first));
    for (int i = first; i <= last && first >= 0; i++)
      env.report.check(read_in.exists(sweep_epochs[i].number), $sformatf(
                       "no STATUS read in epoch %0d from cycle %0d", sweep_epochs[i].number,
                       sweep_epochs[i].start));
    env.report.note($sformatf("%0d epochs, %0d STATUS reads, %0d model and %0d design windows off the shadow rules",
                              sweep_epochs.size(), sweep_reads.size(), wrong_model, wrong_port));
  endfunction

  // Where each W write was loaded and which epoch adopted it, with loads just before and just
  // after an epoch start among them
  function automatic void sweep_note_adoptions(const ref int expected[int]);
    int just_before;
    int just_after;
    just_before = 0;
    just_after = 0;
    foreach (sweep_done[k]) begin
      longint load;
      int i;
      if (sweep_done[k].addr != REG_RX_CFG) continue;
      load = -1;
      foreach (rx_env.predictor.boundaries[b])
      if (rx_env.predictor.boundaries[b] > sweep_done[k].cycle) begin
        load = rx_env.predictor.boundaries[b];
        break;
      end
      i = load < 0 ? -1 : sweep_epoch_of(load + 1);
      if (i < 0 || i + 1 >= sweep_epochs.size()) continue;
      if (sweep_epochs[i+1].start - load <= SWEEP_NEAR) just_before++;
      if (load - sweep_epochs[i].start <= SWEEP_NEAR) just_after++;
      env.report.note($sformatf(
                      "W %0d written in cycle %0d, loaded at the boundary in cycle %0d, adopted by epoch %0d from cycle %0d with window %0d",
                      w_of(sweep_done[k].data), sweep_done[k].cycle, load, sweep_epochs[i+1].number,
                      sweep_epochs[i+1].start, expected[sweep_epochs[i+1].number]));
    end
    env.report.check(just_before > 0 && just_after > 0, $sformatf(
                     "%0d W loads up to %0d cycles before an epoch start and %0d up to %0d after it, expected some of each",
                     just_before, SWEEP_NEAR, just_after, SWEEP_NEAR));
  endfunction

  // Output start of every block by the output timing recurrence of the architecture document,
  // against the model. A block that starts after its due cycle is output in catch-up, and one
  // that is due after the end of the previous block waits.
  function automatic void sweep_check_timing(const ref int expected[int]);
    longint follow;
    int gain;
    int wrong;
    int checked;
    int catchups;
    longint pauses;
    wrong = 0;
    checked = 0;
    catchups = 0;
    pauses = 0;
    follow = -1;
    gain = 0;
    env.report.check(sweep_blocks.size() != 0 && sweep_blocks[0] == 1, $sformatf(
                     "first output block %0d, expected block 1 after the primer",
                     sweep_blocks.size() == 0 ? -1 : sweep_blocks[0]));
    foreach (sweep_blocks[b]) begin
      int t;
      int close;
      longint due;
      longint start;
      t = sweep_blocks[b];
      close = -1;
      foreach (sweep_epochs[i])
      if (sweep_epochs[i].number - expected[sweep_epochs[i].number] >= t) begin
        close = i;
        break;
      end
      if (close < 0) break;
      due = sweep_epochs[close].start + SWEEP_DUE_PHASE;
      start = (follow < 0 || due > follow) ? due : follow;
      if (follow >= 0 && start > follow) pauses += start - follow;
      gain = start - due > SWEEP_GAIN_MAX ? SWEEP_GAIN_MAX : int'(start - due);
      if (gain > 0) catchups++;
      checked++;
      if (start != sweep_starts[t]) begin
        wrong++;
        if (wrong <= SWEEP_CASES)
          $display("tb_top: FAIL block %0d closes in epoch %0d, due in cycle %0d, starts by the recurrence in cycle %0d, the model starts it in %0d",
                   t, sweep_epochs[close].number, due, start, sweep_starts[t]);
      end
      follow = start + SWEEP_EPOCH_CYCLES - gain;
    end
    env.report.check(checked > 0 && wrong == 0, $sformatf(
                     "%0d of %0d block output starts off the recurrence", wrong, checked));
    env.report.note($sformatf("%0d block starts by the recurrence: %0d catch-up frames, %0d pause cycles",
                              checked, catchups, pauses));
  endfunction

  // The boundary of every output block, as the model places the receive shadow loads
  function automatic void sweep_check_boundaries();
    bit loaded[longint];
    int missing;
    int checked;
    missing = 0;
    checked = 0;
    foreach (rx_env.predictor.boundaries[i]) loaded[rx_env.predictor.boundaries[i]] = 1'b1;
    foreach (sweep_blocks[b]) begin
      if (sweep_boundary(sweep_blocks[b]) > rx_env.predictor.boundaries[$]) break;
      checked++;
      if (!loaded.exists(sweep_boundary(sweep_blocks[b]))) missing++;
    end
    env.report.check(checked > 0 && missing == 0, $sformatf(
                     "%0d of %0d output blocks without a receive boundary %0d cycles after their start",
                     missing, checked, SWEEP_OUT_TO_BOUNDARY));
  endfunction

  // Single line errors in transmit frames still to come
  function automatic void sweep_place_flips();
    for (int f = 0; f < SWEEP_FLIP_FRAMES; f++)
      for (int i = 0; i < sweep.flips_per_frame; i++)
        line.add_row_burst(f, sweep.flip_rows[f][i], sweep.flip_columns[f][i], 1);
  endfunction

  // W written in every cycle from four before to two after a receive boundary, through
  // decreases, increases and a neighbouring step, then around epoch starts
  task automatic test_sweep_w();
    sweep_write_t plan[$];
    int values[$];
    int window;
    watchdog_cycles = 220 * FRAME_WORDS;
    if (sweep.randomize() with {
          far_low == W_MIN;
          far_high == W_MAX;
          w == far_high;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("sweep constraints failed");
    env.report.note(sweep.describe_sweep());
    window = sweep.far_high;
    start_e2e(sweep, window);
    sweep_place_flips();
    rx_env.scoreboard.latency_w = window;
    bound_calibrate();
    wait_output_frames(2, (window + 10) * FRAME_WORDS);

    // Drop to far_low from the steady window. The catch-up moves the boundary 18 cycles a
    // frame against the epochs, so that boundaries come just after and just before an epoch
    // start, where the neighbouring value and then far_low are loaded.
    plan.push_back('{at_epoch: 1'b0, near: 0, step: 1, offset: sweep.boundary_offsets[0],
                     addr: REG_RX_CFG, data: 32'(sweep.far_low), target: -1, cycle: -1});
    plan.push_back('{at_epoch: 1'b0, near: 1, step: 0, offset: sweep.epoch_near_offsets[0],
                     addr: REG_RX_CFG, data: 32'(sweep.near_low), target: -1, cycle: -1});
    plan.push_back('{at_epoch: 1'b0, near: -1, step: 0, offset: sweep.epoch_near_offsets[1],
                     addr: REG_RX_CFG, data: 32'(sweep.far_low), target: -1, cycle: -1});

    // Each boundary offset through the chain of W values
    sweep.chain(values);
    foreach (sweep.boundary_offsets[i])
      foreach (values[v])
        plan.push_back('{at_epoch: 1'b0, near: 0, step: SWEEP_FRAME_SPACING,
                         offset: sweep.boundary_offsets[i], addr: REG_RX_CFG,
                         data: 32'(values[v]), target: -1, cycle: -1});

    // Each epoch offset, between the neighbouring values
    foreach (sweep.epoch_offsets[i])
      plan.push_back('{at_epoch: 1'b1, near: 0, step: SWEEP_EPOCH_SPACING,
                       offset: sweep.epoch_offsets[i], addr: REG_RX_CFG,
                       data: 32'(i % 2 == 0 ? sweep.near_high : sweep.near_low), target: -1,
                       cycle: -1});
    sweep_reading = 1'b1;
    sweep_drive(plan, SWEEP_TAIL_EPOCHS);
    sweep_reading = 1'b0;
    finish_e2e(1'b1, SWEEP_TAIL_FRAMES);

    begin
      int expected[int];
      sweep_windows(expected);
      sweep_check_windows(expected);
      sweep_check_timing(expected);
      sweep_note_adoptions(expected);
    end
    sweep_check_boundaries();
    env.report.check(rx_env.predictor.model.deframer.lock_count == 1, $sformatf(
                     "%0d locks, the sweep needs one", rx_env.predictor.model.deframer.lock_count));
  endtask

  // CLIENT_LOOPBACK in use on m_client in a cycle: the value loaded at the last receive
  // boundary B with B + 2 up to that cycle
  function automatic bit sweep_looped(longint cycle);
    for (int i = rx_env.predictor.boundaries.size() - 1; i >= 0; i--) begin
      longint boundary;
      boundary = rx_env.predictor.boundaries[i];
      if (boundary + SWEEP_LOOP_START > cycle) continue;
      if (!sweep_loop_at.exists(boundary)) begin
        logic [31:0] value;
        value = rx_env.reg_before(REG_LINE_CFG, int'(boundary));
        sweep_loop_at[boundary] = value[LINE_CLIENT_LOOPBACK];
      end
      return sweep_loop_at[boundary];
    end
    return 1'b0;
  endfunction

  // Sort m_client between the decoded words, compared with the model as they come, and the
  // looped cycles, kept for the slot stream. Model words due in a looped cycle are withheld.
  task automatic sweep_loop_monitor();
    forever begin
      int cycle;
      @(posedge vif.clk);
      if (!own_predicting) continue;
      cycle = vif.cycle;
      if (sweep_looped(cycle)) begin
        sweep_loop_beats.push_back('{cycle: cycle, valid: vif.m_client_tvalid === 1'b1,
                                     data: vif.m_client_tdata, dest: int'(vif.m_client_tdest),
                                     user: vif.m_client_tuser === 1'b1});
        while (rx_env.predictor.clients.size() != 0 && rx_env.predictor.clients[0].cycle == cycle) begin
          client_record_t record;
          record = rx_env.predictor.clients.pop_front();
          sweep_withheld[record.frame]++;
        end
        rx_env.scoreboard.sample_client(cycle, 1'b0, '0, 0, 1'b0);
      end else begin
        if (rx_env.predictor.clients.size() != 0 && rx_env.predictor.clients[0].cycle == cycle)
          sweep_decoded[rx_env.predictor.clients[0].frame]++;
        rx_env.scoreboard.sample_client(cycle, vif.m_client_tvalid === 1'b1, vif.m_client_tdata,
                                        int'(vif.m_client_tdest), vif.m_client_tuser === 1'b1);
      end
      if (vif.m_gcc_tvalid === 1'b1 && vif.m_gcc_tready === 1'b1)
        rx_env.scoreboard.sample_gcc(cycle, vif.m_gcc_tdata);
    end
  endtask

  // Each looped cycle against the transmit slot stream: the slot that left its FIFO in the
  // cycle before, with its channel and tuser low, and tvalid low when no slot left
  function automatic void sweep_check_loop_stream(int channels);
    int slot_frame[int];
    int slot_index[int];
    int wrong;
    int words;
    foreach (line.frame_start[f])
      for (int j = 0; j < FRAME_SLOTS; j++) begin
        int leave;
        leave = line.frame_start[f] + slot_word(j) - L_TX;
        slot_frame[leave] = f;
        slot_index[leave] = j;
      end
    wrong = 0;
    words = 0;
    foreach (sweep_loop_beats[i]) begin
      sweep_beat_t beat;
      int leave;
      bit valid;
      client_t data;
      int dest;
      string expected;
      beat = sweep_loop_beats[i];
      leave = beat.cycle - 1;
      valid = slot_frame.exists(leave);
      data = '0;
      dest = 0;
      if (valid && !line.tx_seen.exists(line.frame_start[slot_frame[leave]] + FRAME_WORDS - 1)) begin
        wrong++;
        env.report.check(1'b0, $sformatf("cycle %0d: transmit frame %0d not kept", beat.cycle,
                                         slot_frame[leave]));
        continue;
      end
      if (valid) begin
        data = sent_slot(slot_frame[leave], slot_index[leave]);
        dest = slot_index[leave] % channels;
        words++;
      end
      if (beat.valid == valid && (!valid || (beat.data == data && beat.dest == dest && !beat.user)))
        continue;
      wrong++;
      expected = valid ? $sformatf("slot %0d of transmit frame %0d, %s", slot_index[leave],
                                   slot_frame[leave], rx_env.scoreboard.word_text(data, dest, 1'b0)) :
          "m_client_tvalid low";
      if (wrong <= SWEEP_CASES)
        rx_env.scoreboard.record_failure(beat.cycle, expected, beat.valid ?
                                         rx_env.scoreboard.word_text(beat.data, beat.dest, beat.user) :
                                         "m_client_tvalid low");
    end
    env.report.check(words > 0 && wrong == 0, $sformatf(
                     "%0d of %0d looped cycles off the transmit slot stream (%0d slot words)", wrong,
                     sweep_loop_beats.size(), words));
    env.report.note($sformatf("%0d looped cycles carry %0d slot words", sweep_loop_beats.size(), words));
  endfunction

  // Every output frame is looped or decoded as a whole, by the value loaded at its own boundary
  function automatic void sweep_check_loop_frames(int switches);
    int looped_frames;
    int wrong;
    looped_frames = 0;
    wrong = 0;
    foreach (sweep_withheld[block]) begin
      bit looped;
      if (!sweep_starts.exists(block)) continue;
      looped = sweep_looped(sweep_boundary(block) + SWEEP_LOOP_START);
      if (looped && !sweep_decoded.exists(block) && sweep_withheld[block] == FRAME_SLOTS) looped_frames++;
      else begin
        wrong++;
        if (wrong <= SWEEP_CASES)
          $display("tb_top: FAIL block %0d, loopback %0d at its boundary: %0d model words withheld, %0d decoded",
                   block, looped, sweep_withheld[block],
                   sweep_decoded.exists(block) ? sweep_decoded[block] : 0);
      end
    end
    foreach (sweep_decoded[block])
      if (sweep_starts.exists(block) && sweep_looped(sweep_boundary(block) + SWEEP_LOOP_START)) begin
        wrong++;
        if (wrong <= SWEEP_CASES)
          $display("tb_top: FAIL block %0d has %0d decoded words with loopback on at its boundary",
                   block, sweep_decoded[block]);
      end
    env.report.check(wrong == 0 && looped_frames == switches, $sformatf(
                     "%0d output frames looped whole, %0d expected, %0d frames split or misplaced",
                     looped_frames, switches, wrong));
  endfunction

  // CLIENT_LOOPBACK switched on at each offset from a receive boundary and off at the same
  // offset from the next one, with m_client checked in every cycle
  task automatic test_sweep_loopback();
    sweep_write_t plan[$];
    int channels;
    watchdog_cycles = 60 * FRAME_WORDS;
    if (sweep.randomize() with {
          w == SWEEP_LOOP_W;
          chan != CHAN_1X400;
          ratio_code == 0;
          burst_length == 0;
          gcc_overflow == 0;
        } == 0)
      env.abort("sweep constraints failed");
    env.report.note(sweep.describe_sweep());
    channels = chan_number(2'(sweep.chan));

    // Lock with the own model, so that looped cycles can be taken from the scoreboard
    line.keep_words = 1'b1;
    env.tx_reset(1'b1);
    rx_reset(1'b1);
    env.apb.write(REG_RX_CFG, 32'(SWEEP_LOOP_W));
    env.apb.write(REG_ALIGN_CFG, ALIGN_CFG_RESET);
    env.apb.write(REG_LINE_CFG, 32'h0);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    line.channel.offset = sweep.offset;
    apply_scenario(sweep);
    set_dests(sweep.chan);
    own_predicting = 1'b1;
    rx_reset(1'b0);
    env.client.enabled = 1'b1;
    env.gcc.enabled = 1'b1;
    env.tx_start(2'(sweep.chan));
    sweep_place_flips();
    rx_env.read_counters();
    bound_calibrate();
    wait_output_frames(2, (SWEEP_LOOP_W + 10) * FRAME_WORDS);
    env.report.check(rx_env.predictor.boundaries.size() != 0, "no receive boundary before the first switch");

    // On and off a frame apart at each offset
    foreach (sweep.boundary_offsets[i]) begin
      plan.push_back('{at_epoch: 1'b0, near: 0, step: SWEEP_FRAME_SPACING,
                       offset: sweep.boundary_offsets[i], addr: REG_LINE_CFG,
                       data: 32'h1 << LINE_CLIENT_LOOPBACK, target: -1, cycle: -1});
      plan.push_back('{at_epoch: 1'b0, near: 0, step: 1, offset: sweep.boundary_offsets[i],
                       addr: REG_LINE_CFG, data: 32'h0, target: -1, cycle: -1});
    end
    sweep_drive(plan, 0);

    // Let the output run out and compare
    wait_output_frames(SWEEP_TAIL_FRAMES, (SWEEP_TAIL_FRAMES + 4) * FRAME_WORDS);
    wait_output_phase(POLL_PHASE);
    rx_env.read_counters();
    env.client.enabled = 1'b0;
    env.gcc.enabled = 1'b0;
    env.gcc_sink.ready_percent = 100;
    env.wait_cycles(2 * FRAME_WORDS);
    rx_env.check_ports();
    rx_env.check_counters();
    sweep_check_boundaries();
    sweep_check_loop_stream(channels);
    sweep_check_loop_frames($size(sweep.boundary_offsets));
    env.report.note($sformatf("%0d model words withheld in looped frames", count_withheld()));
    env.tx_finish();
  endtask

  function automatic int count_withheld();
    int total;
    total = 0;
    foreach (sweep_withheld[block]) total += sweep_withheld[block];
    return total;
  endfunction

  // Run a shadow sweep test by name, returning zero for an unknown name
  task automatic run_sweep_test(string name, output bit found);
    found = 1'b1;
    sweep = new(seed * 5 + 11);
    case (name)
      "rx_bound_w": begin
        fork
          sweep_watch_model();
        join_none
        test_sweep_w();
      end
      "rx_bound_loopback": begin
        fork
          sweep_watch_model();
          run_own_predictor();
          sweep_loop_monitor();
        join_none
        test_sweep_loopback();
      end
      default: found = 1'b0;
    endcase
  endtask
