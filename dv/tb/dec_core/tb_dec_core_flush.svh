// Decoding core flush tests

  localparam real FLUSH_RATIO = 2.0e-3;
  localparam int FLUSH_OUT_FRAMES = 2;

  acf_flush_scenario flush_step;
  acf_flush_cover flush_cover;
  acf_flush_sweep_cover sweep_cover;
  int flush_w;
  int flushes_seen;
  int flushes_steady;
  int flush_mismatches;
  longint lock_pairs;
  longint lock_pairs_low;
  int flush_epoch[$];
  int flush_phase[$];
  bit flush_srst[$];

  // Draw one flush and append its break to the stimulus
  function automatic void add_flush(ref test_config_t config_value);
    if (flush_step.randomize() == 0) $fatal(1, "tb_dec_core: flush scenario constraints failed");
    report.note(flush_step.describe());
    config_value.break_frame.push_back(flush_step.frame);
    config_value.break_pair.push_back(flush_step.pair);
    config_value.break_by_srst.push_back(flush_step.kind == FLUSH_SRST);
    config_value.break_epoch.push_back(flush_step.epoch);
    config_value.break_phase.push_back(flush_step.phase);
  endfunction

  // Flushes in the given slots and slot cycle ranges, then in random phases. The four
  // tests together take every slot of both windows and every range.
  function automatic void plan_spread(ref test_config_t config_value, input int kind,
                                      input int extra);
    int slots[$];
    int ranges[$];
    case ({kind == FLUSH_SRST, flush_w == W_MAX})
      2'b10: begin
        slots  = '{0, 2, 4, NO_TARGET};
        ranges = '{RANGE_READ, RANGE_LAST_ACCEPT, RANGE_DRAIN, RANGE_TAIL};
      end
      2'b00: begin
        slots  = '{1, 3, 5, NO_TARGET};
        ranges = '{RANGE_ISSUE, RANGE_WRITE_BACK, RANGE_SLOT_END, RANGE_TAIL};
      end
      2'b11: begin
        slots  = '{0, 2, 4};
        ranges = '{RANGE_FIRST_ACCEPT, RANGE_ACCEPT, RANGE_ISSUE_ACCEPT};
      end
      default: begin
        slots  = '{1, 3, NO_TARGET};
        ranges = '{RANGE_LAST_ACCEPT, RANGE_READ, RANGE_TAIL};
      end
    endcase
    flush_step.fixed_kind = kind;
    flush_step.late_max = (flush_w == W_MIN) ? 1 : 0;
    foreach (slots[i]) begin
      flush_step.target_slot  = slots[i];
      flush_step.target_range = ranges[i];
      add_flush(config_value);
    end
    flush_step.target_range = NO_TARGET;
    flush_step.target_slot  = NO_TARGET;
    repeat (extra) add_flush(config_value);
  endfunction

  // Every slot cycle once, going round the slots, and some phases after the last slot
  function automatic void plan_cycles(ref test_config_t config_value, input int kind);
    int tail_first;
    flush_step.fixed_kind = kind;
    flush_step.late_max = 0;
    for (int c = 0; c < SLOT_CYCLES; c++) begin
      flush_step.target_phase = SLOT_CYCLES * (c % flush_step.slots) + c;
      add_flush(config_value);
    end
    tail_first = SLOT_CYCLES * flush_step.slots;
    flush_step.target_phase = tail_first;
    add_flush(config_value);
    flush_step.target_phase = (tail_first + EPOCH_CYCLES - 1) / 2;
    if (flush_step.target_phase > tail_first) add_flush(config_value);
    flush_step.target_phase = EPOCH_CYCLES - 1;
    add_flush(config_value);
    flush_step.target_phase = NO_TARGET;
  endfunction

  // Every epoch phase from first to first + count - 1, one flush each
  function automatic void plan_sweep(ref test_config_t config_value, input int kind,
                                     input int first, input int count);
    flush_step.fixed_kind = kind;
    flush_step.late_max = 0;
    for (int phase = first; phase < first + count && phase < EPOCH_CYCLES; phase++) begin
      flush_step.target_phase = phase;
      add_flush(config_value);
    end
    flush_step.target_phase = NO_TARGET;
  endfunction

  // Pick a flush test by name: flush_<kind>_w<W>, or flush_cycles and flush_sweep
  // with the kind, W and phases as plusargs
  function automatic bit flush_config(string name, ref test_config_t config_value);
    string kind_name;
    int kind;
    int extra;
    int first;
    int count;
    if (name.len() < 6 || name.substr(0, 5) != "flush_") return 0;
    if (name == "flush_sweep" || name == "flush_cycles") begin
      if (!$value$plusargs("KIND=%s", kind_name)) kind_name = "srst";
      if (!$value$plusargs("W=%d", flush_w)) flush_w = W_MIN;
      if (!$value$plusargs("FIRST=%d", first)) first = 0;
      if (!$value$plusargs("COUNT=%d", count)) count = EPOCH_CYCLES;
      sweep_cover = new();
    end else begin
      kind_name = name.substr(6, name.len() - 4);
      if (name.substr(name.len() - 3, name.len() - 1) == "_w2") flush_w = W_MIN;
      else if (name.substr(name.len() - 3, name.len() - 1) == "_w6") flush_w = W_MAX;
      else return 0;
    end
    if (kind_name == "srst") kind = FLUSH_SRST;
    else if (kind_name == "lof") kind = FLUSH_LOSS;
    else return 0;
    if (!$value$plusargs("EXTRA=%d", extra)) extra = 0;

    config_value = make_config(flush_w);
    config_value.ratio = FLUSH_RATIO;
    config_value.out_frames = FLUSH_OUT_FRAMES;
    flush_step = new(seed * 977 + 13, flush_w);
    if (name == "flush_sweep") plan_sweep(config_value, kind, first, count);
    else if (name == "flush_cycles") plan_cycles(config_value, kind);
    else plan_spread(config_value, kind, extra);
    report.note($sformatf("%0d flushes planned at W = %0d, %0d slots an epoch, line error ratio %.0e",
                          config_value.break_frame.size(), flush_w, flush_step.slots,
                          config_value.ratio));
    return 1;
  endfunction

  // Count the row pairs that the core puts out in the running lock
  function automatic void count_lock_pairs();
    if (window_deframer_word.valid) lock_pairs++;
    if (window_deframer_next_word.valid) lock_pairs++;
  endfunction

  // Place a model flush in its epoch and compare it with the plan
  function automatic void note_flush(const ref test_config_t config_value, input bit srst,
                                     input int epoch_before, input longint elapsed,
                                     input int w_before);
    int epoch;
    int phase;
    int index;
    epoch = epoch_before;
    phase = int'(elapsed);
    if (epoch == 1 && elapsed >= longint'(START_TO_EPOCH)) begin
      epoch = 2;
      phase = int'(elapsed) - START_TO_EPOCH;
    end else if (epoch >= 2 && elapsed >= longint'(EPOCH_CYCLES)) begin
      epoch++;
      phase = int'(elapsed) - EPOCH_CYCLES;
    end
    index = flushes_seen++;
    report.note($sformatf("cycle %0d: %s flush in epoch %0d phase %0d (slot %0d cycle %0d) at w %0d, %0d row pairs out in the lock",
                          cycle, srst ? "soft reset" : "loss of frame", epoch, phase,
                          phase / SLOT_CYCLES, phase % SLOT_CYCLES, w_before, lock_pairs));
    flush_epoch.push_back(epoch);
    flush_phase.push_back(phase);
    flush_srst.push_back(srst);

    // Steady epochs of the two window limits feed the cover points
    if ((w_before == W_MIN || w_before == W_MAX) && epoch > w_before) begin
      flushes_steady++;
      flush_cover.take(srst ? FLUSH_SRST : FLUSH_LOSS, w_before, phase);
      if (sweep_cover != null) sweep_cover.take(srst ? FLUSH_SRST : FLUSH_LOSS, w_before, phase);
    end

    // A planned flush lands in its epoch and phase, after output of the lock
    if (index < config_value.break_epoch.size()) begin
      bit same;
      same = epoch == config_value.break_epoch[index] &&
          phase == config_value.break_phase[index] &&
          srst == config_value.break_by_srst[index] && w_before == flush_w;
      if (!same) flush_mismatches++;
      report.check(same, $sformatf(
                   "cycle %0d: flush %0d in epoch %0d phase %0d at w %0d, planned epoch %0d phase %0d at w %0d",
                   cycle, index + 1, epoch, phase, w_before, config_value.break_epoch[index],
                   config_value.break_phase[index], flush_w));
      report.check(lock_pairs > 0, $sformatf(
                   "cycle %0d: flush %0d before the lock put out a row pair", cycle, index + 1));
    end
    if (lock_pairs < lock_pairs_low) lock_pairs_low = lock_pairs;
    lock_pairs = 0;
  endfunction

  // Every planned flush happened, and the core ran on after the last
  function automatic void flush_finish(const ref test_config_t config_value);
    if (config_value.break_epoch.size() == 0) return;
    report.note($sformatf("%0d flushes seen, %0d in full-window epochs, at least %0d row pairs out before each",
                          flushes_seen, flushes_steady, lock_pairs_low));
    report.check(flushes_seen == config_value.break_epoch.size(), $sformatf(
                 "%0d flushes seen in the model, %0d planned", flushes_seen,
                 config_value.break_epoch.size()));
    report.check(flush_cover.samples == config_value.break_epoch.size(), $sformatf(
                 "%0d flushes sampled for coverage, %0d planned", flush_cover.samples,
                 config_value.break_epoch.size()));
    report.check(lock_pairs >= longint'(FLUSH_OUT_FRAMES * WORDS_PER_FRAME), $sformatf(
                 "%0d row pairs out after the last flush, expected at least %0d", lock_pairs,
                 FLUSH_OUT_FRAMES * WORDS_PER_FRAME));
  endfunction
