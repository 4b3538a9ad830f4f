// Receive model test

module tb_rx_model;

  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_model_pkg::*;
  import acf_rx_model_pkg::*;

  localparam int MAX_REPORTS = 20;
  localparam int PRIMER_FRAME = 1;
  localparam int SPARE_FRAMES = 3;
  localparam int W6_LATENCY = 320 * 6 + 46;
  localparam int NO_FLUSH = -1;
  localparam int CLUSTER_ROWS = 2;
  localparam int TRAIN_START = 16;
  localparam int TRAIN_CYCLES = 24;

  // One row of the W sequence table
  typedef struct {
    string name;
    int    plan[$];
    int    highest;
    int    catchup;
    int    pause;
    int    settled;
  } sequence_row_t;

  // Stimulus of one run
  typedef struct {
    string label;
    int    w_plan[$];
    int    change_epoch;
    real   ratio;
    int    burst_length;
    int    burst_blocks;
    int    column_length;
    int    error_period;
    int    clusters;
    int    cluster_rows;
    int    trains;
    int    out_frames;
    int    chan;
    int    bypass_first;
    int    bypass_last;
    int    gap_frame;
    int    gap_pair;
    int    relock_frame;
    bit    gap_by_srst;
  } run_config_t;

  // Outcome of one run
  typedef struct {
    int          frames;
    int          residual;
    int          bad_frames;
    int          flagged;
    longint      deferred;
    longint      lost;
    longint      stored;
    longint      pairs;
    longint      shared;
    int          highest;
    int          settled;
    int          catchup;
    longint      pause;
    logic [63:0] timing_hash;
    int          sent_errors;
  } run_result_t;

  int passed;
  int failed;
  string test;
  int seed;
  acf_bch bch;
  acf_tx_model tx;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("tb_rx_model: FAIL %s", what);
    end
  endfunction

  function automatic run_config_t default_config(string label, int w);
    run_config_t config_value;
    config_value.label = label;
    config_value.w_plan.delete();
    config_value.w_plan.push_back(w);
    config_value.change_epoch = 1000000;
    config_value.ratio = 0.0;
    config_value.burst_length = 0;
    config_value.burst_blocks = 0;
    config_value.column_length = 0;
    config_value.clusters = 0;
    config_value.cluster_rows = CLUSTER_ROWS;
    config_value.trains = 0;
    config_value.error_period = 0;
    config_value.out_frames = 3;
    config_value.chan = w % 3;
    config_value.bypass_first = -1;
    config_value.bypass_last = -2;
    config_value.gap_frame = NO_FLUSH;
    config_value.gap_pair = 0;
    config_value.relock_frame = NO_FLUSH;
    config_value.gap_by_srst = 0;
    return config_value;
  endfunction

  function automatic int max_plan(const ref run_config_t config_value);
    int highest;
    highest = 0;
    foreach (config_value.w_plan[i])
    if (config_value.w_plan[i] > highest) highest = config_value.w_plan[i];
    return highest;
  endfunction

  function automatic bit in_bypass(const ref run_config_t config_value, input int block);
    return block >= config_value.bypass_first && block <= config_value.bypass_last;
  endfunction

  // Transmitted frame of a block of a given lock
  function automatic int frame_of(const ref run_config_t config_value, input int lock,
                                  input int block);
    return (lock <= 1 ? PRIMER_FRAME : config_value.relock_frame) + block;
  endfunction

  // Transmit, corrupt, realign and decode one stream, then check what came out
  task automatic run_stream(input run_config_t config_value, output run_result_t result);
    acf_rx_random random;
    acf_channel channel;
    acf_rx_frontend frontend;
    acf_rx_model model;
    acf_tx_frame frames[$];
    line_t sent[$];
    line_t received[$];
    int total_frames;
    int offset;
    int found_offset;
    longint cycle;
    longint limit;
    int blocks_done;
    int expect_block;
    int expect_pair;
    int last_lock;
    int order_errors;
    int frame_ones[int];
    int frame_zeros[int];
    int frame_uncorr[int];
    int frame_residual[int];
    bit frame_bypass[int];

    random =
        new(seed * 7919 + config_value.label.len() * 104729 + int'(config_value.ratio * 1.0e6));
    offset = random.below(LINE_W);
    channel = new(seed * 31 + config_value.label.len(), offset, config_value.ratio);
    frontend = new();
    tx.restart();
    model = new(bch, tx);
    result = '{default: 0};

    // Build and encode the frames
    total_frames = PRIMER_FRAME + config_value.out_frames + max_plan(config_value) + SPARE_FRAMES;
    if (config_value.relock_frame != NO_FLUSH)
      total_frames = config_value.relock_frame + config_value.out_frames + max_plan(
          config_value
      ) + SPARE_FRAMES;
    for (int f = 0; f < total_frames; f++) begin
      acf_tx_frame  frame;
      frame_words_t words;
      frame = new();
      frame.counter = f;
      frame.mode.cur_chan = 2'(config_value.chan);
      frame.bdi = random.below(4) == 0;
      frame.bei = 16'(random.below(3));
      frame.gcc_count = random.below(GCC_BYTES_PER_FRAME + 1);
      for (int n = 0; n < frame.gcc_count; n++) frame.gcc[n] = 8'(random.below(256));
      for (int j = 0; j < SLOTS_PER_FRAME; j++) frame.slots[j] = random.line();
      tx.encode_frame(frame, words);
      frames.push_back(frame);
      foreach (words[k]) sent.push_back(words[k]);
    end

    // Row bursts in every other block, so that no two bursts share a codeword
    for (int b = 0; b < config_value.burst_blocks; b++) begin
      int row;
      int column;
      row = random.below(ROW_W);
      column = (config_value.burst_length >= ROW_W) ? 0 :
          random.below(ROW_W - config_value.burst_length + 1);
      channel.add_row_burst(PRIMER_FRAME + 1 + 2 * b, row, column, config_value.burst_length);
    end

    // Column bursts within the rows of one issue cycle, in every other block
    for (int b = 0; b < config_value.burst_blocks && config_value.column_length > 0; b++) begin
      channel.add_column_burst(PRIMER_FRAME + 1 + 2 * b, LANES * random.below(ISSUE_CYCLES),
                               random.below(ROW_W), config_value.column_length);
    end

    // Add clusters of stalled rows, rows of one backward queue with four errors each in one issue cycle
    for (int f = PRIMER_FRAME + 1; f < total_frames; f++) begin
      for (int n = 0; n < config_value.clusters; n++) begin
        int issue;
        int queue;
        int first_row;
        int lanes[$];
        issue = random.below(ISSUE_CYCLES);
        queue = random.below(64);
        first_row = random.below(10 - config_value.cluster_rows);
        for (int l = 0; l < LANES; l++) lanes.push_back(l);
        lanes.shuffle();
        for (int i = 0; i < config_value.cluster_rows; i++)
          for (int e = 0; e < 4; e++)
            channel.add_row_burst(f, queue + 64 * (first_row + i), LANES * issue + lanes[4*i+e], 1);
      end
    end

    // Add trains into one flip-map bank: forward words every other issue cycle, stalled rows every third
    for (int f = PRIMER_FRAME + 1; f + 1 < total_frames; f++) begin
      for (int n = 0; n < config_value.trains; n++) begin
        int bank_row;
        int bank_col;
        int pair;
        int first;
        bit used[ROW_W];
        bank_row = random.below(16);
        bank_col = random.below(5);
        pair = bank_row % 8;
        first = 2 * random.below(TRAIN_START / 2) + bank_row / 8;
        foreach (used[p]) used[p] = 0;
        for (int c = first; c < first + TRAIN_CYCLES && c < ISSUE_CYCLES; c += 2) begin
          int k;
          int segment;
          k = 8 * c + pair;
          segment = ((bank_col - k) % 5 + 5) % 5;
          if (segment <= 1) channel.add_row_burst(f + 1, 2 * k, 256 * segment + random.below(256), 1);
          else channel.add_row_burst(f + 1, 2 * k + 1, 256 * segment - ROW_W + random.below(256), 1);
        end
        for (int c = first + 1; c < first + TRAIN_CYCLES && c < ISSUE_CYCLES; c += 3) begin
          int rows[$];
          int lanes[$];
          for (int p = 0; p < ROW_W; p++)
            if (!used[p] && (p / 2) % 16 == bank_row
                && ((ROW_W * (p % 2) + LANES * c) / 256 + p / 2) % 5 == bank_col)
              rows.push_back(p);
          if (rows.size() == 0) continue;
          rows.shuffle();
          used[rows[0]] = 1;
          for (int l = 0; l < LANES; l++) if (l / 2 != pair) lanes.push_back(l);
          lanes.shuffle();
          for (int e = 0; e < 4; e++) channel.add_row_burst(f, rows[0], LANES * c + lanes[e], 1);
        end
      end
    end
    channel.period = config_value.error_period;

    // Channel and bit offset
    for (int f = 0; f < total_frames; f++) begin
      frame_words_t words;
      foreach (words[k]) words[k] = sent[WORDS_PER_FRAME*f+k];
      channel.corrupt(words, f);
      foreach (words[k]) received.push_back(channel.receive(words[k]));
    end
    received.push_back(channel.receive(random.line()));
    result.sent_errors = channel.errors;

    // Find the frame in the received words
    found_offset = frontend.find_offset(received[0], received[1]);
    check(found_offset == offset, $sformatf(
          "%s: marker found at offset %0d, sent at %0d", config_value.label, found_offset, offset));
    if (found_offset < 0) return;

    // Step the model, one aligned row pair a cycle
    limit = longint'(total_frames) * WORDS_PER_FRAME;
    cycle = 0;
    blocks_done = 0;
    while (cycle < limit && blocks_done < config_value.out_frames) begin
      core_in_t in;
      core_out_t out;
      longint n;
      int frame;
      int k;
      bit lost;
      n = cycle - ALIGN_LAT;
      frame = (n >= 0) ? int'(n / WORDS_PER_FRAME) : -1;
      k = (n >= 0) ? int'(n % WORDS_PER_FRAME) : 0;
      lost = config_value.gap_frame != NO_FLUSH &&
          (frame > config_value.gap_frame || (frame == config_value.gap_frame && k >= config_value.gap_pair)) &&
          frame < config_value.relock_frame;
      in.srst = config_value.gap_by_srst && frame == config_value.gap_frame && k == config_value.gap_pair;
      in.pair = '0;
      in.primer = 0;
      in.w = planned_w(config_value.w_plan, config_value.change_epoch, model.core.epoch + 1);
      in.bypass = 0;
      if (n >= 0 && frame >= PRIMER_FRAME && !lost && n + 1 < received.size()) begin
        in.pair.valid = 1;
        in.pair.sof = (k == 0);
        in.pair.word = WORD_IDX_W'(k);
        in.pair.data = frontend.pair_at(received[n], received[n+1], found_offset);
        in.primer = frame == PRIMER_FRAME || frame == config_value.relock_frame;
      end
      if (model.core.records.size() != 0)
        in.bypass = in_bypass(config_value, model.core.records[$].block + 1);

      out = model.step(in);
      if (out.word.valid) begin
        int key;
        key = frame_of(config_value, model.core.lock_count, out.block);
        frame_ones[key] += out.corr_ones;
        frame_zeros[key] += out.corr_zeros;
        frame_bypass[key] = in_bypass(config_value, out.block);
        if (out.uncorr_valid) begin
          frame_uncorr[key] = out.uncorr_count;
          blocks_done++;
        end
      end
      result.deferred += out.deferred;
      cycle++;
    end
    check(blocks_done == config_value.out_frames, $sformatf(
          "%s: %0d of %0d frames output by cycle %0d",
          config_value.label,
          blocks_done,
          config_value.out_frames,
          cycle
          ));

    // Order, latency and data of every output row pair
    expect_block = 1;
    expect_pair = 0;
    last_lock = 1;
    order_errors = 0;
    result.timing_hash = 64'hCBF2_9CE4_8422_2325;
    foreach (model.core.records[i]) begin
      pair_record_t record;
      int frame;
      int latency;
      record = model.core.records[i];
      if (record.lock != last_lock) begin
        expect_block = 1;
        expect_pair = 0;
        last_lock = record.lock;
      end
      if (record.block != expect_block || record.pair != expect_pair) order_errors++;
      expect_block = record.block;
      expect_pair  = record.pair + 1;
      if (expect_pair == WORDS_PER_FRAME) begin
        expect_pair = 0;
        expect_block++;
      end

      latency = int'(record.cycle - record.written);
      if (latency > result.highest) result.highest = latency;
      result.settled = latency;
      result.timing_hash = (result.timing_hash ^ 64'(record.cycle) ^ (64'(record.pair) << 40)) * 64'h100_0000_01B3;

      frame = frame_of(config_value, record.lock, record.block);
      if (in_bypass(config_value, record.block)) begin
        check(record.data == record.raw, $sformatf(
              "%s: block %0d pair %0d not raw in bypass",
              config_value.label,
              record.block,
              record.pair
              ));
      end else begin
        int wrong;
        line_t flips;
        line_t truth;
        truth = sent[WORDS_PER_FRAME*frame+record.pair];
        wrong = $countones(record.data ^ truth);
        flips = record.data ^ record.raw;
        frame_residual[frame] += wrong;
        result.residual += wrong;
        frame_ones[frame] -= $countones(record.raw & flips);
        frame_zeros[frame] -= $countones(~record.raw & flips);
      end
    end
    check(order_errors == 0, $sformatf(
          "%s: %0d row pairs out of order", config_value.label, order_errors));

    // Counts and flags of every frame
    foreach (frame_uncorr[f]) begin
      result.frames++;
      if (!frame_bypass[f])
        check(frame_ones[f] == 0 && frame_zeros[f] == 0, $sformatf(
              "%s: frame %0d corrected ones and zeros off by %0d and %0d",
              config_value.label,
              f,
              frame_ones[f],
              frame_zeros[f]
              ));
      if (frame_uncorr[f] != 0) result.flagged++;
      if (frame_residual.exists(f) && frame_residual[f] != 0) begin
        result.bad_frames++;
        check(frame_uncorr[f] != 0, $sformatf(
              "%s: frame %0d keeps wrong bits but is not flagged", config_value.label, f));
        $display("tb_rx_model: %s: frame %0d keeps %0d wrong bits, uncorrectable count %0d",
                 config_value.label, f, frame_residual[f], frame_uncorr[f]);
      end
    end

    // Deframed overhead and client words of the clean frames
    foreach (model.deframer.frames[i]) begin
      frame_record_t record;
      acf_tx_frame frame;
      int index;
      bit same;
      record = model.deframer.frames[i];
      index  = frame_of(config_value, record.lock, record.block);
      frame  = frames[index];
      if (frame_bypass[index] || frame_residual[index] != 0) continue;
      same = record.counter == frame.counter && record.mode == frame.mode && record.bdi == frame.bdi &&
          record.bei == frame.bei && record.gcc_count == frame.gcc_count;
      for (int n = 0; n < frame.gcc_count; n++) same &= record.gcc[n] == frame.gcc[n];
      same &= record.chan == config_value.chan && !record.lomf && !record.mode_mismatch;
      check(same, $sformatf("%s: overhead of frame %0d", config_value.label, index));
      check(record.uncorr == (frame_uncorr[index] != 0), $sformatf(
            "%s: flag of frame %0d", config_value.label, index));
    end
    foreach (model.deframer.clients[i]) begin
      client_record_t client;
      int index;
      int wrong;
      client = model.deframer.clients[i];
      index  = frame_of(config_value, client.lock, client.frame);
      if (!frame_residual.exists(index) || frame_residual[index] != 0 || frame_bypass[index])
        continue;
      wrong = 0;
      if (client.data != frames[index].slots[client.slot]) wrong++;
      if (client.dest != client.slot % chan_number(2'(config_value.chan))) wrong++;
      if (frame_uncorr.exists(index) && client.user != (frame_uncorr[index] != 0)) wrong++;
      check(wrong == 0, $sformatf(
            "%s: client word %0d of frame %0d", config_value.label, client.slot, index));
    end

    check(model.core.errors == 0, $sformatf(
          "%s: %0d model invariant errors", config_value.label, model.core.errors));
    passed += model.core.checks - model.core.errors;
    result.catchup = model.core.catchup_frames;
    result.pause   = model.core.pause_cycles;
    $display(
        "tb_rx_model: %s: offset %0d, %0d line errors, %0d frames out, residual %0d bits in %0d frames, %0d flagged, %0d deferred lanes",
        config_value.label, offset, result.sent_errors, result.frames, result.residual,
        result.bad_frames, result.flagged, result.deferred);
    $display(
        "tb_rx_model: %s: %0d decodes, %0d primer and %0d dropped flips, %0d in-flight and %0d queued forwards, queue peaks %0d and %0d",
        config_value.label, model.core.decodes, model.core.primer_total, model.core.dropped_total,
        model.core.forwarded_busy, model.core.forwarded_queue, model.core.max_syn_occ,
        model.core.max_fm_occ);
    $display(
        "tb_rx_model: %s: groups not fitting, syndrome %0d by port and %0d by depth, flip-map %0d by port and %0d by depth",
        config_value.label, model.core.acceptance.unfit_port[0],
        model.core.acceptance.unfit_depth[0], model.core.acceptance.unfit_port[1],
        model.core.acceptance.unfit_depth[1]);
    result.lost  = model.core.acceptance.closing_lost;
    result.stored = model.core.acceptance.closing_stored;
    result.pairs = model.core.acceptance.closing_pairs;
    result.shared = model.core.acceptance.closing_shared;
    $display(
        "tb_rx_model: %s: %0d closing flips stored, %0d lost, %0d of them with room in the store, closing store peak %0d, %0d issue cycles with two closing groups in one syndrome queue, %0d forward words beside closing groups, %0d kept out",
        config_value.label, result.stored, result.lost, model.core.acceptance.closing_inside,
        model.core.max_store_occ, result.pairs, result.shared, model.core.acceptance.closing_kept);
  endtask

  // Random errors at one ratio for every W
  task automatic test_ratio(real ratio, bit must_correct);
    for (int w = W_MIN; w <= W_MAX; w++) begin
      run_config_t config_value;
      run_result_t result;
      config_value = default_config($sformatf("ratio %.0e W %0d", ratio, w), w);
      config_value.ratio = ratio;
      run_stream(config_value, result);
      check(result.highest == 320 * w + 46 && result.settled == 320 * w + 46, $sformatf(
            "W %0d: latency %0d..%0d, expected %0d", w, result.settled, result.highest, 320 * w + 46
            ));
      if (must_correct && w > W_MIN)
        check(result.residual == 0, $sformatf(
              "W %0d at %.0e: %0d residual bits", w, ratio, result.residual));
    end
  endtask

  // Random errors with clusters of stalled rows in every block, no closing flip lost
  task automatic test_squeeze(real ratio, int cluster_rows, bit must_store);
    for (int w = W_MIN; w <= W_MAX; w++) begin
      run_config_t config_value;
      run_result_t result;
      config_value = default_config(cluster_rows == CLUSTER_ROWS ?
                                    $sformatf("squeeze %.0e W %0d", ratio, w) :
                                    $sformatf("squeeze %.0e rows %0d W %0d", ratio, cluster_rows, w), w);
      config_value.ratio = ratio;
      config_value.clusters = 8;
      config_value.cluster_rows = cluster_rows;
      config_value.trains = 4;
      run_stream(config_value, result);
      check(result.lost == 0, $sformatf("W %0d: %0d closing flips lost", w, result.lost));
      if (w == W_MIN) begin
        check(result.pairs > 0, $sformatf(
              "W %0d: the clusters never put two closing groups into one syndrome queue", w));
        check(result.shared > 0, $sformatf(
              "W %0d: the trains never put a forward word beside a closing group", w));
        if (must_store)
          check(result.stored > 0, $sformatf("W %0d: no closing flip was stored", w));
      end
    end
  endtask

  // Row bursts for every W
  task automatic test_burst(int length);
    for (int w = W_MIN; w <= W_MAX; w++) begin
      run_config_t config_value;
      run_result_t result;
      config_value = default_config($sformatf("row burst %0d W %0d", length, w), w);
      config_value.burst_length = length;
      config_value.burst_blocks = 3;
      config_value.out_frames = 6;
      run_stream(config_value, result);
      check(result.residual == 0, $sformatf(
            "burst %0d W %0d: %0d residual bits", length, w, result.residual));
      check(result.deferred == 0, $sformatf(
            "burst %0d W %0d: %0d deferred lanes", length, w, result.deferred));
      check(result.sent_errors == 3 * length, $sformatf(
            "burst %0d W %0d: %0d bits sent wrong", length, w, result.sent_errors));
    end
  endtask

  // Column patterns for every W, one forward group per issue cycle
  task automatic test_column(int length, int period);
    for (int w = W_MIN; w <= W_MAX; w++) begin
      run_config_t config_value;
      run_result_t result;
      config_value = default_config($sformatf("column %0d period %0d W %0d", length, period, w), w);
      config_value.column_length = length;
      config_value.burst_blocks = (length > 0) ? 3 : 0;
      config_value.error_period = period;
      config_value.out_frames = 6;
      run_stream(config_value, result);
      check(result.residual == 0, $sformatf(
            "column %0d period %0d W %0d: %0d residual bits", length, period, w, result.residual));
      check(result.deferred == 0, $sformatf(
            "column %0d period %0d W %0d: %0d deferred lanes", length, period, w, result.deferred));
      check(result.sent_errors > 0, $sformatf(
            "column %0d period %0d W %0d: no bit sent wrong", length, period, w));
    end
  endtask

  // One W sequence against its row of the table
  task automatic test_sequence(sequence_row_t row, real ratio, bit must_correct,
                               output run_result_t result);
    run_config_t config_value;
    config_value = default_config($sformatf("W sequence %s", row.name), row.plan[0]);
    config_value.w_plan = row.plan;
    config_value.change_epoch = 12;
    config_value.ratio = ratio;
    config_value.out_frames = (row.catchup > 40) ? 86 : 40;
    run_stream(config_value, result);
    $display(
        "tb_rx_model: %s highest latency %0d, %0d catch-up frames, %0d pause cycles, settled %0d",
        row.name, result.highest, result.catchup, result.pause, result.settled);
    check(result.highest == row.highest, $sformatf(
          "%s: highest latency %0d, table %0d", row.name, result.highest, row.highest));
    check(result.catchup == row.catchup, $sformatf(
          "%s: %0d catch-up frames, table %0d", row.name, result.catchup, row.catchup));
    check(result.pause == row.pause, $sformatf(
          "%s: %0d pause cycles, table %0d", row.name, result.pause, row.pause));
    check(result.settled == row.settled, $sformatf(
          "%s: settled latency %0d, table %0d", row.name, result.settled, row.settled));
    check(result.highest <= W6_LATENCY, $sformatf("%s: latency above the W = 6 figure", row.name));
    if (must_correct)
      check(result.residual == 0, $sformatf("%s: %0d residual bits", row.name, result.residual));
  endtask

  function automatic sequence_row_t table_row(string name, int highest, int catchup, int pause,
                                              int settled);
    sequence_row_t row;
    string digits;
    row.name = name;
    row.plan.delete();
    for (int i = 0; i < name.len(); i += 2) row.plan.push_back(name[i] - "0");
    row.highest = highest;
    row.catchup = catchup;
    row.pause   = pause;
    row.settled = settled;
    return row;
  endfunction

  // Queue updates of an acceptance against the expected list
  function automatic void check_updates(acf_acceptance acceptance, string name,
                                        queue_update_t expected[$]);
    queue_update_t got[$];
    acceptance.updates(got);
    check(got.size() == expected.size(), $sformatf(
          "%s: %0d queue updates, expected %0d", name, got.size(), expected.size()));
    foreach (expected[i]) begin
      if (i >= got.size()) break;
      check(got[i] == expected[i], $sformatf(
            "%s: update %0d is queue %0d %s target %0d value %h, expected queue %0d %s target %0d value %h",
            name,
            i,
            got[i].queue,
            got[i].merge ? "merge" : "append",
            got[i].target,
            got[i].value,
            expected[i].queue,
            expected[i].merge ? "merge" : "append",
            expected[i].target,
            expected[i].value
            ));
    end
  endfunction

  function automatic queue_update_t update(int queue, bit merge, int target, segment_t value);
    queue_update_t entry;
    entry.queue  = queue;
    entry.merge  = merge;
    entry.target = target;
    entry.value  = value;
    return entry;
  endfunction

  function automatic segment_t mask_of(int bits[$]);
    segment_t mask;
    mask = '0;
    foreach (bits[i]) mask[bits[i]] = 1'b1;
    return mask;
  endfunction

  // Flips of issue cycle 0 of set 4, so the backward block is B_3
  function automatic void add_backward(acf_acceptance acceptance, int lane, int p, int fm_queue,
                                       int fm_target);
    acceptance.add_flip(lane, 1, BACKWARD_BASE + p % 64, p, bch.position_syndrome_of(ROW_W + lane),
                        FM_QUEUE_BASE + fm_queue, fm_target, (ROW_W * (p % 2) + lane) % FM_SEG_W);
  endfunction

  function automatic void add_forward(acf_acceptance acceptance, int lane, int column, int fm_queue,
                                      int fm_target);
    acceptance.add_flip(lane, 0, FORWARD_BASE + column % 64, column, bch.position_syndrome_of(lane),
                        FM_QUEUE_BASE + fm_queue, fm_target,
                        (ROW_W * (lane % 2) + column) % FM_SEG_W);
  endfunction

  // Lanes 3 and 7 at 5, lane 1 at 69, lanes 2 and 9 at 133
  function automatic void add_backward_groups(acf_acceptance acceptance);
    add_backward(acceptance, 3, 5, 14, 60);
    add_backward(acceptance, 7, 5, 14, 60);
    add_backward(acceptance, 1, 69, 11, 62);
    add_backward(acceptance, 2, 133, 13, 64);
    add_backward(acceptance, 9, 133, 13, 64);
  endfunction

  // Two backward groups for flip-map queue 14
  function automatic void add_queue_14_groups(acf_acceptance acceptance);
    add_backward(acceptance, 0, 5, 14, 60);
    add_backward(acceptance, 1, 165, 14, 65);
  endfunction

  // Lanes 1, 3 and 5 at column 639
  function automatic void add_forward_group(acf_acceptance acceptance);
    add_forward(acceptance, 1, 639, 3, 81);
    add_forward(acceptance, 3, 639, 8, 82);
    add_forward(acceptance, 5, 639, 13, 83);
  endfunction

  // Judge the flips and count the deferred lanes
  function automatic void check_deferred(acf_acceptance acceptance, string name, int count);
    int deferred;
    deferred = acceptance.judge();
    check(deferred == count, $sformatf(
          "%s: %0d deferred lanes, expected %0d", name, deferred, count));
  endfunction

  // Check one backward flip at the tail address of flip-map queue 14 while that queue pops
  function automatic void check_tail_pop(acf_acceptance acceptance, string name, int occupancy,
                                         bit merge);
    queue_update_t expected[$];
    acceptance.clear();
    acceptance.occ[FM_QUEUE_BASE+14]  = occupancy;
    acceptance.pop[FM_QUEUE_BASE+14]  = 1;
    acceptance.tail[FM_QUEUE_BASE+14] = 60;
    add_backward(acceptance, 0, 5, 14, 60);
    check_deferred(acceptance, name, 0);
    expected.push_back(update(BACKWARD_BASE + 5, 0, 5, segment_t'(bch.position_syndrome_of(640))));
    expected.push_back(update(FM_QUEUE_BASE + 14, merge, 60, mask_of('{128})));
    check_updates(acceptance, name, expected);
  endfunction

  // Directed acceptance cases and the catch-up pair list
  task automatic test_accept();
    acf_acceptance acceptance;
    acf_core_model core;
    queue_update_t expected[$];
    segment_t value;
    syndrome_t delta[2];

    // Three backward groups aim at backward queue 5 with two free entries
    acceptance = new();
    acceptance.occ[BACKWARD_BASE+5] = SYN_Q_DEPTH - 2;
    acceptance.pop[BACKWARD_BASE+5] = 1;
    add_backward_groups(acceptance);
    check_deferred(acceptance, "full syndrome queue", 2);
    foreach (acceptance.flips[f])
      check(acceptance.flips[f].accepted == (acceptance.flips[f].syn_target != 5), $sformatf(
            "full syndrome queue: flip of lane %0d", acceptance.flips[f].lane));
    expected.delete();
    expected.push_back(update(BACKWARD_BASE + 5, 0, 69, segment_t'(bch.position_syndrome_of(641))));
    expected.push_back(update(
                       BACKWARD_BASE + 5,
                       0,
                       133,
                       segment_t'(syndrome_t'(bch.position_syndrome_of(
                           642
                       ) ^ bch.position_syndrome_of(
                           649)))
                       ));
    expected.push_back(update(FM_QUEUE_BASE + 11, 0, 62, mask_of('{129})));
    expected.push_back(update(FM_QUEUE_BASE + 13, 0, 64, mask_of('{130, 137})));
    check_updates(acceptance, "full syndrome queue", expected);

    // With one free entry only the group of rank 0 appends
    acceptance.clear();
    acceptance.occ[BACKWARD_BASE+5] = SYN_Q_DEPTH - 1;
    add_backward_groups(acceptance);
    check_deferred(acceptance, "one free syndrome entry", 4);
    expected.delete();
    expected.push_back(update(BACKWARD_BASE + 5, 0, 69, segment_t'(bch.position_syndrome_of(641))));
    expected.push_back(update(FM_QUEUE_BASE + 11, 0, 62, mask_of('{129})));
    check_updates(acceptance, "one free syndrome entry", expected);

    // Lanes 4 and 5 share row pair 2 of B_4, forward queue 24 pops its fourth entry
    acceptance.clear();
    acceptance.occ[FORWARD_BASE+24] = SYN_Q_DEPTH;
    acceptance.pop[FORWARD_BASE+24] = 1;
    add_forward(acceptance, 4, 600, 14, 80);
    add_forward(acceptance, 4, 88, 12, 80);
    add_forward(acceptance, 5, 50, 14, 80);
    add_forward(acceptance, 5, 100, 14, 80);
    add_forward(acceptance, 6, 152, 18, 80);
    add_forward(acceptance, 6, 10, 18, 80);
    check_deferred(acceptance, "full forward queue", 2);
    foreach (acceptance.flips[f])
      check(acceptance.flips[f].accepted == !(acceptance.flips[f].syn_target inside {600, 152}),
            $sformatf(
            "full forward queue: flip of lane %0d at column %0d",
            acceptance.flips[f].lane,
            acceptance.flips[f].syn_target
            ));
    expected.delete();
    expected.push_back(update(FORWARD_BASE + 10, 0, 10, segment_t'(bch.position_syndrome_of(6))));
    expected.push_back(update(FORWARD_BASE + 24, 0, 88, segment_t'(bch.position_syndrome_of(4))));
    expected.push_back(update(FORWARD_BASE + 36, 0, 100, segment_t'(bch.position_syndrome_of(5))));
    expected.push_back(update(FORWARD_BASE + 50, 0, 50, segment_t'(bch.position_syndrome_of(5))));
    expected.push_back(update(FM_QUEUE_BASE + 12, 0, 80, mask_of('{88})));
    expected.push_back(update(FM_QUEUE_BASE + 14, 0, 80, mask_of('{178, 228})));
    expected.push_back(update(FM_QUEUE_BASE + 18, 0, 80, mask_of('{10})));
    check_updates(acceptance, "full forward queue", expected);

    // Forward flips at one position merge into one syndrome group
    acceptance.clear();
    add_forward_group(acceptance);
    check_deferred(acceptance, "forward group", 0);
    expected.delete();
    expected.push_back(update(FORWARD_BASE + 63, 0, 639, segment_t'(syndrome_t'(
                       bch.position_syndrome_of(1) ^ bch.position_syndrome_of(3)
                       ^ bch.position_syndrome_of(5)))));
    expected.push_back(update(FM_QUEUE_BASE + 3, 0, 81, mask_of('{(ROW_W + 639) % FM_SEG_W})));
    expected.push_back(update(FM_QUEUE_BASE + 8, 0, 82, mask_of('{(ROW_W + 639) % FM_SEG_W})));
    expected.push_back(update(FM_QUEUE_BASE + 13, 0, 83, mask_of('{(ROW_W + 639) % FM_SEG_W})));
    check_updates(acceptance, "forward group", expected);

    // A full flip-map bank of one member defers the whole forward group
    acceptance.clear();
    acceptance.occ[FM_QUEUE_BASE+8]  = FM_Q_DEPTH;
    acceptance.tail[FM_QUEUE_BASE+8] = 90;
    add_forward_group(acceptance);
    add_forward(acceptance, 5, 20, 13, 83);
    check_deferred(acceptance, "forward group, full bank", 3);
    foreach (acceptance.flips[f])
      check(acceptance.flips[f].accepted == (acceptance.flips[f].syn_target == 20), $sformatf(
            "forward group, full bank: flip of lane %0d at column %0d",
            acceptance.flips[f].lane,
            acceptance.flips[f].syn_target
            ));
    expected.delete();
    expected.push_back(update(FORWARD_BASE + 20, 0, 20, segment_t'(bch.position_syndrome_of(5))));
    expected.push_back(update(FM_QUEUE_BASE + 13, 0, 83, mask_of('{(ROW_W + 20) % FM_SEG_W})));
    check_updates(acceptance, "forward group, full bank", expected);

    // Three flip-map groups in one empty bank, the port takes two
    acceptance.clear();
    add_queue_14_groups(acceptance);
    add_backward(acceptance, 2, 325, 14, 70);
    check_deferred(acceptance, "flip-map port limit", 1);
    check(!acceptance.flips[2].accepted, "flip-map port limit: lane 2 accepted");
    expected.delete();
    expected.push_back(update(BACKWARD_BASE + 5, 0, 5, segment_t'(bch.position_syndrome_of(640))));
    expected.push_back(update(BACKWARD_BASE + 37, 0, 165, segment_t'(bch.position_syndrome_of(641))
                       ));
    expected.push_back(update(FM_QUEUE_BASE + 14, 0, 60, mask_of('{128})));
    expected.push_back(update(FM_QUEUE_BASE + 14, 0, 65, mask_of('{129})));
    check_updates(acceptance, "flip-map port limit", expected);

    // The tail leaves in this cycle, so the group appends
    check_tail_pop(acceptance, "tail leaving", 1, 0);

    // Another entry stays, so the group merges into the tail
    check_tail_pop(acceptance, "tail staying", 2, 1);

    // A full queue still merges into its tail but takes no new entry
    acceptance.clear();
    acceptance.occ[FM_QUEUE_BASE+14]  = FM_Q_DEPTH;
    acceptance.tail[FM_QUEUE_BASE+14] = 60;
    add_queue_14_groups(acceptance);
    check_deferred(acceptance, "full flip-map queue", 1);
    check(acceptance.flips[0].accepted && !acceptance.flips[1].accepted,
          "full flip-map queue: lane 1 accepted or lane 0 deferred");
    expected.delete();
    expected.push_back(update(BACKWARD_BASE + 5, 0, 5, segment_t'(bch.position_syndrome_of(640))));
    expected.push_back(update(FM_QUEUE_BASE + 14, 1, 60, mask_of('{128})));
    check_updates(acceptance, "full flip-map queue", expected);

    // A merge of lower rank leaves the last free entry to rank 1
    acceptance.clear();
    acceptance.occ[FM_QUEUE_BASE+14]  = FM_Q_DEPTH - 1;
    acceptance.tail[FM_QUEUE_BASE+14] = 60;
    add_queue_14_groups(acceptance);
    check_deferred(acceptance, "merge below an append", 0);
    expected.delete();
    expected.push_back(update(BACKWARD_BASE + 5, 0, 5, segment_t'(bch.position_syndrome_of(640))));
    expected.push_back(update(BACKWARD_BASE + 37, 0, 165, segment_t'(bch.position_syndrome_of(641))
                       ));
    expected.push_back(update(FM_QUEUE_BASE + 14, 1, 60, mask_of('{128})));
    expected.push_back(update(FM_QUEUE_BASE + 14, 0, 65, mask_of('{129})));
    check_updates(acceptance, "merge below an append", expected);

    // Closing slot, one free syndrome entry and three free store entries: closing ranks 1 and 2
    // are stored, ranks 3 and 4 are lost
    acceptance.clear();
    acceptance.closing = 1;
    acceptance.cs_free = 3;
    acceptance.occ[BACKWARD_BASE+5] = SYN_Q_DEPTH;
    acceptance.pop[BACKWARD_BASE+5] = 1;
    add_backward_groups(acceptance);
    check_deferred(acceptance, "closing store", 2);
    foreach (acceptance.flips[f]) begin
      int lane;
      lane = acceptance.flips[f].lane;
      check(acceptance.flips[f].accepted == (lane == 1) && acceptance.flips[f].stored
            == (lane == 2 || lane == 3), $sformatf("closing store: flip of lane %0d", lane));
    end
    check(acceptance.closing_stored == 2 && acceptance.closing_lost == 2, $sformatf(
          "closing store: %0d stored and %0d lost, expected 2 and 2", acceptance.closing_stored,
          acceptance.closing_lost));
    expected.delete();
    expected.push_back(update(BACKWARD_BASE + 5, 0, 69, segment_t'(bch.position_syndrome_of(641))));
    expected.push_back(update(FM_QUEUE_BASE + 11, 0, 62, mask_of('{129})));
    check_updates(acceptance, "closing store", expected);

    // Two entries for one target are committed and forwarded from both
    core = new(bch);
    core.owner[3] = 3;
    delta[0] = bch.position_syndrome_of(700);
    delta[1] = bch.position_syndrome_of(900);
    for (int i = 0; i < 2; i++) begin
      queue_entry_t entry;
      entry.target = 69;
      entry.value  = segment_t'(delta[i]);
      core.queues[BACKWARD_BASE+5].push_back(entry);
    end
    core.commit_syndromes(0, 4);
    core.commit_syndromes(0, 4);
    check(core.memory[3][69] == (delta[0] ^ delta[1]) && core.queues[BACKWARD_BASE+5].size() == 0,
          "two entries for one syndrome target");
    for (int i = 0; i < 2; i++) begin
      queue_entry_t entry;
      entry.target = 60;
      entry.value  = mask_of('{i, 100 + i});
      core.queues[FM_QUEUE_BASE+14].push_back(entry);
    end
    core.fm_busy[14] = 1;
    core.fm_busy_addr[14] = 60;
    core.fm_busy_mask[14] = mask_of('{7});
    core.fm_tag[14][60] = 1;
    core.fm_ram[14][60] = mask_of('{200});
    expected.delete();
    expected.push_back(update(FM_QUEUE_BASE + 14, 1, 60, mask_of('{1, 50})));
    core.take_updates(expected);
    value = core.fm_merged(14, 60, 0);
    check(value == mask_of('{0, 100, 101, 50, 7, 200}), $sformatf(
          "two entries for one flip-map word: merged %h", value));
    check(core.queues[FM_QUEUE_BASE+14][0].value == mask_of('{0, 100}
          ) && core.queues[FM_QUEUE_BASE+14][1].value == mask_of('{101, 50}),
          "tail merge reached an entry other than the tail");
    check(core.errors == 0, $sformatf("%0d model errors in the directed cases", core.errors));

    // Catch-up list against the client word boundaries
    for (int i = 0; i < CATCHUP_PAIRS; i++) begin
      int first;
      bit completes;
      first = CATCHUP_FIRST[i];
      completes = 0;
      for (int j = 0; j < SLOTS_PER_FRAME; j++)
      if ((OH_BITS + CLIENT_W * j + CLIENT_W - 1) / INFO_W == first) completes = 1;
      check(!completes, $sformatf(
            "catch-up pair %0d: row pair %0d completes a client word", i, first));
      check(int'(catchup_pair_first(i)) == first, $sformatf(
            "catch-up pair %0d: package gives %0d, list %0d", i, catchup_pair_first(i), first));
    end
    $display("tb_rx_model: acceptance cases and catch-up list done");
  endtask

  // Output timing under two data sets
  task automatic test_timing();
    sequence_row_t row;
    run_result_t   quiet;
    run_result_t   noisy;
    row = table_row("6-2-6", 1966, 4, 72, 1966);
    test_sequence(row, 0.0, 1, quiet);
    test_sequence(row, 2.0e-3, 0, noisy);
    check(quiet.timing_hash == noisy.timing_hash, "output timing depends on the data");
    $display("tb_rx_model: timing hash %h without errors, %h at 2e-3", quiet.timing_hash,
             noisy.timing_hash);
  endtask

  // Loss of frame and soft reset in mid-frame, then a new lock
  task automatic test_flush();
    for (int w = W_MIN; w <= W_MAX; w += 2) begin
      for (bit by_srst = 0;; by_srst = 1) begin
        run_config_t config_value;
        run_result_t result;
        config_value =
            default_config($sformatf("%s W %0d", by_srst ? "soft reset" : "loss of frame", w), w);
        config_value.ratio = 1.0e-3;
        config_value.gap_frame = PRIMER_FRAME + w + 2;
        config_value.gap_pair = by_srst ? 137 : 100;
        config_value.relock_frame = config_value.gap_frame + 2;
        config_value.gap_by_srst = by_srst;
        config_value.out_frames = 5;
        run_stream(config_value, result);
        if (w > W_MIN)
          check(result.residual == 0, $sformatf(
                "%s: %0d residual bits", config_value.label, result.residual));
        check(result.settled == 320 * w + 46, $sformatf(
              "%s: latency %0d after relock", config_value.label, result.settled));
        if (by_srst) break;
      end
    end
  endtask

  // FEC bypass on some frames
  task automatic test_bypass();
    run_config_t config_value;
    run_result_t result;
    config_value = default_config("bypass W 3", 3);
    config_value.ratio = 1.0e-3;
    config_value.out_frames = 5;
    config_value.bypass_first = 2;
    config_value.bypass_last = 3;
    config_value.out_frames = 5;
    run_stream(config_value, result);
    check(result.residual == 0, $sformatf(
          "bypass: %0d residual bits outside bypass", result.residual));
  endtask

  initial begin
    sequence_row_t rows[$];
    run_result_t result;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "ratio_1e-3";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("tb_rx_model: test %s seed %0d", test, seed);
    bch = new();
    tx  = new(bch);

    rows.push_back(table_row("6-2", 1966, 72, 0, 686));
    rows.push_back(table_row("6-2-6", 1966, 4, 72, 1966));
    rows.push_back(table_row("6-5-6", 1966, 1, 18, 1966));
    rows.push_back(table_row("4-2-3", 1326, 18, 0, 1006));
    rows.push_back(table_row("2-6-2", 1006, 18, 320, 686));

    case (test)
      "ratio_1e-4": test_ratio(1.0e-4, 1);
      "ratio_1e-3": test_ratio(1.0e-3, 1);
      "ratio_2e-3": test_ratio(2.0e-3, 0);
      "ratio_4e-3": test_ratio(4.0e-3, 0);
      "squeeze_1e-3": test_squeeze(1.0e-3, CLUSTER_ROWS, 1);
      "squeeze_4e-3": test_squeeze(4.0e-3, CLUSTER_ROWS, 0);
      "squeeze_rows4_4e-3": test_squeeze(4.0e-3, 4, 1);
      "burst_16": test_burst(16);
      "burst_96": test_burst(96);
      "burst_640": test_burst(640);
      "column_16": test_column(16, 0);
      "period_1280": test_column(0, LINE_W);
      "wseq_6-2": test_sequence(rows[0], 1.0e-4, 1, result);
      "wseq_6-2-6": test_sequence(rows[1], 1.0e-4, 1, result);
      "wseq_6-5-6": test_sequence(rows[2], 1.0e-4, 1, result);
      "wseq_4-2-3": test_sequence(rows[3], 1.0e-4, 1, result);
      "wseq_2-6-2": test_sequence(rows[4], 1.0e-4, 1, result);
      "timing": test_timing();
      "flush": test_flush();
      "bypass": test_bypass();
      "accept": test_accept();
      default: $fatal(1, "tb_rx_model: unknown test %s", test);
    endcase

    $display("tb_rx_model: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_rx_model: %s failed", test);
    $finish;
  end

endmodule
