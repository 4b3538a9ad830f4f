// Window memory testbench

module tb_window_mem;

  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
  import acf_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int OPEN_BLOCKS = 3;
  localparam int FIRST_OUT_SLOT = 1;
  localparam int BYPASS_DROP_PAIR = 40;
  localparam int BYPASS_RESTORE_PAIR = 200;

  logic clk;
  logic rst_n;
  line_word_t align_window_pair;
  logic align_window_primer;
  logic ctl_window_fec_bypass;
  logic sched_core_flush_early;
  close_event_t sched_window_close;
  set_event_t sched_window_clear_early;
  fm_port_t [FM_BANKS-1:0][FM_NEW_MAX-1:0] upd_window_fm_port;
  scan_result_t upd_window_scan;
  fm_queue_state_t [FM_BANKS-1:0] window_upd_fm_state;
  rx_word_t window_deframer_word;
  rx_word_t window_deframer_next_word;
  logic [CORR_COUNT_W-1:0] window_ctl_corr_ones;
  logic [CORR_COUNT_W-1:0] window_ctl_corr_zeros;
  logic window_ctl_adjusting;
  logic core_ctl_uncorr_valid;
  logic [UNCORR_COUNT_W-1:0] core_ctl_uncorr_count;

  acf_window_mem dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .align_window_pair        (align_window_pair),
      .align_window_primer      (align_window_primer),
      .ctl_window_fec_bypass    (ctl_window_fec_bypass),
      .sched_core_flush_early   (sched_core_flush_early),
      .sched_window_close       (sched_window_close),
      .sched_window_clear_early (sched_window_clear_early),
      .upd_window_fm_port       (upd_window_fm_port),
      .upd_window_scan          (upd_window_scan),
      .window_upd_fm_state      (window_upd_fm_state),
      .upd_window_cs_port       ('0),
      .window_upd_cs_free       (),
      .window_upd_cs_rows       (),
      .window_upd_cs_set        (),
      .window_deframer_word     (window_deframer_word),
      .window_deframer_next_word(window_deframer_next_word),
      .window_ctl_corr_ones     (window_ctl_corr_ones),
      .window_ctl_corr_zeros    (window_ctl_corr_zeros),
      .window_ctl_adjusting     (window_ctl_adjusting),
      .core_ctl_uncorr_valid    (core_ctl_uncorr_valid),
      .core_ctl_uncorr_count    (core_ctl_uncorr_count)
  );

  acf_unit_report report;
  acf_unit_random rng;
  longint cycle;
  int request_percent;
  int tail_percent;
  int repeat_percent;
  int accepted_groups;
  int merged_groups;
  int deferred_groups;
  int blocks_closed;
  int focus_slot;
  logic [BLOCK_SLOTS-1:0] slot_open;
  logic [FM_BANKS-1:0][FM_ADDR_W-1:0] last_addr;
  bit bypass_test;
  longint frames_sent;
  logic [LINE_W-1:0] sent_data[longint];
  longint out_frame;
  int bypass_frames;
  int bypass_pairs;
  int bypass_errors;
  int bypass_drops;

  acf_unit_clock #(
      .BENCH("tb_window_mem"),
      .LIMIT(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Compare a bypassed row pair with the line data sent
  function automatic void check_bypassed(rx_word_t word);
    logic [LINE_W-1:0] expected;
    if (out_frame < 0) return;
    expected = sent_data[out_frame*WORDS_PER_FRAME+longint'(word.word)];
    bypass_pairs++;
    if (word.data != expected) begin
      bypass_errors++;
      if (bypass_errors <= 5)
        $display("tb_window_mem: cycle %0d, row pair %0d of frame %0d is not the raw line data",
                 cycle, word.word, out_frame);
    end
  endfunction

  // Find the frame of each output frame by its row pair 0, then check every row pair
  always @(posedge clk) begin
    if (rst_n && bypass_test && window_deframer_word.valid) begin
      if (window_deframer_word.word == '0) begin
        out_frame = -1;
        for (longint frame = 0; frame < frames_sent; frame++) begin
          if (sent_data[frame*WORDS_PER_FRAME] == window_deframer_word.data) out_frame = frame;
        end
        if (out_frame < 0) begin
          bypass_errors++;
          $display("tb_window_mem: cycle %0d, row pair 0 matches no frame sent", cycle);
        end else begin
          bypass_frames++;
        end
      end
      check_bypassed(window_deframer_word);
      if (window_deframer_next_word.valid) check_bypassed(window_deframer_next_word);
    end
  end

  // Drop FEC bypass in the middle of every output frame, far from the read of row pair 0
  always @(negedge clk) begin
    if (bypass_test && window_deframer_word.valid) begin
      if (int'(window_deframer_word.word) >= BYPASS_DROP_PAIR
          && int'(window_deframer_word.word) < BYPASS_RESTORE_PAIR) begin
        if (ctl_window_fec_bypass) bypass_drops++;
        ctl_window_fec_bypass <= 1'b0;
      end else begin
        ctl_window_fec_bypass <= 1'b1;
      end
    end
  end

  function automatic logic [FM_SEG_W-1:0] random_mask();
    logic [FM_SEG_W-1:0] mask;
    for (int w = 0; w < FM_SEG_W / 32; w++) mask[32*w+:32] = rng.next();
    return mask;
  endfunction

  function automatic logic [SET_SEL_W-1:0] slot_of(logic [FM_ADDR_W-1:0] addr);
    return SET_SEL_W'(int'(addr) / FM_WORDS_PER_BLOCK);
  endfunction

  // Pick a word of an open block, often one the bank has just used
  function automatic logic [FM_ADDR_W-1:0] pick_addr(int bank);
    int slot;
    if (focus_slot >= 0 && rng.percent(60)) begin
      return FM_ADDR_W'(focus_slot * FM_WORDS_PER_BLOCK + rng.below(2));
    end
    if (rng.percent(repeat_percent) && slot_open[slot_of(last_addr[bank])]) return last_addr[bank];
    do slot = rng.below(BLOCK_SLOTS); while (!slot_open[slot]);
    return FM_ADDR_W'(slot * FM_WORDS_PER_BLOCK + rng.below(FM_WORDS_PER_BLOCK));
  endfunction

  // Act as acceptance: rank groups per bank and apply the acceptance rule to the queue state
  task automatic drive_requests();
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      int staying;
      int free;
      int merges_below;
      staying = int'(window_upd_fm_state[bank].occ) - int'(window_upd_fm_state[bank].pop);
      free = FM_Q_DEPTH - staying;
      merges_below = 0;
      for (int rank = 0; rank < FM_NEW_MAX; rank++) begin
        fm_port_t request;
        bit merge;
        request = '0;
        if (slot_open != '0 && rng.percent(request_percent)) begin
          if (staying >= 1 && rng.percent(
                  tail_percent
              ) && slot_open[slot_of(
                  window_upd_fm_state[bank].tail_addr
              )]) begin
            request.addr = window_upd_fm_state[bank].tail_addr;
          end else begin
            request.addr = pick_addr(bank);
          end
          merge = staying >= 1 && request.addr == window_upd_fm_state[bank].tail_addr;
          if (merge || rank - merges_below < free) begin
            request.valid = 1'b1;
            request.merge = merge;
            request.mask = random_mask();
            last_addr[bank] = request.addr;
            accepted_groups++;
            if (merge) merged_groups++;
          end else begin
            deferred_groups++;
          end
          if (merge) merges_below = 1;
        end
        upd_window_fm_port[bank][rank] = request;
      end
    end
  endtask

  task automatic clear_requests();
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      for (int rank = 0; rank < FM_NEW_MAX; rank++) upd_window_fm_port[bank][rank] = '0;
    end
  endtask

  // Run a block schedule: open a block each frame, close it after OPEN_BLOCKS frames.
  // A held close releases two blocks at once, which makes the output catch up.
  task automatic run_blocks(int blocks, int flush_frame);
    int next_close;
    int held;
    next_close = FIRST_OUT_SLOT;
    held = 0;
    slot_open = '0;
    for (int frame = 0; frame < blocks + OPEN_BLOCKS + 2; frame++) begin
      frames_sent++;
      for (int k = 0; k < WORDS_PER_FRAME; k++) begin
        logic [LINE_W-1:0] line_data;
        line_data = rng.line_word();
        sent_data[(frames_sent-1)*WORDS_PER_FRAME+longint'(k)] = line_data;
        @(negedge clk);
        sched_window_close <= '0;
        sched_window_clear_early <= '0;
        sched_core_flush_early <= 1'b0;
        align_window_pair.valid <= 1'b1;
        align_window_pair.sof <= k == 0;
        align_window_pair.word <= WORD_IDX_W'(k);
        align_window_pair.data <= line_data;
        align_window_primer <= frame == 0;

        // Clear the slot of the block that opens in the next cycle, then open it. The flip map
        // registers the clear, so it is given a cycle ahead.
        if (k == WORDS_PER_FRAME - 1 && frame + 1 >= FIRST_OUT_SLOT && frame + 1 <= blocks) begin
          sched_window_clear_early.valid <= 1'b1;
          sched_window_clear_early.index <= SET_SEL_W'((frame + 1) % BLOCK_SLOTS);
        end
        if (k == 1 && frame >= FIRST_OUT_SLOT && frame <= blocks) begin
          slot_open[frame%BLOCK_SLOTS] = 1'b1;
        end

        // Aim at the first words of the closing block just before it closes, so the
        // output reads them while they are still queued or in flight
        focus_slot = (k >= WORDS_PER_FRAME / 2 - 12 && k < WORDS_PER_FRAME / 2
                      && frame >= FIRST_OUT_SLOT + OPEN_BLOCKS && next_close <= blocks)
            ? next_close % BLOCK_SLOTS : -1;

        // Close the oldest open block, or hold it for a catch-up
        if (k == WORDS_PER_FRAME / 2 && frame >= FIRST_OUT_SLOT + OPEN_BLOCKS
            && next_close <= blocks) begin
          if (held == 0 && next_close < blocks && rng.percent(30)) begin
            held = 1;
          end else begin
            int count;
            count = (held != 0 && next_close < blocks) ? 2 : 1;
            held  = 0;
            sched_window_close.valid <= 1'b1;
            sched_window_close.first <= SET_SEL_W'(next_close % BLOCK_SLOTS);
            sched_window_close.count <= RETIRE_CNT_W'(count);
            for (int i = 0; i < count; i++) begin
              slot_open[(next_close+i)%BLOCK_SLOTS] = 1'b0;
            end
            next_close += count;
            blocks_closed += count;
          end
        end

        // Flush once in the middle of a frame, which drops everything queued. The window
        // memory registers the flush, so it is announced a cycle ahead.
        if (frame == flush_frame && k == WORDS_PER_FRAME / 3 - 1) begin
          sched_core_flush_early <= 1'b1;
        end
        if (frame == flush_frame && k == WORDS_PER_FRAME / 3) begin
          slot_open = '0;
          clear_requests();
          report.note($sformatf("flush at cycle %0d", cycle));
          return;
        end
        drive_requests();
      end
    end
  endtask

  initial begin
    int seed;
    int blocks;
    string test;
    report = new("tb_window_mem");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "queues";
    if (!$value$plusargs("BLOCKS=%d", blocks)) blocks = 12;
    rng = new(seed);
    accepted_groups = 0;
    merged_groups = 0;
    deferred_groups = 0;
    blocks_closed = 0;
    focus_slot = -1;
    last_addr = '0;
    slot_open = '0;
    bypass_test = test == "bypass";
    frames_sent = 0;
    out_frame = -1;
    bypass_frames = 0;
    bypass_pairs = 0;
    bypass_errors = 0;
    bypass_drops = 0;
    rst_n = 1'b0;
    align_window_pair = '0;
    align_window_primer = 1'b0;
    ctl_window_fec_bypass = bypass_test;
    sched_core_flush_early = 1'b0;
    sched_window_close = '0;
    sched_window_clear_early = '0;
    upd_window_scan = '0;
    clear_requests();
    report.note($sformatf("test %s, seed %0d, %0d blocks", test, seed, blocks));

    case (test)
      "queues": begin
        request_percent = 30;
        tail_percent = 40;
        repeat_percent = 30;
      end
      "dense": begin
        request_percent = 70;
        tail_percent = 25;
        repeat_percent = 50;
      end
      "flush": begin
        request_percent = 50;
        tail_percent = 30;
        repeat_percent = 30;
      end
      "bypass": begin
        request_percent = 70;
        tail_percent = 25;
        repeat_percent = 50;
      end
      default: $fatal(1, "tb_window_mem: unknown test %s", test);
    endcase

    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    if (test == "flush") begin
      run_blocks(blocks, FIRST_OUT_SLOT + OPEN_BLOCKS + 2);
      report.note($sformatf("%0d blocks closed before the flush, starting again", blocks_closed));
      repeat (WORDS_PER_FRAME / 2) begin
        @(negedge clk);
        sched_core_flush_early <= 1'b0;
        align_window_pair <= '0;
      end
    end
    run_blocks(blocks, -1);
    @(negedge clk);
    clear_requests();
    align_window_pair <= '0;
    repeat (2 * WORDS_PER_FRAME) @(negedge clk);

    report.note($sformatf(
                "%0d groups accepted, %0d of them merged, %0d deferred",
                accepted_groups,
                merged_groups,
                deferred_groups
                ));
    report.check(blocks_closed >= blocks, $sformatf("only %0d blocks closed", blocks_closed));
    if (bypass_test) begin
      report.note($sformatf("%0d bypassed frames, %0d row pairs checked, bypass dropped %0d times",
                            bypass_frames, bypass_pairs, bypass_drops));
      report.check(bypass_errors == 0, $sformatf(
                   "%0d bypassed row pairs differ from the line data", bypass_errors));
      report.check(bypass_frames >= blocks && bypass_drops >= blocks, $sformatf(
                   "only %0d bypassed frames and %0d drops of bypass", bypass_frames, bypass_drops));
    end
    report.check(merged_groups > 0 && deferred_groups > 0, "no tail merge or no full queue");
    report.note($sformatf(
                "words read with flips %0d, with queued entries %0d, with repeated entries %0d, in flight %0d",
                dut.u_acf_window_mem_chk.cover_words,
                dut.u_acf_window_mem_chk.cover_queued,
                dut.u_acf_window_mem_chk.cover_repeated,
                dut.u_acf_window_mem_chk.cover_inflight
                ));
    report.check(
        dut.u_acf_window_mem_chk.cover_words > 0
                 && dut.u_acf_window_mem_chk.cover_queued > 0
                 && dut.u_acf_window_mem_chk.cover_repeated > 0
                 && dut.u_acf_window_mem_chk.cover_inflight > 0,
        "some forwarding case of the output merge never occurred");
    report.finish();
  end

endmodule
