// Decoding core testbench

module tb_dec_core;

  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_model_pkg::*;
  import acf_rx_model_pkg::*;
  import acf_unit_tb_pkg::*;
  import acf_dec_core_flush_pkg::*;

  localparam int NO_EVENT = -1;
  localparam int IDLE_BEFORE = 7;
  localparam int SPARE_FRAMES = 2;
  localparam int FIELDS = 16;

  // Stimulus of one test
  typedef struct {
    int  w_plan[$];
    int  change_epoch;
    bit  w_at_start_only;
    real ratio;
    int  burst_length;
    int  burst_blocks;
    int  out_frames;
    int  break_frame[$];
    int  break_pair[$];
    bit  break_by_srst[$];
    int  break_epoch[$];
    int  break_phase[$];
    int  error_block[$];
    int  error_row[$];
    int  error_column[$];
  } test_config_t;

  // Flip-map update watched against the output read of its row pair
  typedef struct {
    int block;
    int pair;
    int bank;
    int address;
    int bit_index;
    int ahead;
    longint push;
    longint pop;
    longint read;
  } probe_t;

  logic clk;
  logic rst_n;
  logic gen_rst_n;
  logic rx_srst;
  logic rx_srst_next;
  line_word_t align_pair;
  logic align_primer;
  gen_write_t gen_upd_write;
  logic gen_sched_write_next;
  logic gen_sched_block_start;
  logic [W_W-1:0] ctl_core_w;
  logic [W_W-1:0] ctl_core_w_loaded;
  logic ctl_window_fec_bypass;
  rx_word_t window_deframer_word;
  rx_word_t window_deframer_next_word;
  logic [CORR_COUNT_W-1:0] window_ctl_corr_ones;
  logic [CORR_COUNT_W-1:0] window_ctl_corr_zeros;
  logic window_ctl_adjusting;
  logic core_ctl_uncorr_valid;
  logic [UNCORR_COUNT_W-1:0] core_ctl_uncorr_count;
  logic [DEFERRED_W-1:0] core_ctl_deferred;
  logic [W_W-1:0] core_ctl_w_in_use;

  // Release the generator through a stage, as at the top level
  acf_reset_stage u_gen_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(gen_rst_n)
  );

  acf_syn_gen u_syn_gen (
      .clk                  (clk),
      .rst_n                (gen_rst_n),
      .rx_srst              (rx_srst),
      .align_gen_pair       (align_pair),
      .align_gen_primer     (align_primer),
      .gen_upd_write        (gen_upd_write),
      .gen_sched_write_next (gen_sched_write_next),
      .gen_sched_block_start(gen_sched_block_start)
  );

  // Hold the receive path out of frame, so that the scheduler takes the driven W of the next
  // cycle as it is
  acf_dec_core dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rx_srst                  (rx_srst),
      .rx_srst_next             (rx_srst_next),
      .align_window_pair        (align_pair),
      .align_window_primer      (align_primer),
      .gen_upd_write            (gen_upd_write),
      .gen_sched_write_next     (gen_sched_write_next),
      .ctl_core_w               (ctl_core_w),
      .ctl_core_w_loaded        (ctl_core_w_loaded),
      .deframer_core_frame_start(1'b0),
      .align_core_in_frame      (1'b0),
      .ctl_window_fec_bypass    (ctl_window_fec_bypass),
      .window_deframer_word     (window_deframer_word),
      .window_deframer_next_word(window_deframer_next_word),
      .window_ctl_corr_ones     (window_ctl_corr_ones),
      .window_ctl_corr_zeros    (window_ctl_corr_zeros),
      .window_ctl_adjusting     (window_ctl_adjusting),
      .core_ctl_uncorr_valid    (core_ctl_uncorr_valid),
      .core_ctl_uncorr_count    (core_ctl_uncorr_count),
      .core_ctl_deferred        (core_ctl_deferred),
      .core_ctl_w_in_use        (core_ctl_w_in_use)
  );

  acf_unit_report report;
  acf_bch bch;
  acf_tx_model tx;
  acf_core_model model;
  string test;
  int seed;
  longint cycle;
  longint watchdog;

  // Mismatch counts by field
  string field_name[FIELDS];
  int field_errors[FIELDS];
  longint first_error_cycle;

  // Generator writes and output row pairs of the running lock
  int lock;
  int gen_block;
  longint gen_cycle[int];
  int out_block;
  int latency_low;
  int latency_high;
  int latency_last;
  longint out_pairs;
  longint residual_bits;
  longint deferred_model;
  longint deferred_dut;
  probe_t probes[$];

`include "tb_dec_core_corner.svh"
`include "tb_dec_core_flush.svh"

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count cycles and stop a hung run
  initial cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) begin
      $display("tb_dec_core: watchdog expired at cycle %0d", cycle);
      $display("tb_dec_core: %0d passed, %0d failed", report.passed, report.failed + 1);
      $fatal(1, "tb_dec_core: watchdog");
    end
  end

  // Compare one field and count its mismatches
  function automatic void compare(int field, logic [LINE_W-1:0] expected, logic [LINE_W-1:0] got);
    bit same;
    same = expected === got;
    if (!same) begin
      field_errors[field]++;
      if (first_error_cycle < 0) first_error_cycle = cycle;
    end
    report.check(same, $sformatf(
                 "cycle %0d: %s expected %0h, got %0h", cycle, field_name[field], expected, got));
  endfunction

  function automatic void compare_word(int base, rx_word_t expected, rx_word_t got);
    compare(base, LINE_W'(expected.valid), LINE_W'(got.valid));
    if (!expected.valid) return;
    compare(base + 1, LINE_W'(expected.sof), LINE_W'(got.sof));
    compare(base + 2, LINE_W'(expected.word), LINE_W'(got.word));
    compare(base + 3, LINE_W'(expected.uncorr), LINE_W'(got.uncorr));
    compare(base + 4, expected.data, got.data);
  endfunction

  // Every output of the core against the model
  function automatic void compare_outputs(core_out_t expected);
    compare_word(0, expected.word, window_deframer_word);
    compare_word(5, expected.next_word, window_deframer_next_word);
    compare(10, LINE_W'(expected.corr_ones), LINE_W'(window_ctl_corr_ones));
    compare(11, LINE_W'(expected.corr_zeros), LINE_W'(window_ctl_corr_zeros));
    compare(12, LINE_W'(expected.uncorr_valid), LINE_W'(core_ctl_uncorr_valid));
    if (expected.uncorr_valid)
      compare(13, LINE_W'(expected.uncorr_count), LINE_W'(core_ctl_uncorr_count));
    compare(14, LINE_W'(expected.deferred), LINE_W'(core_ctl_deferred));
    compare(15, LINE_W'(expected.w_in_use), LINE_W'(core_ctl_w_in_use));
  endfunction

  // Latency of an output row pair from its generator write
  function automatic void take_latency(rx_word_t word);
    int key;
    int latency;
    if (!word.valid) return;
    if (word.sof) out_block++;
    key = WORDS_PER_FRAME * out_block + int'(word.word);
    out_pairs++;
    if (!gen_cycle.exists(key)) begin
      report.check(1'b0, $sformatf(
                   "cycle %0d: block %0d pair %0d output without a generator write",
                   cycle,
                   out_block,
                   word.word
                   ));
      return;
    end
    latency = int'(cycle - gen_cycle[key]);
    if (latency < latency_low) latency_low = latency;
    if (latency > latency_high) latency_high = latency;
    latency_last = latency;
  endfunction

  // W driven in the cycle that the model steps next. With w_at_start_only the planned W is
  // shown only in the cycle of each epoch start, and the other limit in every other cycle.
  function automatic int w_input(const ref test_config_t config_value);
    int w;
    w = planned_w(config_value.w_plan, config_value.change_epoch, model.epoch + 1);
    if (config_value.w_at_start_only && model.running &&
        model.now != model.epoch_cycle(model.epoch + 1))
      w = (w == W_MAX) ? W_MIN : W_MAX;
    return w;
  endfunction

  function automatic test_config_t make_config(int w);
    test_config_t config_value;
    config_value.w_plan.delete();
    config_value.w_plan.push_back(w);
    config_value.change_epoch = 1000000;
    config_value.w_at_start_only = 0;
    config_value.ratio = 0.0;
    config_value.burst_length = 0;
    config_value.burst_blocks = 0;
    config_value.out_frames = 3;
    config_value.break_frame.delete();
    config_value.break_pair.delete();
    config_value.break_by_srst.delete();
    config_value.break_epoch.delete();
    config_value.break_phase.delete();
    config_value.error_block.delete();
    config_value.error_row.delete();
    config_value.error_column.delete();
    return config_value;
  endfunction

  // Four errors in one row of a block, so its row codeword fails and slot 0
  // of the epoch that outputs the block corrects them through the columns.
  // The flip at the given column is accepted in issue cycle column / 16.
  function automatic void add_inflight(ref test_config_t config_value, input int block,
                                       input int row, input int column, input int ahead);
    int columns[4];
    int b;
    probe_t probe;
    columns = '{column, 35, 167, 331};
    foreach (columns[i]) begin
      config_value.error_block.push_back(block);
      config_value.error_row.push_back(row);
      config_value.error_column.push_back(columns[i]);
    end
    b = ROW_W * (row % 2) + column;
    probe.block = block;
    probe.pair = row / 2;
    probe.bank = (probe.pair % FM_ROWS) * FM_COLS + (b / FM_SEG_W + probe.pair) % FM_COLS;
    probe.address = FM_WORDS_PER_BLOCK * (block % BLOCK_SLOTS) + probe.pair / FM_ROWS;
    probe.bit_index = b % FM_SEG_W;
    probe.ahead = ahead;
    probe.push = -1;
    probe.pop = -1;
    probe.read = -1;
    probes.push_back(probe);
  endfunction

  // Note the push, the read-modify-write read and the output read of each probe
  function automatic void watch_probes();
    foreach (probes[i]) begin
      if (probes[i].push < 0) begin
        for (int port = 0; port < FM_NEW_MAX; port++) begin
          fm_port_t entry;
          entry = dut.upd_window_fm_port[probes[i].bank][port];
          if (entry.valid && int'(entry.addr) == probes[i].address && entry.mask[probes[i].bit_index])
            probes[i].push = cycle;
        end
      end else if (probes[i].pop < 0 && dut.window_upd_fm_state[probes[i].bank].pop) begin
        probes[i].pop = cycle;
      end
      if (out_block == probes[i].block) begin
        if (window_deframer_word.valid && int'(window_deframer_word.word) == probes[i].pair)
          probes[i].read = cycle - WIN_OUT_LAT;
        if (window_deframer_next_word.valid &&
            int'(window_deframer_next_word.word) == probes[i].pair)
          probes[i].read = cycle - WIN_OUT_LAT;
      end
    end
  endfunction

  // RX_SRST of step n by the break plan. The core takes RX_SRST a cycle ahead, as the control
  // unit gives it, so the step after the current one is looked up before it is driven.
  function automatic bit srst_at(test_config_t config_value, int next_break, longint frame_base,
                                 longint n);
    int frame;
    int k;
    if (n < 0 || next_break >= config_value.break_frame.size()) return 0;
    frame = int'(n / WORDS_PER_FRAME);
    k = int'(n % WORDS_PER_FRAME);
    return frame == int'(frame_base) + config_value.break_frame[next_break] &&
        k == config_value.break_pair[next_break] && config_value.break_by_srst[next_break];
  endfunction

  // Encode, corrupt and drive one stream, comparing every cycle
  task automatic run(test_config_t config_value);
    acf_rx_random random;
    acf_channel channel;
    line_t sent[$];
    line_t received[$];
    int total_frames;
    int highest_w;
    int frames_out;
    int lock_frames;
    int base_of_lock[int];
    int next_break;
    longint resume_frame;
    longint frame_base;
    longint n;
    bit lost;
    bit was_running;
    int epoch_before;
    longint elapsed;
    int w_before;

    random  = new(seed * 7919 + 17);
    channel = new(seed * 31 + 5, 0, config_value.ratio);
    tx.restart();
    model = new(bch);
    ctl_core_w_loaded <= W_W'(w_input(config_value));

    // Build, encode and corrupt the frames
    highest_w = 0;
    foreach (config_value.w_plan[i])
      if (config_value.w_plan[i] > highest_w) highest_w = config_value.w_plan[i];
    total_frames = 1 + highest_w + config_value.out_frames + SPARE_FRAMES;
    if (config_value.change_epoch < 1000000)
      total_frames += config_value.change_epoch + config_value.w_plan.size();
    foreach (config_value.break_frame[i]) total_frames += highest_w + 6;
    for (int b = 0; b < config_value.burst_blocks; b++) begin
      int row;
      int column;
      row = random.below(ROW_W);
      column = (config_value.burst_length >= ROW_W) ? 0 :
          random.below(ROW_W - config_value.burst_length + 1);
      channel.add_row_burst(1 + 2 * b, row, column, config_value.burst_length);
    end
    foreach (config_value.error_block[i])
      channel.add_row_burst(config_value.error_block[i], config_value.error_row[i],
                            config_value.error_column[i], 1);
    for (int f = 0; f < total_frames; f++) begin
      acf_tx_frame  frame;
      frame_words_t words;
      frame = new();
      frame.counter = f;
      frame.mode.cur_chan = 2'(random.below(3));
      frame.bdi = random.below(4) == 0;
      frame.bei = 16'(random.below(3));
      frame.gcc_count = random.below(GCC_BYTES_PER_FRAME + 1);
      for (int i = 0; i < frame.gcc_count; i++) frame.gcc[i] = 8'(random.below(256));
      for (int j = 0; j < SLOTS_PER_FRAME; j++) frame.slots[j] = random.line();
      tx.encode_frame(frame, words);
      foreach (words[k]) sent.push_back(words[k]);
      channel.corrupt(words, f);
      foreach (words[k]) received.push_back(words[k]);
    end
    report.note($sformatf(
                "%0d frames encoded, %0d line errors, W plan %p",
                total_frames,
                channel.errors,
                config_value.w_plan
                ));
    watchdog = cycle + longint'(total_frames + 4) * WORDS_PER_FRAME + 1000;

    // Drive the aligned stream and step the model with it
    lock = 0;
    frames_out = 0;
    lock_frames = 0;
    next_break = 0;
    frame_base = 0;
    resume_frame = 0;
    n = -IDLE_BEFORE;
    while (n < longint'(received.size()) &&
           (next_break < config_value.break_frame.size() || lock_frames < config_value.out_frames))
    begin
      core_in_t in;
      core_out_t expected;
      int frame;
      int k;
      @(negedge clk);
      frame = (n >= 0) ? int'(n / WORDS_PER_FRAME) : -1;
      k = (n >= 0) ? int'(n % WORDS_PER_FRAME) : 0;

      // Break the lock at the planned frame and pair, then lock again two frames on
      in.srst = 0;
      lost = frame < resume_frame;
      if (next_break < config_value.break_frame.size() &&
          frame == int'(frame_base) + config_value.break_frame[next_break] &&
          k == config_value.break_pair[next_break]) begin
        in.srst = config_value.break_by_srst[next_break];
        resume_frame = frame + 2;
        frame_base = resume_frame;
        report.note($sformatf(
                    "cycle %0d: %s in pair %0d of frame %0d, new lock at frame %0d",
                    cycle,
                    in.srst ? "soft reset" : "loss of frame",
                    k,
                    frame,
                    resume_frame
                    ));
        next_break++;
        lost = 1;
      end

      in.pair = '0;
      in.primer = 0;
      in.w = w_input(config_value);
      in.bypass = 0;
      if (n >= 0 && !lost) begin
        in.pair.valid = 1;
        in.pair.sof = (k == 0);
        in.pair.word = WORD_IDX_W'(k);
        in.pair.data = received[n];
        in.primer = frame == frame_base;
        if (in.primer && k == 0) begin
          lock++;
          base_of_lock[lock] = int'(frame_base);
          lock_frames = 0;
          gen_block = 0;
          gen_cycle.delete();
          out_block = 0;
          lock_pairs = 0;
        end
      end

      // Note the generator writes of the running lock
      if (gen_upd_write.valid) begin
        if (gen_upd_write.pair == 0) gen_block++;
        gen_cycle[WORDS_PER_FRAME*gen_block+int'(gen_upd_write.pair)] = cycle;
      end

      was_running = model.running;
      epoch_before = model.epoch;
      elapsed = model.now - model.epoch_start;
      w_before = model.w_now;
      expected = model.step(in);
      if (was_running && !model.running)
        note_flush(config_value, in.srst, epoch_before, elapsed, w_before);
      compare_outputs(expected);
      count_lock_pairs();
      deferred_model += expected.deferred;
      deferred_dut += core_ctl_deferred;
      take_latency(window_deframer_word);
      take_latency(window_deframer_next_word);
      watch_probes();
      watch_corner(expected);

      // Data against the transmitted frame
      foreach (model.records[i]) begin
        pair_record_t record;
        int sent_frame;
        record = model.records[i];
        sent_frame = base_of_lock.exists(record.lock) ? base_of_lock[record.lock] + record.block :
            -1;
        if (sent_frame >= 0 && sent_frame < total_frames) begin
          int bits;
          bits = $countones(record.data ^ sent[WORDS_PER_FRAME*sent_frame+record.pair]);
          residual_bits += bits;
          note_residual(record.block, bits);
        end
      end
      model.records.delete();
      if (expected.uncorr_valid) begin
        frames_out++;
        lock_frames++;
      end

      rx_srst <= in.srst;
      rx_srst_next <= srst_at(config_value, next_break, frame_base, n + 1);
      align_pair <= in.pair;
      align_primer <= in.primer;
      ctl_core_w <= W_W'(in.w);
      ctl_core_w_loaded <= W_W'(w_input(config_value));
      ctl_window_fec_bypass <= in.bypass;
      n++;
    end
    report.check(
        lock_frames == config_value.out_frames && next_break == config_value.break_frame.size(),
        $sformatf(
        "%0d frames output after the last lock, expected %0d", lock_frames, config_value.out_frames
        ));
    report.note($sformatf("%0d frames output in %0d locks", frames_out, lock));
    report.check(model.errors == 0, $sformatf("%0d model invariant errors", model.errors));
    report.passed += model.checks - model.errors;
    flush_finish(config_value);
  endtask

  initial begin
    test_config_t config_value;
    int w;
    bit clean;
    report = new("tb_dec_core");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "clean_w2";
    report.note($sformatf("test %s, seed %0d, building code tables", test, seed));
    field_name = '{
        "word.valid",
        "word.sof",
        "word.word",
        "word.uncorr",
        "word.data",
        "next_word.valid",
        "next_word.sof",
        "next_word.word",
        "next_word.uncorr",
        "next_word.data",
        "corr_ones",
        "corr_zeros",
        "uncorr_valid",
        "uncorr_count",
        "deferred",
        "w_in_use"
    };
    foreach (field_errors[i]) field_errors[i] = 0;
    first_error_cycle = -1;
    latency_low = 1 << 30;
    latency_high = 0;
    latency_last = 0;
    out_pairs = 0;
    residual_bits = 0;
    deferred_model = 0;
    deferred_dut = 0;
    gen_block = 0;
    out_block = 0;
    watchdog = 100_000;
    flush_w = 0;
    flushes_seen = 0;
    flushes_steady = 0;
    flush_mismatches = 0;
    lock_pairs = 0;
    lock_pairs_low = 1 << 30;
    flush_cover = new();
    bch = new();
    tx = new(bch);

    rst_n = 1'b0;
    rx_srst = 1'b0;
    rx_srst_next = 1'b0;
    align_pair = '0;
    align_primer = 1'b0;
    ctl_core_w = W_W'(2);
    ctl_core_w_loaded = W_W'(2);
    ctl_window_fec_bypass = 1'b0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    // Pick the stimulus
    clean = 0;
    w = 0;
    if ($sscanf(test, "clean_w%d", w) == 1) begin
      config_value = make_config(w);
      clean = 1;
    end else begin
      case (test)
        "ratio_1e-3_w2": begin
          config_value = make_config(2);
          config_value.ratio = 1.0e-3;
        end
        "ratio_1e-3_w6": begin
          config_value = make_config(6);
          config_value.ratio = 1.0e-3;
        end
        "ratio_2e-3_w4": begin
          config_value = make_config(4);
          config_value.ratio = 2.0e-3;
        end
        "burst_16_w2": begin
          config_value = make_config(2);
          config_value.burst_length = 16;
          config_value.burst_blocks = 3;
          config_value.out_frames = 6;
          clean = 1;
        end
        "burst_640_w6": begin
          config_value = make_config(6);
          config_value.burst_length = 640;
          config_value.burst_blocks = 3;
          config_value.out_frames = 6;
          clean = 1;
        end
        "relock": begin
          config_value = make_config(2);
          config_value.ratio = 1.0e-4;
          config_value.out_frames = 2;
          config_value.break_frame.push_back(4);
          config_value.break_pair.push_back(100);
          config_value.break_by_srst.push_back(0);
          config_value.break_frame.push_back(4);
          config_value.break_pair.push_back(137);
          config_value.break_by_srst.push_back(1);
        end
        "wseq_6-2": begin
          config_value = make_config(6);
          config_value.w_plan.push_back(2);
          config_value.change_epoch = 9;
          config_value.out_frames   = 8;
        end
        "inflight_w2": begin
          config_value = make_config(2);
          config_value.out_frames = 11;
          clean = 1;
          add_inflight(config_value, 2, 0, 38 * LANES + 5, 1);
          add_inflight(config_value, 4, 1, 37 * LANES + 9, 2);
          add_inflight(config_value, 6, 2, 39 * LANES + 3, 1);
          add_inflight(config_value, 8, 3, 38 * LANES + 2, 2);
          // The output read of row pair 0 takes the bank in the cycle after
          // the push, so this entry is still queued when the row pair is read.
          add_inflight(config_value, 10, 0, 39 * LANES + 13, -1);
        end
        "w_at_start": begin
          config_value = make_config(6);
          config_value.w_plan.push_back(2);
          config_value.w_plan.push_back(4);
          config_value.w_plan.push_back(3);
          config_value.change_epoch = 9;
          config_value.out_frames = 10;
          config_value.w_at_start_only = 1;
        end
        "wseq_4-2-3": begin
          config_value = make_config(4);
          config_value.w_plan.push_back(2);
          config_value.w_plan.push_back(3);
          config_value.change_epoch = 7;
          config_value.out_frames   = 8;
        end
        default:
        if (!flush_config(test, config_value) && !corner_config(test, config_value, clean))
          $fatal(1, "tb_dec_core: unknown test %s", test);
      endcase
    end

    run(config_value);

    // Latency, deferrals and mismatches by field
    report.note($sformatf(
                "%0d row pairs out, latency %0d..%0d, last %0d, %0d residual bits",
                out_pairs,
                latency_low,
                latency_high,
                latency_last,
                residual_bits
                ));
    report.note($sformatf("deferred lanes: model %0d, core %0d", deferred_model, deferred_dut));

    // Flip-map updates against their output reads
    foreach (probes[i]) begin
      report.note($sformatf(
                  "block %0d row pair %0d: push in cycle %0d, read-modify-write read %0d, output read %0d",
                  probes[i].block,
                  probes[i].pair,
                  probes[i].push,
                  probes[i].pop,
                  probes[i].read
                  ));
      report.check(
          probes[i].push >= 0 && probes[i].pop > probes[i].push && probes[i].read >= 0 &&
                       probes[i].read - probes[i].pop == probes[i].ahead,
          $sformatf(
          "block %0d row pair %0d: read-modify-write %0d cycles ahead of the output read, planned %0d",
          probes[i].block,
          probes[i].pair,
          probes[i].read - probes[i].pop,
          probes[i].ahead
          ));
    end
    if (probes.size() > 0)
      report.note($sformatf(
                  "model output reads forwarding an in-flight entry %0d, a queued entry %0d",
                  model.forwarded_busy,
                  model.forwarded_queue
                  ));

    // The invariant checker must have run
    report.note($sformatf(
                "invariant checker: %0d slot checks, %0d retiring sets, %0d codewords recomputed, %0d flips, %0d output row pairs",
                dut.u_syn_inv_chk.slot_checks,
                dut.u_syn_inv_chk.retired_checked,
                dut.u_syn_inv_chk.recomputed,
                dut.u_syn_inv_chk.flips_applied,
                dut.u_syn_inv_chk.pairs_compared
                ));
    report.check(
        dut.u_syn_inv_chk.slot_checks > 0 && dut.u_syn_inv_chk.recomputed > 0 &&
                     dut.u_syn_inv_chk.pairs_compared > 0,
        "invariant checker made no check");
    if (config_value.w_plan.size() == 1 && config_value.break_frame.size() == 0)
      report.check(
          latency_low == 320 * config_value.w_plan[0] + 46 &&
                   latency_high == 320 * config_value.w_plan[0] + 46,
          $sformatf(
          "latency %0d..%0d, specified %0d",
          latency_low,
          latency_high,
          320 * config_value.w_plan[0] + 46
          ));
    if (clean) report.check(residual_bits == 0, $sformatf("%0d residual bits", residual_bits));
    report.check(out_pairs > 0, "no row pair output");
    foreach (field_errors[i])
    if (field_errors[i] != 0)
      report.note($sformatf("%0d mismatches of %s", field_errors[i], field_name[i]));
    if (first_error_cycle >= 0)
      report.note($sformatf("first mismatch at cycle %0d", first_error_cycle));
    corner_finish();
    report.finish();
  end

endmodule
