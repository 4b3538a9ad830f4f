// Receive deframer testbench

module tb_rx_deframer;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_overhead_pkg::*;
  import acf_model_pkg::*;
  import acf_rx_model_pkg::*;
  import acf_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 120000;
  localparam int LOCK_GAP = 60;
  localparam int LOCK_LEAD = 20;
  localparam int FIRST_PAYLOAD_WORD = 3;
  localparam int CHAN_UNCHECKED = -1;
  localparam int GCC_OVER_COUNT = 300;
  localparam int LOMF_MID_WORD = 160;
  localparam int LOMF_ENTRY_RUN = 3;
  localparam int LOMF_UNKNOWN = -1;
  localparam int LOMF_RANDOM_FRAMES = 240;
  localparam int LOF_OUT_OF_FRAME = 5;
  localparam int LOF_FLUSH = 8;
  localparam int CATCH_UP_PAIRS[18] = '{
      0, 2, 18, 37, 56, 75, 94, 112, 131, 150, 169, 188, 207, 225, 244, 263, 282, 301
  };

  typedef struct {
    acf_tx_frame frame;
    bit deliver;
    bit relock;
    int expect_chan;
    int count_field;
    bit uncorr;
  } plan_t;

  typedef struct {
    int chan;
    int ctl_chan;
    bit chan_steady;
    int start_cycle;
    logic lomf_mid;
    logic lomf_end;
    bit lomf_end_open;
    int last_word;
  } output_frame_t;

  logic clk;
  logic rst_n;
  logic rx_srst;
  rx_word_t window_deframer_word;
  rx_word_t window_deframer_next_word;
  logic align_deframer_in_frame;
  logic ctl_deframer_fec_bypass;
  rx_info_t deframer_client_info;
  rx_info_t deframer_client_next_info;
  logic [CHAN_W-1:0] deframer_client_chan;
  logic m_gcc_tvalid;
  logic [GCC_BYTE_W-1:0] m_gcc_tdata;
  logic m_gcc_tready;
  logic deframer_ctl_frame_start;
  logic deframer_ctl_gcc_drop;
  logic deframer_ctl_lomf;
  logic deframer_ctl_rx_bdi;
  logic deframer_ctl_bei_valid;
  logic [OH_BEI_W-1:0] deframer_ctl_bei;
  logic deframer_ctl_mode_mismatch;
  logic [CHAN_W-1:0] deframer_ctl_chan;

  acf_rx_deframer dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_srst(rx_srst),
      .window_deframer_word(window_deframer_word),
      .window_deframer_next_word(window_deframer_next_word),
      .align_deframer_in_frame(align_deframer_in_frame),
      .ctl_deframer_fec_bypass(ctl_deframer_fec_bypass),
      .deframer_client_info(deframer_client_info),
      .deframer_client_next_info(deframer_client_next_info),
      .deframer_client_chan(deframer_client_chan),
      .m_gcc_tvalid(m_gcc_tvalid),
      .m_gcc_tdata(m_gcc_tdata),
      .m_gcc_tready(m_gcc_tready),
      .deframer_ctl_frame_start(deframer_ctl_frame_start),
      .deframer_ctl_gcc_drop(deframer_ctl_gcc_drop),
      .deframer_ctl_lomf(deframer_ctl_lomf),
      .deframer_ctl_rx_bdi(deframer_ctl_rx_bdi),
      .deframer_ctl_bei_valid(deframer_ctl_bei_valid),
      .deframer_ctl_bei(deframer_ctl_bei),
      .deframer_ctl_mode_mismatch(deframer_ctl_mode_mismatch),
      .deframer_ctl_chan(deframer_ctl_chan)
  );

  acf_unit_report report;
  acf_unit_random random;
  acf_bch bch;
  acf_tx_model tx;
  acf_deframer_model model;
  string test_name;
  int seed;
  int cycle;

  plan_t plan[$];
  output_frame_t outputs[$];
  logic [7:0] gcc_sent[$];
  logic [7:0] gcc_taken[$];
  int gcc_drops;
  int mode_mismatches;
  logic [OH_BEI_W-1:0] bei_seen[$];
  int rx_bdi_out_of_frame;
  int lomf_cycles;
  int ready_percent;
  bit stop_stream;
  bit lock_held;
  logic [OH_FC_W-1:0] far_counter;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Output monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (deframer_client_info.valid && deframer_client_info.sof)
        outputs.push_back('{chan: CHAN_UNCHECKED, ctl_chan: CHAN_UNCHECKED, chan_steady: 1'b1,
                          start_cycle: cycle, lomf_mid: 1'bx, lomf_end: 1'bx,
                          lomf_end_open: 1'b0, last_word: -1});
      if (deframer_client_info.valid && outputs.size() > 0) begin
        int word;
        word = int'(deframer_client_info.word);
        if (word == FIRST_PAYLOAD_WORD) outputs[$].chan = int'(deframer_client_chan);
        else if (word > FIRST_PAYLOAD_WORD && int'(deframer_client_chan) != outputs[$].chan)
          outputs[$].chan_steady = 1'b0;
        if (word == WORDS_PER_FRAME - 1) outputs[$].ctl_chan = int'(deframer_ctl_chan);
        if (word == LOMF_MID_WORD) outputs[$].lomf_mid = deframer_ctl_lomf;
        // Skip the end sample once the lock has dropped, because the rule leaves LOMF open there
        if (word == WORDS_PER_FRAME - 1) begin
          outputs[$].lomf_end = deframer_ctl_lomf;
          outputs[$].lomf_end_open = !align_deframer_in_frame;
        end
        outputs[$].last_word = word;
      end
      // Word 3 arrives beside word 2 in a catch-up frame
      if (deframer_client_next_info.valid && outputs.size() > 0) begin
        int word;
        word = int'(deframer_client_next_info.word);
        if (word == FIRST_PAYLOAD_WORD) outputs[$].chan = int'(deframer_client_chan);
        else if (word > FIRST_PAYLOAD_WORD && int'(deframer_client_chan) != outputs[$].chan)
          outputs[$].chan_steady = 1'b0;
        outputs[$].last_word = word;
      end
      if (deframer_ctl_bei_valid) bei_seen.push_back(deframer_ctl_bei);
      if (deframer_ctl_rx_bdi && !align_deframer_in_frame) rx_bdi_out_of_frame++;
      if (deframer_ctl_lomf) lomf_cycles++;
      if (m_gcc_tvalid && m_gcc_tready) gcc_taken.push_back(m_gcc_tdata);
      if (deframer_ctl_gcc_drop) gcc_drops++;
      if (deframer_ctl_mode_mismatch) mode_mismatches++;
    end
  end

  // Random m_gcc_tready
  initial begin
    m_gcc_tready = 1'b0;
    forever begin
      @(negedge clk);
      m_gcc_tready = ready_percent >= 100 || (ready_percent > 0 && random.percent(ready_percent));
    end
  end

  function automatic mode_id_t make_mode(int cur, bit ann_valid = 1'b0, int ann_chan = 0,
                                         logic [7:0] ann_fc = 8'h0);
    mode_id_t mode;
    mode = '0;
    mode.cur_chan = 2'(cur);
    mode.ann_valid = ann_valid;
    mode.ann_chan = ann_valid ? 2'(ann_chan) : 2'd0;
    mode.ann_fc = ann_valid ? ann_fc : 8'd0;
    return mode;
  endfunction

  // Queue the next far-end frame
  function automatic void add_frame(mode_id_t mode, int expect_chan, bit deliver = 1'b1,
                                    bit relock = 1'b0, int gcc_count = 0);
    plan_t entry;
    entry.frame = new();
    entry.frame.counter = far_counter;
    entry.frame.mode = mode;
    entry.frame.gcc_count = gcc_count > int'(GCC_BYTES_PER_FRAME) ? GCC_BYTES_PER_FRAME : gcc_count;
    for (int n = 0; n < entry.frame.gcc_count; n++) entry.frame.gcc[n] = 8'(random.next());
    for (int j = 0; j < SLOTS_PER_FRAME; j += 37) entry.frame.slots[j] = random.line_word();
    entry.deliver = deliver;
    entry.relock = relock;
    entry.expect_chan = expect_chan;
    entry.count_field = gcc_count;
    entry.uncorr = 1'b0;
    plan.push_back(entry);
    far_counter++;
  endfunction

  // Announcement in three frames, then three frames in the new channelization
  function automatic void add_change(int from_chan, int to_chan, int error_frame = -1,
                                     int error_bit = 0, int switch_delay = 0);
    logic [7:0] switch_fc;
    switch_fc = 8'(far_counter + 3);
    for (int n = 0; n < 3; n++) begin
      mode_id_t mode;
      mode = make_mode(from_chan, 1'b1, to_chan, switch_fc);
      if (n == error_frame) mode ^= 16'(1) << error_bit;
      add_frame(mode, from_chan);
    end
    for (int n = 0; n < 3; n++)
    add_frame(make_mode(to_chan), n < switch_delay ? from_chan : to_chan);
  endfunction

  // Row pairs of a frame with zero parity
  function automatic void build_words(plan_t entry, output frame_words_t words);
    frame_info_t info;
    tx.frame_info(entry.frame, info);
    if (entry.count_field != entry.frame.gcc_count)
      acf_tx_model::put_bits(info, OH_GCC_CNT_LSB, CLIENT_W'(entry.count_field), OH_GCC_CNT_W);
    foreach (info[k]) begin
      info[k] ^= tx.scramble_mask[k];
      words[k] = {
        ROW_PAR_W'(0), info[k][INFO_W-1:ROW_INFO_W], ROW_PAR_W'(0), info[k][ROW_INFO_W-1:0]
      };
    end
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      window_deframer_word = '0;
    end
  endtask

  // Deliver the plan as corrected row pairs, one per cycle
  task automatic play();
    foreach (plan[i]) begin
      frame_words_t words;
      if (stop_stream) return;
      if (plan[i].relock || (i == 0 && !lock_held)) begin
        align_deframer_in_frame = 1'b0;
        idle(LOCK_GAP);
        align_deframer_in_frame = 1'b1;
        idle(LOCK_LEAD);
      end
      if (!plan[i].deliver) continue;
      build_words(plan[i], words);
      for (int n = 0; n < plan[i].frame.gcc_count; n++) gcc_sent.push_back(plan[i].frame.gcc[n]);
      for (int k = 0; k < int'(WORDS_PER_FRAME); k++) begin
        @(negedge clk);
        if (stop_stream) begin
          window_deframer_word = '0;
          return;
        end
        window_deframer_word.valid = 1'b1;
        window_deframer_word.sof = k == 0;
        window_deframer_word.word = WORD_IDX_W'(k);
        window_deframer_word.uncorr = plan[i].uncorr;
        window_deframer_word.data = words[k];
      end
    end
    idle(8);
  endtask

  // Compare the channelization of every output frame with the plan
  task automatic check_chans(string what);
    int expected[$];
    int model_differs;
    model_differs = 0;
    foreach (plan[i]) begin
      int chan;
      if (plan[i].relock || i == 0) model.restart();
      if (!plan[i].deliver) continue;
      expected.push_back(plan[i].expect_chan);
      chan = model.decide_chan(plan[i].frame.mode, plan[i].frame.counter[7:0]);
      if (chan != plan[i].expect_chan) model_differs++;
    end
    report.check(outputs.size() == expected.size(), $sformatf(
                 "%s: %0d frames output, %0d delivered", what, outputs.size(), expected.size()));
    foreach (outputs[f]) begin
      if (f >= expected.size()) break;
      report.check(outputs[f].chan == expected[f], $sformatf(
                   "%s: output frame %0d (cycle %0d) in channelization %0d, expected %0d",
                   what,
                   f,
                   outputs[f].start_cycle,
                   outputs[f].chan,
                   expected[f]
                   ));
      report.check(outputs[f].chan_steady, $sformatf(
                   "%s: output frame %0d changed deframer_client_chan after word %0d",
                   what,
                   f,
                   FIRST_PAYLOAD_WORD
                   ));
      report.check(outputs[f].ctl_chan == expected[f], $sformatf(
                   "%s: output frame %0d deframer_ctl_chan %0d at word 319, expected %0d",
                   what,
                   f,
                   outputs[f].ctl_chan,
                   expected[f]
                   ));
    end
    report.note(
        $sformatf(
        "%s: %0d frames checked, receive model differs on %0d", what, expected.size(), model_differs
        ));
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    rx_srst = 1'b0;
    align_deframer_in_frame = 1'b0;
    ctl_deframer_fec_bypass = 1'b0;
    window_deframer_word = '0;
    window_deframer_next_word = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic run_plan(string what);
    outputs.delete();
    play();
    check_chans(what);
    plan.delete();
  endtask

  // SR-1: lock onto a running 4x100G link and recover lost announcements
  task automatic test_chan_relock();
    far_counter = 32'(1000 + random.below(1000));

    // The far end runs 4x100G before the lock
    report.note("lock onto a 4x100G stream");
    repeat (5) add_frame(make_mode(CHAN_4X100), CHAN_4X100);
    run_plan("4x100G at lock");

    // Announcement and switch frames lost while out of frame
    report.note("change to 2x200G while out of frame");
    add_frame(make_mode(CHAN_4X100), CHAN_4X100);
    for (int n = 0; n < 3; n++)
      add_frame(make_mode(CHAN_4X100, 1'b1, CHAN_2X200, 8'(far_counter + 3 - n)), 0, 1'b0);
    add_frame(make_mode(CHAN_2X200), CHAN_2X200, 1'b1, 1'b1);
    repeat (3) add_frame(make_mode(CHAN_2X200), CHAN_2X200);
    run_plan("announcement lost out of frame");

    // Announcement fields lost in errors, so rule 3 adopts at the third frame
    report.note("change to 1x400G with the announcement fields lost");
    repeat (3) add_frame(make_mode(CHAN_2X200), CHAN_2X200);
    add_change(CHAN_2X200, CHAN_1X400, -1, 0, 2);
    for (int i = plan.size() - 6; i < plan.size() - 3; i++)
      plan[i].frame.mode = make_mode(CHAN_2X200);
    add_frame(make_mode(CHAN_1X400), CHAN_1X400);
    run_plan("announcement lost in errors");

    // Lock on the second announcement frame, which still pairs with the third
    report.note("lock in the middle of an announcement");
    add_frame(make_mode(CHAN_1X400), CHAN_1X400);
    add_change(CHAN_1X400, CHAN_4X100);
    plan[$-5].deliver = 1'b0;
    plan[$-4].relock  = 1'b1;
    run_plan("lock on announcement frame 2");

    // Lock on the last announcement frame, which has no partner
    report.note("lock on the last announcement frame");
    add_frame(make_mode(CHAN_4X100), CHAN_4X100);
    add_change(CHAN_4X100, CHAN_2X200, -1, 0, 2);
    plan[$-5].deliver = 1'b0;
    plan[$-4].deliver = 1'b0;
    plan[$-3].relock  = 1'b1;
    add_frame(make_mode(CHAN_2X200), CHAN_2X200);
    run_plan("lock on announcement frame 3");

    // A reserved CUR_CHAN at lock keeps the channelization in use
    report.note("lock on a frame with CUR_CHAN 3");
    add_frame(make_mode(CHAN_RSVD), CHAN_2X200);
    add_frame(make_mode(CHAN_4X100), CHAN_2X200);
    add_frame(make_mode(CHAN_4X100), CHAN_2X200);
    add_frame(make_mode(CHAN_4X100), CHAN_4X100);
    add_frame(make_mode(CHAN_4X100), CHAN_4X100);
    run_plan("reserved CUR_CHAN at lock");
  endtask

  // Take the first frame after a reset as the reference, even with the lock held through it
  task automatic test_reset_in_frame();
    far_counter = 32'(2000 + random.below(1000));
    rst_n = 1'b0;
    align_deframer_in_frame = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    report.note("4x100G stream with the lock held through reset");
    lock_held = 1'b1;
    repeat (5) add_frame(make_mode(CHAN_4X100), CHAN_4X100);
    run_plan("lock held through reset");
    lock_held = 1'b0;
  endtask

  // DR-6: single mode ID errors never change the channelization
  task automatic test_mode_errors();
    int errored;
    int bypass_flips;
    far_counter  = 32'(random.next());
    bypass_flips = 0;
    add_frame(make_mode(CHAN_2X200), CHAN_2X200);
    add_frame(make_mode(CHAN_2X200), CHAN_2X200);

    // Every bit once, then random bits, never in two frames in a row
    errored = 0;
    for (int n = 0; n < 16 + 48; n++) begin
      mode_id_t mode;
      int bit_index;
      bit_index = n < 16 ? n : random.below(OH_MODE_W);
      mode = make_mode(CHAN_2X200) ^ (16'(1) << bit_index);
      if (bit_index == 2) bypass_flips++;
      add_frame(mode, CHAN_2X200);
      plan[$].uncorr = random.percent(50);
      errored++;
      repeat (1 + random.below(2)) add_frame(make_mode(CHAN_2X200), CHAN_2X200);
    end
    report.note($sformatf("%0d frames with one mode ID error", errored));

    // Announced changes with one error in an announcement frame
    add_change(CHAN_2X200, CHAN_4X100, 0, 4);
    add_change(CHAN_4X100, CHAN_1X400, 1, 9, 2);
    add_change(CHAN_1X400, CHAN_2X200, 2, 3);
    add_change(CHAN_2X200, CHAN_1X400, 0, 3);
    add_change(CHAN_1X400, CHAN_4X100);
    run_plan("mode ID errors");
    report.check(mode_mismatches == bypass_flips, $sformatf(
                 "%0d mode mismatch pulses, %0d frames with FEC_BYPASS flipped",
                 mode_mismatches,
                 bypass_flips
                 ));
  endtask

  // DR-8: a byte offered on m_gcc survives a receive soft reset
  task automatic test_gcc_srst();
    logic [7:0] held;
    int taken_before;
    int release_cycle;
    bit dropped_valid;
    bit changed;
    ready_percent = 0;
    far_counter   = 32'(random.next());
    for (int f = 0; f < 4; f++) add_frame(make_mode(CHAN_1X400), CHAN_1X400, 1'b1, 1'b0, 40);
    fork
      play();
    join_none
    wait (m_gcc_tvalid === 1'b1);
    wait (outputs.size() == 2);
    repeat (100) @(negedge clk);
    held = m_gcc_tdata;
    report.note($sformatf("RX_SRST at cycle %0d with byte 0x%02h offered", cycle, held));
    stop_stream = 1'b1;
    rx_srst = 1'b1;
    align_deframer_in_frame = 1'b0;
    dropped_valid = 1'b0;
    changed = 1'b0;
    repeat (40) begin
      @(negedge clk);
      if (m_gcc_tvalid !== 1'b1) dropped_valid = 1'b1;
      if (m_gcc_tdata !== held) changed = 1'b1;
    end
    rx_srst = 1'b0;
    release_cycle = cycle;
    repeat (20) begin
      @(negedge clk);
      if (m_gcc_tvalid !== 1'b1) dropped_valid = 1'b1;
      if (m_gcc_tdata !== held) changed = 1'b1;
    end
    report.check(!dropped_valid,
                 "m_gcc_tvalid fell during or after RX_SRST before the byte was taken");
    report.check(!changed, "m_gcc_tdata changed during or after RX_SRST before the byte was taken");
    report.check(held == gcc_sent[0], $sformatf(
                 "offered byte 0x%02h, first GCC byte 0x%02h", held, gcc_sent[0]));

    // Take the held byte, then nothing is left
    taken_before  = gcc_taken.size();
    ready_percent = 100;
    repeat (60) @(negedge clk);
    report.check(gcc_taken.size() == taken_before + 1, $sformatf(
                 "%0d bytes taken after RX_SRST released at cycle %0d, expected 1",
                 gcc_taken.size() - taken_before,
                 release_cycle
                 ));
    if (gcc_taken.size() > taken_before)
      report.check(gcc_taken[taken_before] == held, $sformatf(
                   "byte taken 0x%02h, held 0x%02h", gcc_taken[taken_before], held));

    // Traffic after the reset arrives complete
    plan.delete();
    gcc_sent.delete();
    gcc_taken.delete();
    stop_stream = 1'b0;
    for (int f = 0; f < 3; f++) add_frame(make_mode(CHAN_1X400), CHAN_1X400, 1'b1, 1'b0, 17 + f);
    play();
    repeat (40) @(negedge clk);
    report.check(gcc_taken == gcc_sent, $sformatf(
                 "after RX_SRST %0d bytes taken, %0d sent", gcc_taken.size(), gcc_sent.size()));

    // Fill the FIFO, drain it at full rate and start RX_SRST on a load edge.
    // The byte loaded on that edge must not be offered in the reset.
    ready_percent = 0;
    plan.delete();
    for (int f = 0; f < 2; f++) add_frame(make_mode(CHAN_1X400), CHAN_1X400, 1'b1, 1'b0, 40);
    play();
    repeat (40) @(negedge clk);
    ready_percent = 100;
    repeat (5) @(negedge clk);
    report.check(m_gcc_tvalid === 1'b1, "no GCC byte offered while the FIFO drains");
    @(posedge clk);
    rx_srst <= 1'b1;
    dropped_valid = 1'b0;
    repeat (20) begin
      @(negedge clk);
      if (m_gcc_tvalid !== 1'b0) dropped_valid = 1'b1;
    end
    report.note($sformatf("RX_SRST from a load edge at cycle %0d", cycle - 20));
    report.check(!dropped_valid, "a GCC byte was offered in RX_SRST after the sink took the last one");
    rx_srst = 1'b0;
    taken_before = gcc_taken.size();
    repeat (40) @(negedge clk);
    report.check(gcc_taken.size() == taken_before, $sformatf(
                 "%0d bytes taken after an RX_SRST that flushed the FIFO",
                 gcc_taken.size() - taken_before));
  endtask

  // Taken bytes in sent order, and every byte taken or counted as dropped
  task automatic check_gcc_stream(string what, bit expect_drops);
    int position;
    int matched;
    position = 0;
    matched  = 0;
    foreach (gcc_taken[i]) begin
      while (position < gcc_sent.size() && gcc_sent[position] != gcc_taken[i]) position++;
      if (position < gcc_sent.size()) begin
        matched++;
        position++;
      end
    end
    report.check(matched == gcc_taken.size(), $sformatf(
                 "%s: %0d of %0d bytes taken are not in the sent order",
                 what,
                 gcc_taken.size() - matched,
                 gcc_taken.size()
                 ));
    report.check(
        gcc_taken.size() + gcc_drops == gcc_sent.size(), $sformatf(
        "%s: %0d taken + %0d dropped, %0d sent", what, gcc_taken.size(), gcc_drops, gcc_sent.size()
        ));
    if (expect_drops) report.check(gcc_drops > 0, $sformatf("%s: no drop under overload", what));
    else
      report.check(gcc_drops == 0 && gcc_taken == gcc_sent, $sformatf(
                   "%s: %0d drops, stream differs", what, gcc_drops));
    report.note($sformatf(
                "%s: %0d bytes sent, %0d taken, %0d dropped",
                what,
                gcc_sent.size(),
                gcc_taken.size(),
                gcc_drops
                ));
  endtask

  task automatic test_gcc_drop();
    far_counter   = 32'(random.next());

    // Full, over-full and empty frames with the sink always ready
    ready_percent = 100;
    add_frame(make_mode(CHAN_1X400), CHAN_1X400, 1'b1, 1'b0, GCC_BYTES_PER_FRAME);
    add_frame(make_mode(CHAN_1X400), CHAN_1X400, 1'b1, 1'b0, GCC_OVER_COUNT);
    add_frame(make_mode(CHAN_1X400), CHAN_1X400, 1'b1, 1'b0, 0);
    for (int f = 0; f < 5; f++)
      add_frame(make_mode(CHAN_1X400), CHAN_1X400, 1'b1, 1'b0, random.below(GCC_BYTES_PER_FRAME + 1
                ));
    play();
    repeat (20) @(negedge clk);
    check_gcc_stream("sink ready", 1'b0);

    // Random backpressure, then drain
    plan.delete();
    gcc_sent.delete();
    gcc_taken.delete();
    gcc_drops = 0;
    ready_percent = 20 + random.below(30);
    report.note($sformatf("m_gcc_tready high in %0d%% of cycles", ready_percent));
    for (int f = 0; f < 16; f++)
      add_frame(make_mode(CHAN_1X400), CHAN_1X400, 1'b1, 1'b0,
                f % 4 == 3 ? GCC_OVER_COUNT : 128 + random.below(GCC_BYTES_PER_FRAME - 127));
    play();
    ready_percent = 100;
    repeat (2 * GCC_RX_FIFO_DEPTH) @(negedge clk);
    check_gcc_stream("backpressure", 1'b1);
  endtask

  // Queue a 1x400G frame with a given counter
  function automatic void add_counter_frame(logic [OH_FC_W-1:0] counter, bit relock = 1'b0,
                                            bit deliver = 1'b1);
    far_counter = counter;
    add_frame(make_mode(CHAN_1X400), CHAN_1X400, deliver, relock);
  endfunction

  // Draw a counter that is not the previous one plus one
  function automatic logic [OH_FC_W-1:0] wrong_counter(logic [OH_FC_W-1:0] previous);
    logic [OH_FC_W-1:0] value;
    case (random.below(6))
      0: value = previous;
      1: value = previous + 2;
      2: value = (previous + 1) ^ (OH_FC_W'(1) << random.below(OH_FC_W));
      3: value = previous - OH_FC_W'(random.range(1, 1000));
      4: value = previous + 1 + OH_FC_W'(random.range(1, 1 << 20));
      default: value = random.next();
    endcase
    if (value == previous + 1) value = previous + 3;
    return value;
  endfunction

  // Expected loss of multiframe after each delivered frame, from the frame
  // counter rule of the interface specification. A relock while a mismatch
  // run or LOMF is pending leaves the state unknown until it is decided
  // again, because the rule does not say whether a lock ends the run.
  function automatic void expect_lomf(output int expected[$]);
    int run;
    int state;
    bit have_reference;
    logic [OH_FC_W-1:0] reference;
    run = 0;
    state = 0;
    have_reference = 1'b0;
    reference = '0;
    foreach (plan[i]) begin
      if (plan[i].relock || i == 0) begin
        have_reference = 1'b0;
        if (run != 0 || state != 0) begin
          run   = 0;
          state = LOMF_UNKNOWN;
        end
      end
      if (!plan[i].deliver) continue;
      if (have_reference) begin
        if (plan[i].frame.counter == reference + 1) begin
          run   = 0;
          state = 0;
        end else begin
          run++;
          if (run >= LOMF_ENTRY_RUN) state = 1;
        end
      end
      have_reference = 1'b1;
      reference = plan[i].frame.counter;
      expected.push_back(state);
    end
  endfunction

  // Compare LOMF in the middle and at the end of every output frame
  task automatic check_lomf(string what);
    int expected[$];
    int entries;
    int exits;
    int unknown;
    expect_lomf(expected);
    report.check(outputs.size() == expected.size(), $sformatf(
                 "%s: %0d frames output, %0d delivered", what, outputs.size(), expected.size()));
    entries = 0;
    exits   = 0;
    unknown = 0;
    foreach (outputs[f]) begin
      if (f >= expected.size()) break;
      if (f > 0 && expected[f] == 1 && expected[f-1] == 0) entries++;
      if (f > 0 && expected[f] == 0 && expected[f-1] == 1) exits++;
      if (expected[f] == LOMF_UNKNOWN) begin
        unknown++;
        continue;
      end
      report.check(outputs[f].lomf_mid === 1'(expected[f]) &&
                   (outputs[f].lomf_end_open || outputs[f].lomf_end === 1'(expected[f])),
                   $sformatf(
                   "%s: output frame %0d (cycle %0d, counter 0x%08h) LOMF %b at word %0d, %b at word %0d, expected %0d",
                   what,
                   f,
                   outputs[f].start_cycle,
                   delivered_counter(f),
                   outputs[f].lomf_mid,
                   LOMF_MID_WORD,
                   outputs[f].lomf_end,
                   WORDS_PER_FRAME - 1,
                   expected[f]
                   ));
    end
    report.note($sformatf("%s: %0d frames, %0d LOMF entries, %0d exits, %0d left unchecked",
                          what, expected.size(), entries, exits, unknown));
  endtask

  function automatic logic [OH_FC_W-1:0] delivered_counter(int index);
    int count;
    count = 0;
    foreach (plan[i]) begin
      if (!plan[i].deliver) continue;
      if (count == index) return plan[i].frame.counter;
      count++;
    end
    return '0;
  endfunction

  task automatic run_lomf_plan(string what);
    outputs.delete();
    play();
    check_lomf(what);
    plan.delete();
  endtask

  // Entry at exactly the third mismatch in a row, exit at the first match
  task automatic test_lomf_directed();
    logic [OH_FC_W-1:0] base;
    base = random.next();

    report.note("counting frames, then runs of one and two mismatches");
    for (int n = 0; n < 3; n++) add_counter_frame(base + n);
    add_counter_frame(base + 7);
    add_counter_frame(base + 8);
    add_counter_frame(base + 8);
    add_counter_frame(base + 20);
    add_counter_frame(base + 21);
    add_counter_frame(base + 22);

    report.note("three mismatches enter LOMF, more keep it, one match leaves");
    add_counter_frame(base + 22);
    add_counter_frame(base + 24);
    add_counter_frame(base + 23);
    add_counter_frame(base + 100);
    add_counter_frame(base + 50);
    add_counter_frame(base + 51);
    add_counter_frame(base + 52);

    report.note("a match between two pairs of mismatches restarts the run");
    add_counter_frame(base + 60);
    add_counter_frame(base + 70);
    add_counter_frame(base + 71);
    add_counter_frame(base + 80);
    add_counter_frame(base + 90);
    add_counter_frame(base + 91);

    report.note("high counter bits and the wrap");
    add_counter_frame((base + 92) ^ 32'h8000_0000);
    add_counter_frame((base + 93) ^ 32'h8000_0000 ^ 32'h0000_0100);
    add_counter_frame((base + 94) ^ 32'h0001_0000);
    add_counter_frame(32'hFFFF_FFFE);
    add_counter_frame(32'hFFFF_FFFF);
    add_counter_frame(32'h0000_0000);
    add_counter_frame(32'h0000_0001);

    report.note("frames lost without a lock change are mismatches");
    add_counter_frame(32'h0000_0002, 1'b0, 1'b0);
    add_counter_frame(32'h0000_0003);
    add_counter_frame(32'h0000_0004, 1'b0, 1'b0);
    add_counter_frame(32'h0000_0005);
    add_counter_frame(32'h0000_0006, 1'b0, 1'b0);
    add_counter_frame(32'h0000_0007);
    add_counter_frame(32'h0000_0008);
    run_lomf_plan("LOMF entry and exit");

    // The first frame after a lock only sets the reference, so a counter
    // jump there followed by two mismatches leaves LOMF clear
    report.note("relock with a counter jump, then two mismatches");
    base = random.next();
    for (int n = 0; n < 3; n++) add_counter_frame(base + n);
    add_counter_frame(base + 5000, 1'b1);
    add_counter_frame(base + 6000);
    add_counter_frame(base + 7000);
    add_counter_frame(base + 7001);
    add_counter_frame(base + 9000, 1'b1);
    add_counter_frame(base + 9000);
    add_counter_frame(base + 9000);
    add_counter_frame(base + 9000);
    add_counter_frame(base + 9001);
    run_lomf_plan("reference at lock");

    // A relock in LOMF is left open by the rule, so only the frames after
    // the next decision are checked
    report.note("relock while in LOMF");
    base = random.next();
    add_counter_frame(base);
    for (int n = 1; n < 4; n++) add_counter_frame(base + 10 * n);
    add_counter_frame(base + 400, 1'b1);
    add_counter_frame(base + 401);
    add_counter_frame(base + 402);
    add_counter_frame(base + 500);
    add_counter_frame(base + 600);
    add_counter_frame(base + 700);
    add_counter_frame(base + 701);
    run_lomf_plan("relock in LOMF");
  endtask

  // Random runs of matches and mismatches with relocks and the wrap
  task automatic test_lomf_random();
    logic [OH_FC_W-1:0] counter;
    int frames;
    int batch;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = LOMF_RANDOM_FRAMES;
    batch = 0;
    while (frames > 0) begin
      int batch_frames;
      batch_frames = frames > 60 ? 60 : frames;
      frames -= batch_frames;
      counter = random.percent(25) ? 32'hFFFF_FFFF - OH_FC_W'(random.below(40)) : random.next();
      add_counter_frame(counter);
      while (plan.size() < batch_frames) begin
        int length;
        bit relock;
        length = random.range(1, 5);
        relock = random.percent(8);
        counter = random.percent(50) ? wrong_counter(counter) : counter + 1;
        add_counter_frame(counter, relock);
        for (int n = 1; n < length; n++) begin
          counter = random.percent(30) ? counter + 1 : wrong_counter(counter);
          add_counter_frame(counter, 1'b0, !random.percent(4));
        end
        length = random.range(1, 4);
        for (int n = 0; n < length; n++) add_counter_frame(++counter);
      end
      batch++;
      run_lomf_plan($sformatf("random batch %0d", batch));
    end
  endtask

  // Drive a frame in catch-up, two row pairs in each cycle of the pair list.
  // Stop after the given number of cycles (all with -1), and drop the lock at
  // cycle loss_cycle of the frame.
  task automatic send_catch_up(plan_t entry, int cycles, int loss_cycle);
    frame_words_t words;
    int k;
    int n;
    build_words(entry, words);
    k = 0;
    n = 0;
    while (k < int'(WORDS_PER_FRAME) && (cycles < 0 || n < cycles)) begin
      bit pair;
      pair = 1'b0;
      foreach (CATCH_UP_PAIRS[i]) if (CATCH_UP_PAIRS[i] == k) pair = 1'b1;
      @(negedge clk);
      if (n == loss_cycle) align_deframer_in_frame = 1'b0;
      window_deframer_word.valid = 1'b1;
      window_deframer_word.sof = k == 0;
      window_deframer_word.word = WORD_IDX_W'(k);
      window_deframer_word.uncorr = entry.uncorr;
      window_deframer_word.data = words[k];
      window_deframer_next_word = '0;
      if (pair) begin
        window_deframer_next_word.valid = 1'b1;
        window_deframer_next_word.word = WORD_IDX_W'(k + 1);
        window_deframer_next_word.uncorr = entry.uncorr;
        window_deframer_next_word.data = words[k+1];
        k += 2;
      end else begin
        k++;
      end
      n++;
    end
    @(negedge clk);
    window_deframer_word = '0;
    window_deframer_next_word = '0;
  endtask

  // Loss of frame declared at line frame m during a catch-up, with row pair 0
  // of the last frame leaving the decoder in L(m) + offset. The lock drops in
  // L(m) + 5 and the flush follows the row pair of L(m) + 8, so that frame is
  // still one of the old lock. Its mode ID carries an errored CUR_CHAN.
  task automatic test_lof_catch_up();
    for (int offset = 3; offset <= 5; offset++) begin
      int cycles;
      int loss_cycle;
      int steady_chan;
      int error_chan;
      int expected[$];
      logic [OH_BEI_W-1:0] bei_expected[$];
      int pair_count;
      int chan_after;
      cycles = LOF_FLUSH - offset + 1;
      loss_cycle = LOF_OUT_OF_FRAME - offset;
      steady_chan = offset == 4 ? CHAN_2X200 : CHAN_4X100;
      error_chan = random.percent(50) ? CHAN_1X400 : (steady_chan == CHAN_2X200 ? CHAN_4X100 : CHAN_2X200);
      far_counter = 32'(random.next());
      report.note($sformatf(
                  "LOF with row pair 0 in L(m) + %0d, %0d cycles of the frame, CUR_CHAN %0d in a %0d stream",
                  offset,
                  cycles,
                  error_chan,
                  steady_chan
                  ));

      // Three frames of the stream, then the errored frame cut short
      repeat (3) add_frame(make_mode(steady_chan), steady_chan);
      add_frame(make_mode(error_chan), steady_chan);
      plan[$].frame.bdi = 1'b1;
      // Lock again on another channelization
      add_frame(make_mode(CHAN_1X400), CHAN_1X400, 1'b1, 1'b1);
      add_frame(make_mode(CHAN_1X400), CHAN_1X400);
      foreach (plan[i]) begin
        plan[i].frame.bei = OH_BEI_W'(random.range(1, 65535));
        bei_expected.push_back(plan[i].frame.bei);
      end

      outputs.delete();
      bei_seen.delete();
      rx_bdi_out_of_frame = 0;
      lomf_cycles = 0;
      align_deframer_in_frame = 1'b0;
      idle(LOCK_GAP);
      align_deframer_in_frame = 1'b1;
      idle(LOCK_LEAD);
      for (int i = 0; i < 3; i++) send_catch_up(plan[i], -1, -1);
      send_catch_up(plan[3], cycles, loss_cycle);
      idle(8);
      chan_after = int'(deframer_ctl_chan);
      idle(LOCK_GAP);
      align_deframer_in_frame = 1'b1;
      idle(LOCK_LEAD);
      for (int i = 4; i < plan.size(); i++) send_catch_up(plan[i], -1, -1);
      idle(8);

      // Expected channelization by the rules, and the model beside it
      foreach (plan[i]) begin
        int chan;
        if (plan[i].relock || i == 0) model.restart();
        chan = model.decide_chan(plan[i].frame.mode, plan[i].frame.counter[7:0]);
        expected.push_back(plan[i].expect_chan);
        report.check(chan == plan[i].expect_chan, $sformatf(
                     "offset %0d: receive model gives channelization %0d for frame %0d, rules %0d",
                     offset,
                     chan,
                     i,
                     plan[i].expect_chan
                     ));
      end

      // Row pairs of the cut frame
      pair_count = 0;
      for (int n = 0; n < cycles; n++) begin
        bit pair;
        pair = 1'b0;
        foreach (CATCH_UP_PAIRS[i]) if (CATCH_UP_PAIRS[i] == pair_count) pair = 1'b1;
        pair_count += pair ? 2 : 1;
      end

      report.check(outputs.size() == expected.size(), $sformatf(
                   "offset %0d: %0d frames output, %0d delivered",
                   offset,
                   outputs.size(),
                   expected.size()
                   ));
      foreach (outputs[f]) begin
        string change;
        if (f >= expected.size()) break;
        change = outputs[f].chan_steady ? "" : ", changed later in the frame";
        report.check(outputs[f].chan == expected[f] && outputs[f].chan_steady, $sformatf(
                     "offset %0d: output frame %0d (cycle %0d) in channelization %0d at word %0d, expected %0d%s",
                     offset,
                     f,
                     outputs[f].start_cycle,
                     outputs[f].chan,
                     FIRST_PAYLOAD_WORD,
                     expected[f],
                     change
                     ));
      end
      if (outputs.size() > 3)
        report.check(outputs[3].last_word == pair_count - 1, $sformatf(
                     "offset %0d: cut frame output up to row pair %0d, expected %0d",
                     offset,
                     outputs[3].last_word,
                     pair_count - 1
                     ));
      report.check(chan_after == expected[3], $sformatf(
                   "offset %0d: deframer_ctl_chan %0d after the cut frame, expected %0d",
                   offset,
                   chan_after,
                   expected[3]
                   ));

      // BEI of every frame, the cut one included
      report.check(bei_seen == bei_expected, $sformatf(
                   "offset %0d: %0d BEI values reported, %0d frames, cut frame BEI %0d",
                   offset,
                   bei_seen.size(),
                   bei_expected.size(),
                   bei_expected[3]
                   ));

      // RX_BDI stays clear while out of frame, and no counter mismatch
      report.check(rx_bdi_out_of_frame == 0, $sformatf(
                   "offset %0d: RX_BDI of the cut frame set in %0d cycles out of frame",
                   offset,
                   rx_bdi_out_of_frame
                   ));
      report.check(lomf_cycles == 0, $sformatf(
                   "offset %0d: LOMF set in %0d cycles with counting frames",
                   offset,
                   lomf_cycles
                   ));
      plan.delete();
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "deframer_chan_relock";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    report = new("tb_rx_deframer");
    random = new(seed);
    bch = new();
    tx = new(bch);
    model = new(tx);
    cycle = 0;
    gcc_drops = 0;
    mode_mismatches = 0;
    rx_bdi_out_of_frame = 0;
    lomf_cycles = 0;
    ready_percent = 100;
    stop_stream = 1'b0;
    lock_held = 1'b0;
    report.note($sformatf("test %s, seed %0d", test_name, seed));
    reset_dut();

    case (test_name)
      "deframer_chan_relock": test_chan_relock();
      "deframer_mode_errors": test_mode_errors();
      "deframer_gcc_srst": test_gcc_srst();
      "deframer_gcc_drop": test_gcc_drop();
      "deframer_lomf_directed": test_lomf_directed();
      "deframer_lomf_random": test_lomf_random();
      "deframer_reset_in_frame": test_reset_in_frame();
      "deframer_lof_catch_up": test_lof_catch_up();
      default: $fatal(1, "tb_rx_deframer: unknown test %s", test_name);
    endcase
    report.finish();
  end

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("tb_rx_deframer: %0d passed, %0d failed", report.passed, report.failed + 1);
    $fatal(1, "tb_rx_deframer: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
