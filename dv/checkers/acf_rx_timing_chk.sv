// Receive timing checker

module acf_rx_timing_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rx_srst,
    // Only the timing fields of the wide words are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input gen_write_t gen_upd_write,
    input logic [W_W-1:0] ctl_core_w,
    input logic ctl_client_loopback,
    input slot_state_t sched_upd_slot,
    input logic issue_valid,
    input logic [ISSUE_IDX_W-1:0] issue_index,
    input logic accept_valid,
    input logic [ISSUE_IDX_W-1:0] accept_issue,
    input logic [SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ,
    input rx_word_t window_deframer_word,
    input rx_word_t window_deframer_next_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic m_client_tvalid
);

  localparam int FRAME = 320;
  localparam int SLOT_LENGTH = 53;
  localparam int ISSUES = 40;
  localparam int FIRST_ACCEPT = 8;
  localparam int DRAIN_PHASE = 52;
  localparam int EPOCH_LEAD_PAIRS = 312;
  localparam int CLOSE_PHASE = 47;
  localparam int GAIN_MAX = 18;
  localparam int WINDOW_LAT = 6;
  localparam int BACK_END_LAT = 4;
  // Latency is taken from the line word that starts the first row pair of a slot, which can be
  // one cycle before the word that holds its first bit, so the figure errs high by up to 1.
  localparam int FRONT_LAT = 5 + 3;
  localparam int LATENCY_MARGIN = 64;
  localparam int FRAME_SLOTS = 300;
  localparam int PAIR_BITS = 1212;
  localparam int OVERHEAD_BITS = 3840;
  localparam int WORD_BITS = 1280;
  localparam int MEMORIES = 7;
  localparam int REPORT_LIMIT = 8;

  typedef struct {
    int start;
    int slot;
    int set;
  } slot_plan_t;

  typedef struct {
    int due;
    int block;
    int window;
  } block_due_t;

  typedef struct {
    int pair;
    bit second;
  } window_out_t;

  typedef struct {
    int block;
    int slot;
    int line_cycle;
    int window;
  } client_out_t;

  // Schedule of the running core, rebuilt from the writes and W alone
  // The model is a testbench process, so it uses blocking assignments in order
  /* verilator lint_off BLKSEQ */
  int now;
  bit running;
  int set1_start;
  int next_epoch;
  int epoch;
  int window_last;
  int closed_upto;
  slot_plan_t slots[$];
  int close_cycle;
  int close_first;
  int close_last;
  int close_window;
  block_due_t due[$];
  int busy_until;
  window_out_t window_expected[int];
  client_out_t client_expected[int];
  bit loopback_q;
  int slot_ending[FRAME];

  // Results, printed at the end
  int slots_started;
  int issues_checked;
  int drains_checked;
  int pairs_checked;
  int words_checked;
  int latency_low;
  int latency_high;
  int reported;

  // Pass outcome of the cycle for the assertions
  logic epoch_ok;
  logic slot_ok;
  logic issue_ok;
  logic accept_ok;
  logic drain_ok;
  logic window_ok;
  logic word_ok;
  logic gap_ok;
  logic latency_ok;

  function automatic void note(string text);
    if (reported < REPORT_LIMIT) $display("acf_rx_timing_chk: cycle %0d: %s", now, text);
    reported++;
  endfunction

  function automatic int clamp_window(logic [W_W-1:0] value);
    if (int'(value) < int'(W_MIN)) return int'(W_MIN);
    if (int'(value) > int'(W_MAX)) return int'(W_MAX);
    return int'(value);
  endfunction

  // Slots of an epoch and the set of slot j, from the passes table
  function automatic int epoch_slots(int window);
    if (window < 2) return 0;
    if (window <= 4) return 6;
    return window - 1;
  endfunction

  function automatic int slot_set(int oldest, int window, int slot);
    return oldest + slot % (window - 1);
  endfunction

  function automatic int first_pair(int slot);
    return (OVERHEAD_BITS + WORD_BITS * slot) / PAIR_BITS;
  endfunction

  function automatic int last_pair(int slot);
    return (OVERHEAD_BITS + WORD_BITS * (slot + 1) - 1) / PAIR_BITS;
  endfunction

  function automatic void forget();
    running = 1'b0;
    slots.delete();
    due.delete();
    close_cycle = -1;
    busy_until  = 0;
    window_expected.delete();
  endfunction

  // Drop the client words that a soft reset keeps off the port
  function automatic void drop_client_words(int from);
    int cycles[$];
    foreach (client_expected[cycle]) if (cycle >= from) cycles.push_back(cycle);
    foreach (cycles[i]) client_expected.delete(cycles[i]);
  endfunction

  // Adopt W at an epoch start and plan its slots and closes
  function automatic void start_epoch();
    int window;
    int oldest;
    int limit;
    epoch++;
    window = clamp_window(ctl_core_w);
    if (window > window_last + 1) window = window_last + 1;
    oldest = epoch - window + 1;
    for (int j = 0; j < epoch_slots(window); j++) begin
      slots.push_back('{start: now + SLOT_LENGTH * j, slot: j, set: slot_set(oldest, window, j)
                      });
    end
    limit = epoch - window;
    if (limit > closed_upto) begin
      close_cycle  = now + CLOSE_PHASE;
      close_first  = closed_upto + 1;
      close_last   = limit;
      close_window = (window > window_last) ? window : window_last;
      closed_upto  = limit;
    end
    window_last = window;
    next_epoch  = now + FRAME;
  endfunction

  // Compare one cycle of a planned slot with the scheduler and the update path
  function automatic void check_slot(slot_plan_t plan);
    int phase;
    phase = now - plan.start;
    if (phase == 0) slots_started++;
    if (!sched_upd_slot.active || int'(sched_upd_slot.slot) != plan.slot
        || int'(sched_upd_slot.phase) != phase
        || int'(sched_upd_slot.decoded) != plan.set % MEMORIES) begin
      slot_ok = 1'b0;
      note($sformatf(
           "slot %0d phase %0d of set %0d should run, got active %0b slot %0d phase %0d memory %0d",
           plan.slot,
           phase,
           plan.set,
           sched_upd_slot.active,
           sched_upd_slot.slot,
           sched_upd_slot.phase,
           sched_upd_slot.decoded
           ));
    end
    if (phase < ISSUES) begin
      issues_checked++;
      if (!issue_valid || int'(issue_index) != phase) begin
        issue_ok = 1'b0;
        note($sformatf("slot %0d does not issue cycle %0d", plan.slot, phase));
      end
    end
    if (phase >= FIRST_ACCEPT && phase < FIRST_ACCEPT + ISSUES) begin
      if (!accept_valid || int'(accept_issue) != phase - FIRST_ACCEPT) begin
        accept_ok = 1'b0;
        note($sformatf(
             "slot %0d misses the acceptance of issue cycle %0d", plan.slot, phase - FIRST_ACCEPT));
      end
    end else if (accept_valid) begin
      accept_ok = 1'b0;
      note($sformatf("acceptance in phase %0d of slot %0d", phase, plan.slot));
    end
    if (phase == DRAIN_PHASE) begin
      drains_checked++;
      if (syn_queue_occ != '0) begin
        drain_ok = 1'b0;
        note($sformatf("slot %0d has syndrome queue entries left at phase %0d", plan.slot, phase));
      end
    end
  endfunction

  // Output one block from its start cycle, two row pairs in the first cycles of the pair list
  function automatic void start_block(block_due_t block);
    int gain;
    int pair;
    int cycle;
    gain  = (now - block.due > GAIN_MAX) ? GAIN_MAX : now - block.due;
    pair  = 0;
    cycle = now + WINDOW_LAT;
    while (pair < FRAME) begin
      bit second;
      second = acf_rx_model_pkg::catchup_doubles(pair, gain);
      window_expected[cycle] = '{pair: pair, second: second};
      for (int k = pair; k <= pair + int'(second); k++) begin
        int j;
        j = slot_ending[k];
        if (j >= 0) begin
          int line_cycle;
          line_cycle = set1_start + FRAME * (block.block - 1) + first_pair(j) - FRONT_LAT;
          if (client_expected.exists(cycle + BACK_END_LAT)) begin
            $error("acf_rx_timing_chk: two client words planned for cycle %0d",
                   cycle + BACK_END_LAT);
          end
          client_expected[cycle+BACK_END_LAT] = '{
              block: block.block,
              slot: j,
              line_cycle: line_cycle,
              window: (now == block.due) ? block.window : int'(W_MAX)
          };
        end
      end
      pair += second ? 2 : 1;
      cycle++;
    end
    busy_until = now + FRAME - gain;
  endfunction

  // Count every edge and find the slot that each row pair completes
  initial begin
    now = 0;
    foreach (slot_ending[k]) slot_ending[k] = -1;
    for (int j = 0; j < FRAME_SLOTS; j++) slot_ending[last_pair(j)] = j;
  end

  always @(posedge clk) begin
    epoch_ok = 1'b1;
    slot_ok = 1'b1;
    issue_ok = 1'b1;
    accept_ok = 1'b1;
    drain_ok = 1'b1;
    window_ok = 1'b1;
    word_ok = 1'b1;
    gap_ok = 1'b1;
    latency_ok = 1'b1;
    if (!rst_n) begin
      loopback_q = 1'b0;
      slots_started = 0;
      issues_checked = 0;
      drains_checked = 0;
      pairs_checked = 0;
      words_checked = 0;
      latency_low = 0;
      latency_high = 0;
      reported = 0;
      forget();
      client_expected.delete();
    end else begin
      bit flush;
      flush = rx_srst || (running && !gen_upd_write.valid);

      // Compare the window output with the planned row pairs
      if (window_expected.exists(now)) begin
        window_out_t planned;
        planned = window_expected[now];
        pairs_checked++;
        if (!window_deframer_word.valid || int'(window_deframer_word.word) != planned.pair
            || window_deframer_next_word.valid != planned.second) begin
          window_ok = 1'b0;
          note($sformatf(
               "window output should be row pair %0d%s, got valid %0b pair %0d next %0b",
               planned.pair,
               planned.second ? " with the next" : "",
               window_deframer_word.valid,
               window_deframer_word.word,
               window_deframer_next_word.valid
               ));
        end
        window_expected.delete(now);
      end else if (window_deframer_word.valid) begin
        window_ok = 1'b0;
        note($sformatf(
             "window output of row pair %0d where the schedule has none", window_deframer_word.word
             ));
      end

      // Compare m_client with the planned words, unless it carries the loopback
      if (rx_srst) drop_client_words(now);
      if (client_expected.exists(now)) begin
        client_out_t planned;
        planned = client_expected[now];
        if (!loopback_q) begin
          int latency;
          int limit;
          latency = now - planned.line_cycle;
          limit   = FRAME * planned.window + LATENCY_MARGIN;
          words_checked++;
          if (!m_client_tvalid) begin
            gap_ok = 1'b0;
            note($sformatf(
                 "m_client gap: slot %0d of block %0d due, tvalid low", planned.slot, planned.block
                 ));
          end
          if (latency > limit) begin
            latency_ok = 1'b0;
            note($sformatf(
                 "slot %0d of block %0d: latency %0d above %0d (W %0d)",
                 planned.slot,
                 planned.block,
                 latency,
                 limit,
                 planned.window
                 ));
          end
          if (latency_low == 0 || latency < latency_low) latency_low = latency;
          if (latency > latency_high) latency_high = latency;
        end
        client_expected.delete(now);
      end else if (!loopback_q && m_client_tvalid) begin
        word_ok = 1'b0;
        note("m_client word in a cycle that the slot map leaves empty");
      end
      loopback_q = ctl_client_loopback;

      if (flush) begin
        // Keep the words of row pairs that left the window by this cycle, because only a soft
        // reset clears the deframer and the client adapter.
        forget();
        if (!rx_srst) drop_client_words(now + BACK_END_LAT + 1);
      end else begin

        // Follow the generator writes and start the epochs
        if (running) begin
          if (int'(gen_upd_write.pair) != (now - set1_start) % FRAME) begin
            epoch_ok = 1'b0;
            note($sformatf(
                 "generator write of pair %0d, %0d expected",
                 gen_upd_write.pair,
                 (now - set1_start) % FRAME
                 ));
          end
          if (now == next_epoch) start_epoch();
        end else if (gen_upd_write.valid && gen_upd_write.pair == '0) begin
          running = 1'b1;
          set1_start = now;
          epoch = 1;
          window_last = 1;
          closed_upto = 0;
          next_epoch = now + EPOCH_LEAD_PAIRS;
        end

        // Check the running slot against the plan
        while (slots.size() > 0 && slots[0].start + DRAIN_PHASE < now) void'(slots.pop_front());
        if (slots.size() > 0 && slots[0].start <= now) begin
          check_slot(slots[0]);
        end else if (sched_upd_slot.active || issue_valid || accept_valid) begin
          slot_ok = 1'b0;
          note($sformatf(
               "slot %0d phase %0d runs where the schedule has none",
               sched_upd_slot.slot,
               sched_upd_slot.phase
               ));
        end

        // Start the next block when it is due and the last one is out
        if (due.size() > 0 && due[0].due <= now && now >= busy_until) begin
          start_block(due.pop_front());
        end

        // Close blocks after the last acceptance of slot 0
        if (now == close_cycle) begin
          for (int block = close_first; block <= close_last; block++) begin
            due.push_back('{due: now + 1, block: block, window: close_window});
          end
        end
      end
    end
    now++;
  end
  /* verilator lint_on BLKSEQ */

  a_epoch_writes :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_ok);

  a_slot_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) slot_ok);

  a_slot_issues :
  assert property (@(posedge clk) disable iff (!rst_n) issue_ok);

  a_slot_accepts :
  assert property (@(posedge clk) disable iff (!rst_n) accept_ok);

  a_slot_drained :
  assert property (@(posedge clk) disable iff (!rst_n) drain_ok);

  a_window_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) window_ok);

  a_client_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) word_ok);

  a_client_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gap_ok);

  a_client_latency :
  assert property (@(posedge clk) disable iff (!rst_n) latency_ok);

  final
    $display(
        "acf_rx_timing_chk: %0d slots, %0d issue cycles, %0d drains, %0d window cycles and %0d client words checked, latency %0d to %0d cycles",
        slots_started,
        issues_checked,
        drains_checked,
        pairs_checked,
        words_checked,
        latency_low,
        latency_high
    );

endmodule
