// Frame aligner testbench

module tb_frame_aligner
  import acf_pkg::*;
  import acf_unit_tb_pkg::*;
#(
    parameter int OFFSETS = int'(LINE_W)
);

  localparam longint LINE_BITS = longint'(LINE_W);
  localparam longint FRAME_BITS = longint'(WORDS_PER_FRAME) * LINE_BITS;
  localparam longint MARKER_BITS = longint'(OH_MARKER_W);
  localparam int FRAME_WORDS = int'(WORDS_PER_FRAME);
  localparam int WORD_BITS = int'(LINE_W);
  localparam int RING_WORDS = 2048;
  localparam int MAX_LATENCY = 4;
  localparam int MAX_HUNT_LAG = 8;
  localparam int MAX_T = 8;
  localparam int LOCK_FRAMES = 4;
  localparam int BAD_MARKER_ERRORS = 24;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [2*LINE_W-1:0] line_pair_t;

  typedef struct {
    bit     garbage;
    longint bits;
    int     words;
    int     marker_errors;
  } source_item_t;

  typedef struct {
    align_state_e from_state;
    align_state_e to_state;
    longint       position;
  } align_event_t;

  logic clk;
  logic rst_n;
  logic rx_srst;
  line_t line_align_data;
  logic [3:0] ctl_align_limit;
  logic [3:0] ctl_align_n_lock;
  logic [3:0] ctl_align_n_loss;
  line_word_t align_gen_pair;
  logic align_gen_primer;
  align_state_e align_ctl_state;
  logic align_ctl_in_frame;
  logic align_ctl_lof_event;

  acf_frame_aligner #(
      .OFFSETS(OFFSETS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rx_srst            (rx_srst),
      .line_align_data    (line_align_data),
      .ctl_align_limit    (ctl_align_limit),
      .ctl_align_n_lock   (ctl_align_n_lock),
      .ctl_align_n_loss   (ctl_align_n_loss),
      .align_gen_pair     (align_gen_pair),
      .align_gen_primer   (align_gen_primer),
      .align_ctl_state    (align_ctl_state),
      .align_ctl_in_frame (align_ctl_in_frame),
      .align_ctl_lof_event(align_ctl_lof_event)
  );

  acf_unit_report report;
  acf_unit_random rng;
  longint watchdog_cycles;

  // Line source
  line_pair_t pending_bits;
  int pending_fill;
  source_item_t source_queue[$];
  int frame_word;
  int frame_words;
  int frame_marker_errors;
  longint garbage_left;
  longint pushed_bits;
  longint marker_positions[$];
  real error_ratio;
  longint next_error_bit;
  longint line_errors;
  line_t ring[RING_WORDS];
  longint line_index;

  // Reference state machine
  align_state_e model_state;
  int good_count;
  int bad_count;
  longint expected_marker;
  longint hunt_from;
  longint output_base;
  longint sync_position;
  bit output_known;
  align_event_t expected_events[$];
  int limit_value;
  int n_lock_value;
  int n_loss_value;
  int srst_left;
  longint srst_window_end;

  // Monitor
  align_state_e seen_state;
  bit valid_seen;
  int primer_left;
  int latency_first;
  int latency_last_min;
  longint words_checked;
  longint frames_out;
  int lof_seen;
  int lof_expected;
  int loss_entries;
  int bad_markers;
  int markers_judged;
  longint sync_entry_index;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count cycles and stop a hung run
  longint cycle;
  initial cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles)
      $fatal(1, "tb_frame_aligner: watchdog expired at cycle %0d", cycle);
  end

  function automatic string state_name(align_state_e state);
    case (state)
      ALIGN_HUNT: return "hunt";
      ALIGN_PRESYNC: return "presync";
      ALIGN_SYNC: return "sync";
      default: return "loss";
    endcase
  endfunction

  function automatic int effective_limit();
    return limit_value > MAX_T ? MAX_T : limit_value;
  endfunction

  function automatic int effective_loss();
    return n_loss_value == 0 ? 1 : n_loss_value;
  endfunction

  // Read 1,280 line bits from a bit position
  function automatic line_t line_bits(longint position);
    longint word_index;
    int shift;
    line_pair_t both;
    word_index = position / LINE_BITS;
    shift = int'(position % LINE_BITS);
    both = {ring[int'((word_index+1)%RING_WORDS)], ring[int'(word_index%RING_WORDS)]};
    both = both >> shift;
    return both[LINE_W-1:0];
  endfunction

  function automatic int marker_distance(longint position);
    line_t bits;
    bits = line_bits(position);
    return $countones(bits[OH_MARKER_W-1:0] ^ MARKER);
  endfunction

  // Append a chunk of up to one word to the bit stream
  function automatic void push_chunk(line_t chunk, int length);
    line_pair_t wide;
    wide = {{LINE_W{1'b0}}, chunk & ({LINE_W{1'b1}} >> (WORD_BITS - length))};
    pending_bits |= wide << pending_fill;
    pending_fill += length;
    pushed_bits += length;
  endfunction

  function automatic logic [OH_MARKER_W-1:0] marker_error_mask(int errors);
    logic [OH_MARKER_W-1:0] mask;
    mask = '0;
    while ($countones(mask) < errors) mask[rng.below(int'(OH_MARKER_W))] = 1'b1;
    return mask;
  endfunction

  // Build the next line word from frames, garbage and line errors
  function automatic line_t next_line_word();
    line_t word;
    while (pending_fill < WORD_BITS) begin
      if (frame_word >= 0) begin
        word = rng.line_word();
        if (frame_word == 0) begin
          word[OH_MARKER_W-1:0] = MARKER ^ marker_error_mask(frame_marker_errors);
          marker_positions.push_back(pushed_bits);
        end
        push_chunk(word, WORD_BITS);
        frame_word++;
        if (frame_word == frame_words) frame_word = -1;
      end else if (garbage_left > 0) begin
        int length;
        length = garbage_left > LINE_BITS ? WORD_BITS : int'(garbage_left);
        push_chunk(rng.line_word(), length);
        garbage_left -= length;
      end else if (source_queue.size() != 0) begin
        source_item_t item;
        item = source_queue.pop_front();
        if (item.garbage) begin
          garbage_left = item.bits;
        end else begin
          frame_word = 0;
          frame_words = item.words;
          frame_marker_errors = item.marker_errors;
        end
      end else begin
        frame_word = 0;
        frame_words = FRAME_WORDS;
        frame_marker_errors = 0;
      end
    end
    word = pending_bits[LINE_W-1:0];
    pending_bits = pending_bits >> LINE_BITS;
    pending_fill -= WORD_BITS;

    // Flip line bits at the error ratio
    if (error_ratio > 0.0) begin
      while (next_error_bit < (line_index + 1) * LINE_BITS) begin
        word[int'(next_error_bit-line_index*LINE_BITS)] ^= 1'b1;
        line_errors++;
        next_error_bit += rng.error_gap(error_ratio);
      end
    end
    return word;
  endfunction

  function automatic void queue_frame(int marker_errors);
    source_queue.push_back('{garbage: 1'b0, bits: 0, words: FRAME_WORDS,
                           marker_errors: marker_errors});
  endfunction

  // Drop the stream and start frames with the next marker at a bit offset
  function automatic void restart_stream(int words_ahead, int offset);
    longint target;
    source_queue.delete();
    frame_word = -1;
    garbage_left = 0;
    target = (line_index + 1 + words_ahead) * LINE_BITS + offset;
    source_queue.push_back('{garbage: 1'b1, bits: target - pushed_bits, words: 0,
                           marker_errors: 0});
  endfunction

  function automatic void expect_event(align_state_e to_state, longint position);
    expected_events.push_back('{from_state: model_state, to_state: to_state, position: position
                              });
    model_state = to_state;
  endfunction

  // Advance the reference state machine over the word just driven
  function automatic void model_step();
    longint driven_end;
    driven_end = (line_index + 1) * LINE_BITS;
    while (marker_positions.size() != 0 && marker_positions[0] < driven_end - RING_WORDS / 2 * LINE_BITS)
    void'(marker_positions.pop_front());
    if (srst_left > 0) return;

    if (model_state == ALIGN_HUNT) begin
      while (marker_positions.size() != 0 && marker_positions[0] + MARKER_BITS <= driven_end) begin
        longint position;
        position = marker_positions.pop_front();
        if (position < hunt_from) continue;
        if (marker_distance(position) <= effective_limit()) begin
          expect_event(ALIGN_PRESYNC, position);
          good_count = 1;
          expected_marker = position + FRAME_BITS;
          break;
        end
      end
    end else if (expected_marker + MARKER_BITS <= driven_end) begin
      bit good;
      longint position;
      position = expected_marker;
      good = marker_distance(position) <= effective_limit();
      expected_marker += FRAME_BITS;
      if (model_state inside {ALIGN_SYNC, ALIGN_LOSS}) begin
        markers_judged++;
        if (!good) bad_markers++;
      end
      case (model_state)
        ALIGN_PRESYNC: begin
          if (good) begin
            good_count++;
            if (good_count >= n_lock_value) begin
              expect_event(ALIGN_SYNC, position);
              output_base   = position;
              sync_position = position;
              output_known  = 1'b1;
            end
          end else begin
            expect_event(ALIGN_HUNT, position);
            hunt_from = position + 1;
          end
        end
        ALIGN_SYNC: begin
          if (!good) begin
            bad_count = 1;
            if (bad_count >= effective_loss()) begin
              expect_event(ALIGN_HUNT, position);
              lof_expected++;
              hunt_from = position + 1;
            end else begin
              expect_event(ALIGN_LOSS, position);
            end
          end
        end
        default: begin
          if (good) begin
            expect_event(ALIGN_SYNC, position);
          end else begin
            bad_count++;
            if (bad_count >= effective_loss()) begin
              expect_event(ALIGN_HUNT, position);
              lof_expected++;
              hunt_from = position + 1;
            end
          end
        end
      endcase
    end
  endfunction

  // Match a state change of the aligner with the next expected one
  function automatic void check_transition(align_state_e new_state);
    align_event_t item;
    longint reference_word;
    int lag;
    if (line_index <= srst_window_end) begin
      report.check(new_state == ALIGN_HUNT, $sformatf(
                   "word %0d: %s during soft reset", line_index, state_name(new_state)));
      return;
    end
    if (expected_events.size() == 0) begin
      report.check(1'b0, $sformatf(
                   "word %0d: unexpected change %s -> %s",
                   line_index,
                   state_name(
                       seen_state
                   ),
                   state_name(
                       new_state
                   )
                   ));
      return;
    end
    item = expected_events.pop_front();
    if (item.to_state == ALIGN_PRESYNC && item.from_state == ALIGN_HUNT) begin
      reference_word = (item.position + MARKER_BITS - 1) / LINE_BITS;
    end else begin
      reference_word = (item.position + LINE_BITS - 1) / LINE_BITS;
    end
    lag = int'(line_index - reference_word);
    report.check(
        item.from_state == seen_state && item.to_state == new_state && lag >= 1 && lag <= MAX_HUNT_LAG,
        $sformatf(
        "word %0d: change %s -> %s, expected %s -> %s for the marker at bit %0d, lag %0d",
        line_index,
        state_name(
            seen_state
        ),
        state_name(
            new_state
        ),
        state_name(
            item.from_state
        ),
        state_name(
            item.to_state
        ),
        item.position,
        lag
        ));
    if (new_state == ALIGN_LOSS) loss_entries++;
    if (new_state == ALIGN_SYNC && seen_state == ALIGN_PRESYNC) sync_entry_index = line_index;
  endfunction

  // Check one aligned row pair against the line bits it should carry
  function automatic void check_output();
    longint reach;
    longint frame_number;
    longint position;
    int latency;
    int first_latency;
    bit rising;
    rising = !valid_seen;
    valid_seen = 1'b1;
    if (!output_known) begin
      report.check(1'b0, $sformatf(
                   "word %0d: row pair %0d out while the model is out of frame",
                   line_index,
                   align_gen_pair.word
                   ));
      return;
    end

    // Find the latest frame whose row pair has fully arrived. Latency counts from the word that
    // carries the first bit of the row pair, because the receive latency is defined from the first bit.
    reach = (line_index - 1) * LINE_BITS - output_base - longint'(align_gen_pair.word) * LINE_BITS;
    if (reach < 0) begin
      report.check(1'b0, $sformatf(
                   "word %0d: row pair %0d out before it arrived", line_index, align_gen_pair.word
                   ));
      return;
    end
    frame_number = reach / FRAME_BITS;
    position = output_base + frame_number * FRAME_BITS + longint'(align_gen_pair.word) * LINE_BITS;
    latency = int'(line_index - (position + LINE_BITS - 1) / LINE_BITS);
    first_latency = int'(line_index - position / LINE_BITS);
    if (latency < latency_last_min) latency_last_min = latency;
    if (latency_first < 0) begin
      latency_first = first_latency;
      report.note($sformatf(
                  "latency %0d cycles from the word with the first bit of a row pair", first_latency
                  ));
    end
    report.check(first_latency == latency_first, $sformatf(
                 "word %0d: row pair %0d at bit offset %0d after %0d cycles, expected %0d",
                 line_index,
                 align_gen_pair.word,
                 position % LINE_BITS,
                 first_latency,
                 latency_first
                 ));
    report.check(align_gen_pair.data == line_bits(position), $sformatf(
                 "word %0d: row pair %0d of the frame at bit %0d, %0d bits differ",
                 line_index,
                 align_gen_pair.word,
                 position - longint'(align_gen_pair.word) * LINE_BITS,
                 $countones(
                     align_gen_pair.data ^ line_bits(position)
                 )
                 ));
    report.check(
        align_gen_pair.sof == (align_gen_pair.word == 0), $sformatf(
        "word %0d: sof %b on row pair %0d", line_index, align_gen_pair.sof, align_gen_pair.word));

    // Expect the primer on the whole first block after sync
    if (rising) begin
      report.check(align_gen_pair.word == 0 && position == sync_position, $sformatf(
                   "word %0d: output starts with row pair %0d at bit %0d, expected the frame at bit %0d",
                   line_index,
                   align_gen_pair.word,
                   position,
                   sync_position
                   ));
      primer_left = FRAME_WORDS;
    end
    report.check(
        align_gen_primer == (primer_left > 0), $sformatf(
        "word %0d: primer %b on row pair %0d", line_index, align_gen_primer, align_gen_pair.word));
    if (primer_left > 0) primer_left--;
    if (align_gen_pair.sof) frames_out++;
    words_checked++;
  endfunction

  // Check the outputs, then drive one line word
  task automatic step();
    @(negedge clk);

    if (rst_n) begin
      if (align_ctl_state != seen_state) begin
        check_transition(align_ctl_state);
        seen_state = align_ctl_state;
      end
      if (align_ctl_lof_event) lof_seen++;
      if (align_gen_pair.valid) begin
        check_output();
      end else begin
        if (valid_seen && primer_left > 0 && line_index > srst_window_end)
          report.check(1'b0, $sformatf(
                       "word %0d: output stopped inside the primer block", line_index));
        valid_seen  = 1'b0;
        primer_left = 0;
      end
    end

    // Hold or release the soft reset
    if (srst_left > 0) begin
      rx_srst <= 1'b1;
      srst_left--;
      model_state  = ALIGN_HUNT;
      output_known = 1'b0;
      expected_events.delete();
      hunt_from = (line_index + 1) * LINE_BITS;
      srst_window_end = line_index + 1;
    end else begin
      rx_srst <= 1'b0;
    end

    begin
      line_t word;
      word = next_line_word();
      line_align_data <= word;
      ring[int'(line_index%RING_WORDS)] = word;
    end
    model_step();
    line_index++;
  endtask

  task automatic run_words(int count);
    repeat (count) step();
  endtask

  // Run until the aligner is in sync, within a number of frames
  task automatic run_to_sync(int frames, string what);
    longint start;
    start = line_index;
    while (seen_state != ALIGN_SYNC && line_index - start < longint'(frames) * FRAME_WORDS + 2 * MAX_HUNT_LAG)
      step();
    report.check(seen_state == ALIGN_SYNC, $sformatf("%s: no sync within %0d frames", what, frames
                 ));
  endtask

  // Hold the soft reset, change the thresholds and restart the stream at an offset
  task automatic restart(int limit, int n_lock, int n_loss, int offset, int words_ahead = -1);
    srst_left = 2;
    step();
    limit_value  = limit;
    n_lock_value = n_lock;
    n_loss_value = n_loss;
    ctl_align_limit  <= 4'(limit);
    ctl_align_n_lock <= 4'(n_lock);
    ctl_align_n_loss <= 4'(n_loss);
    restart_stream(words_ahead < 0 ? 4 + rng.below(4) : words_ahead, offset);
    step();
  endtask

  // Pulse rst_n in the middle of traffic and start frames at an offset
  task automatic hard_reset(int offset);
    rst_n <= 1'b0;
    model_state = ALIGN_HUNT;
    hunt_from = 64'h7FFF_FFFF_FFFF_FFFF;
    output_known = 1'b0;
    step();
    expected_events.delete();
    seen_state  = ALIGN_HUNT;
    valid_seen  = 1'b0;
    primer_left = 0;
    restart_stream(3, offset);
    step();
    rst_n <= 1'b1;
    hunt_from = line_index * LINE_BITS;
    srst_window_end = line_index + 1;
    step();
  endtask

  // Let expected changes come out, then compare the totals
  task automatic settle();
    run_words(2 * MAX_HUNT_LAG);
    report.check(expected_events.size() == 0, $sformatf(
                 "%0d expected state changes did not happen, first %s -> %s",
                 expected_events.size(),
                 expected_events.size() != 0 ? state_name(
                     expected_events[0].from_state
                 ) : "",
                 expected_events.size() != 0 ? state_name(
                     expected_events[0].to_state
                 ) : ""
                 ));
    report.check(lof_seen == lof_expected, $sformatf(
                 "%0d loss of frame events, expected %0d", lof_seen, lof_expected));
  endtask

  // Lock at every offset of a range with the default thresholds
  task automatic test_offsets(int first, int last);
    int lock_words_max;
    lock_words_max = 0;
    for (int offset = first; offset <= last; offset++) begin
      longint release_index;
      longint checked_before;
      restart(MAX_T, 2, 4, offset, offset % 8);
      release_index = line_index - 1;
      run_to_sync(LOCK_FRAMES, $sformatf("offset %0d", offset));
      if (seen_state == ALIGN_SYNC) begin
        int lock_words;
        lock_words = int'(sync_entry_index - release_index);
        if (lock_words > lock_words_max) lock_words_max = lock_words;
        report.check(lock_words <= LOCK_FRAMES * FRAME_WORDS, $sformatf(
                     "offset %0d: sync after %0d words", offset, lock_words));
      end
      checked_before = words_checked;
      while (words_checked < checked_before + 8 && seen_state == ALIGN_SYNC) step();
      if (offset % 128 == 127 || offset == last)
        report.note($sformatf(
                    "offsets %0d..%0d locked, longest lock %0d words, %0d row pairs checked",
                    first,
                    offset,
                    lock_words_max,
                    words_checked
                    ));
    end
    settle();
  endtask

  // Marker errors up to T are found and more are rejected, in hunt and in sync
  task automatic test_threshold();
    int limits[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 15};
    foreach (limits[n]) begin
      int limit;
      int errors[$];
      limit = limits[n] > MAX_T ? MAX_T : limits[n];

      // Reject the first marker in hunt
      restart(limits[n], 2, 4, rng.below(OFFSETS));
      queue_frame(limit + 1);
      run_to_sync(4, $sformatf("T %0d, first marker with %0d errors", limits[n], limit + 1));

      // Accept the first marker in hunt
      restart(limits[n], 2, 4, rng.below(OFFSETS));
      queue_frame(limit);
      queue_frame(limit);
      run_to_sync(3, $sformatf("T %0d, markers with %0d errors", limits[n], limit));

      // Judge markers while locked
      errors = '{limit, limit + 1, limit == 0 ? 0 : limit - 1, MAX_T + 1, BAD_MARKER_ERRORS, MAX_T};
      foreach (errors[e]) begin
        queue_frame(errors[e]);
        queue_frame(0);
      end
      run_words((errors.size() * 2 + 1) * FRAME_WORDS);
      settle();
      report.note($sformatf(
                  "T %0d done, %0d loss entries, %0d markers judged in frame",
                  limits[n],
                  loss_entries,
                  markers_judged
                  ));
    end
  endtask

  // Draw the bits of a slip from a stream at an offset. A reduced search must
  // land on one of its own offsets, so it draws the new offset instead.
  function automatic int slip_bits(int offset);
    if (OFFSETS == WORD_BITS) return rng.below(WORD_BITS);
    return (rng.below(OFFSETS) - offset + WORD_BITS) % WORD_BITS;
  endfunction

  // Loss of frame after N_LOSS bad markers, re-lock in place and after a slip
  task automatic test_loss();
    int settings[$][2] = '{'{2, 4}, '{3, 2}, '{2, 1}, '{3, 0}, '{4, 3}};
    foreach (settings[n]) begin
      int n_lock;
      int n_loss;
      int losses;
      int shift_words;
      int offset;
      n_lock = settings[n][0];
      n_loss = settings[n][1];
      losses = n_loss == 0 ? 1 : n_loss;
      offset = rng.below(OFFSETS);
      restart(MAX_T, n_lock, n_loss, offset);
      run_to_sync(n_lock + 2, $sformatf("N_LOCK %0d", n_lock));

      // Stay in frame with one bad marker short of the limit
      repeat (losses - 1) queue_frame(BAD_MARKER_ERRORS);
      queue_frame(0);
      run_words((losses + 2) * FRAME_WORDS);
      report.check(seen_state == ALIGN_SYNC && lof_seen == lof_expected, $sformatf(
                   "N_LOSS %0d: not in sync after %0d bad markers", n_loss, losses - 1));

      // Lose the frame and lock again at the same offset
      repeat (losses) queue_frame(BAD_MARKER_ERRORS);
      run_words((losses + 1) * FRAME_WORDS);
      report.check(
          lof_seen == lof_expected && lof_expected > 0, $sformatf(
          "N_LOSS %0d: %0d loss of frame events, expected %0d", n_loss, lof_seen, lof_expected));
      run_to_sync(n_lock + 2, $sformatf("N_LOCK %0d after loss of frame", n_lock));

      // Slip the stream in the middle of a block and lock at the new offset
      shift_words = rng.range(100, 220);
      source_queue.push_back('{garbage: 1'b0, bits: 0, words: shift_words, marker_errors: 0});
      source_queue.push_back('{garbage: 1'b1,
                             bits: longint'(rng.range(20, 50)) * LINE_BITS + slip_bits(offset),
                             words: 0, marker_errors: 0});
      run_words((losses + 1) * FRAME_WORDS);
      run_to_sync(n_lock + 3, $sformatf("N_LOCK %0d after a slip", n_lock));
      run_words(FRAME_WORDS);

      // Reset the whole unit in the middle of a frame
      run_words(rng.range(1, FRAME_WORDS - 1));
      hard_reset(rng.below(OFFSETS));
      run_to_sync(n_lock + 2, $sformatf("N_LOCK %0d after rst_n", n_lock));
      run_words(rng.range(1, 20));
      settle();
      report.note($sformatf(
                  "N_LOCK %0d N_LOSS %0d done, %0d loss of frame events, %0d row pairs checked",
                  n_lock,
                  n_loss,
                  lof_seen,
                  words_checked
                  ));
    end
  endtask

  // Hold lock under random line errors
  task automatic test_noisy(int frames, int ratio_ppm);
    longint frames_before;
    error_ratio = real'(ratio_ppm) * 1.0e-6;
    next_error_bit = (line_index + 1) * LINE_BITS + rng.error_gap(error_ratio);
    restart(MAX_T, 2, 4, rng.below(OFFSETS));
    run_to_sync(LOCK_FRAMES, $sformatf("error ratio %0d ppm", ratio_ppm));
    frames_before = frames_out;
    while (frames_out < frames_before + frames) begin
      step();
      if (frames_out % 250 == 0 && align_gen_pair.sof && align_gen_pair.valid)
        report.note($sformatf(
                    "%0d frames at %0d ppm, %0d bad markers, %0d loss entries, %0d loss of frame",
                    frames_out - frames_before,
                    ratio_ppm,
                    bad_markers,
                    loss_entries,
                    lof_seen
                    ));
    end
    settle();
    if (ratio_ppm <= 10_000)
      report.check(lof_seen == 0, $sformatf("lock lost %0d times at %0d ppm", lof_seen, ratio_ppm));
    report.note($sformatf(
                "%0d frames at %0d ppm: %0d line errors, %0d bad markers of %0d, %0d loss entries, %0d loss of frame",
                frames_out - frames_before,
                ratio_ppm,
                line_errors,
                bad_markers,
                markers_judged,
                loss_entries,
                lof_seen
                ));
  endtask

  initial begin
    int seed;
    int first;
    int last;
    int frames;
    int ratio_ppm;
    string test;
    report = new("tb_frame_aligner");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "offsets";
    if (!$value$plusargs("OFFSET_FIRST=%d", first)) first = 0;
    if (!$value$plusargs("OFFSET_LAST=%d", last)) last = OFFSETS - 1;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 2000;
    if (!$value$plusargs("RATIO_PPM=%d", ratio_ppm)) ratio_ppm = 10_000;
    rng = new(seed);
    watchdog_cycles = 2_000_000;
    if (test == "offsets") watchdog_cycles = longint'(last - first + 1) * 800 + 10_000;
    if (test == "noisy") watchdog_cycles = longint'(frames + 100) * FRAME_WORDS;

    // Start the source and the model
    pending_bits = '0;
    pending_fill = 0;
    frame_word = -1;
    garbage_left = LINE_BITS * 5 + rng.below(WORD_BITS);
    pushed_bits = 0;
    error_ratio = 0.0;
    next_error_bit = 0;
    line_errors = 0;
    line_index = 0;
    model_state = ALIGN_HUNT;
    hunt_from = 0;
    output_known = 1'b0;
    srst_left = 0;
    srst_window_end = 0;
    seen_state = ALIGN_HUNT;
    valid_seen = 1'b0;
    primer_left = 0;
    latency_first = -1;
    latency_last_min = MAX_LATENCY + 1;
    words_checked = 0;
    frames_out = 0;
    lof_seen = 0;
    lof_expected = 0;
    loss_entries = 0;
    bad_markers = 0;
    markers_judged = 0;
    sync_entry_index = 0;
    limit_value = MAX_T;
    n_lock_value = 2;
    n_loss_value = 4;
    rst_n = 1'b0;
    rx_srst = 1'b0;
    line_align_data = '0;
    ctl_align_limit = 4'(MAX_T);
    ctl_align_n_lock = 4'd2;
    ctl_align_n_loss = 4'd4;
    report.note($sformatf("test %s, seed %0d", test, seed));

    // Leave reset with the line running
    repeat (3) step();
    rst_n <= 1'b1;
    srst_left = 1;
    step();

    case (test)
      "offsets": test_offsets(first, last);
      "threshold": test_threshold();
      "loss": test_loss();
      "noisy": test_noisy(frames, ratio_ppm);
      default: $fatal(1, "tb_frame_aligner: unknown test %s", test);
    endcase

    report.note($sformatf(
                "%0d row pairs and %0d frames checked, latency %0d cycles from the first bit, %0d from the last",
                words_checked,
                frames_out,
                latency_first,
                latency_last_min
                ));
    report.check(latency_first <= MAX_LATENCY, $sformatf(
                 "latency from the word with the first bit of a row pair is %0d cycles, limit %0d",
                 latency_first,
                 MAX_LATENCY
                 ));
    report.finish();
  end

endmodule
