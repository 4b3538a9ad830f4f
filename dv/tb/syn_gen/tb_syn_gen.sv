// Syndrome generator testbench

module tb_syn_gen;

  import acf_pkg::*;
  import acf_model_pkg::*;
  import acf_unit_tb_pkg::*;

  localparam string CASE_DIR = "dv/tests/cases";
  localparam longint WATCHDOG_CYCLES = 100_000;
  localparam int MAX_LATENCY = 4;

  typedef struct {
    logic [WORD_IDX_W-1:0] pair;
    logic                  last;
    syndrome_t             syn_even;
    syndrome_t             syn_odd;
    int                    block;
    longint                cycle;
  } write_item_t;

  logic clk;
  logic rst_n;
  logic rx_srst;
  line_word_t align_gen_pair;
  logic align_gen_primer;
  gen_write_t gen_upd_write;
  logic gen_sched_block_start;
  logic gen_sched_write_next;

  acf_syn_gen dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rx_srst              (rx_srst),
      .align_gen_pair       (align_gen_pair),
      .align_gen_primer     (align_gen_primer),
      .gen_upd_write        (gen_upd_write),
      .gen_sched_write_next (gen_sched_write_next),
      .gen_sched_block_start(gen_sched_block_start)
  );

  acf_unit_report report;
  acf_unit_random rng;
  acf_bch bch;
  acf_tx_model tx;
  write_item_t flight[$];
  longint start_cycles[$];
  block_t previous_block;
  bit previous_valid;
  longint cycle;
  int write_latency;
  int start_latency;
  int blocks_sent;
  int primers_sent;
  int writes_checked;
  int nonzero_checked;

  acf_unit_clock #(
      .BENCH("tb_syn_gen"),
      .LIMIT(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // Syndrome of codeword r: column r of the previous block, then row r
  function automatic syndrome_t codeword_syndrome(const ref block_t rows, input int r);
    codeword_t word;
    for (int i = 0; i < ROW_W; i++) word[i] = previous_block[i][r];
    word[CW_LEN-1:ROW_W] = rows[r];
    return bch.syndrome(word);
  endfunction

  // Compare the write and start outputs with what is in flight
  function automatic void check_outputs();
    if (gen_sched_block_start) begin
      if (start_cycles.size() == 0) begin
        report.check(1'b0, $sformatf("cycle %0d: block start pulse without a block start", cycle));
      end else begin
        int delay;
        delay = int'(cycle - start_cycles.pop_front());
        if (start_latency < 0) start_latency = delay;
        report.check(delay == start_latency, $sformatf(
                     "cycle %0d: block start pulse after %0d cycles, expected %0d",
                     cycle,
                     delay,
                     start_latency
                     ));
      end
    end

    if (!gen_upd_write.valid) return;
    if (flight.size() == 0) begin
      report.check(1'b0, $sformatf(
                   "cycle %0d: write of pair %0d with none expected (primer, gap or reset)",
                   cycle,
                   gen_upd_write.pair
                   ));
      return;
    end
    begin
      write_item_t item;
      int delay;
      item  = flight.pop_front();
      delay = int'(cycle - item.cycle);
      if (write_latency < 0) begin
        write_latency = delay;
        report.note($sformatf("write latency %0d cycles", write_latency));
        report.check(write_latency <= MAX_LATENCY, $sformatf(
                     "write latency %0d above %0d", delay, MAX_LATENCY));
      end
      report.check(delay == write_latency, $sformatf(
                   "cycle %0d: block %0d pair %0d written after %0d cycles, expected %0d",
                   cycle,
                   item.block,
                   item.pair,
                   delay,
                   write_latency
                   ));
      report.check(gen_upd_write.pair == item.pair && gen_upd_write.last == item.last, $sformatf(
                   "cycle %0d: block %0d pair %0d last %b written as pair %0d last %b",
                   cycle,
                   item.block,
                   item.pair,
                   item.last,
                   gen_upd_write.pair,
                   gen_upd_write.last
                   ));
      report.check(gen_upd_write.syn_even == syn_t'(item.syn_even), $sformatf(
                   "cycle %0d: block %0d codeword %0d syndrome %h, got %h",
                   cycle,
                   item.block,
                   2 * item.pair,
                   item.syn_even,
                   gen_upd_write.syn_even
                   ));
      report.check(gen_upd_write.syn_odd == syn_t'(item.syn_odd), $sformatf(
                   "cycle %0d: block %0d codeword %0d syndrome %h, got %h",
                   cycle,
                   item.block,
                   2 * item.pair + 1,
                   item.syn_odd,
                   gen_upd_write.syn_odd
                   ));
      writes_checked++;
      if (item.syn_even != '0 || item.syn_odd != '0) nonzero_checked++;
    end
  endfunction

  // Check, then drive one cycle
  task automatic step(line_word_t pair, bit primer, bit reset_path, bit reset_all = 1'b0);
    @(negedge clk);
    check_outputs();

    // Drop what the reset cuts off, after the last output it lets through
    rst_n <= !reset_all;
    if (reset_path || reset_all) begin
      flight.delete();
      start_cycles.delete();
    end
    rx_srst <= reset_path;
    align_gen_pair <= pair;
    align_gen_primer <= primer;
    if (pair.valid && pair.sof && !reset_path) start_cycles.push_back(cycle);
  endtask

  task automatic idle(int cycles, bit reset_path, bit reset_all = 1'b0);
    line_word_t pair;
    pair = '0;
    repeat (cycles) begin
      pair.data = rng.line_word();
      step(pair, 1'b0, reset_path, reset_all);
    end
  endtask

  // Send a block, or its first words only, and expect its set
  task automatic send_block(input block_t rows, input bit primer, input int words);
    line_word_t pair;
    for (int k = 0; k < words; k++) begin
      pair.valid = 1'b1;
      pair.sof   = k == 0;
      pair.word  = WORD_IDX_W'(k);
      pair.data  = {rows[2*k+1], rows[2*k]};
      step(pair, primer, 1'b0);
      if (!primer) begin
        write_item_t item;
        item.pair = WORD_IDX_W'(k);
        item.last = k == WORDS_PER_FRAME - 1;
        item.syn_even = codeword_syndrome(rows, 2 * k);
        item.syn_odd = codeword_syndrome(rows, 2 * k + 1);
        item.block = blocks_sent;
        item.cycle = cycle;
        flight.push_back(item);
      end
    end
    if (words == WORDS_PER_FRAME) previous_block = rows;
    blocks_sent++;
    if (primer) primers_sent++;
  endtask

  function automatic void random_block(output block_t rows);
    foreach (rows[r]) for (int w = 0; w < ROW_W / 32; w++) rows[r][32*w+:32] = rng.next();
  endfunction

  // Encode a random frame and flip a few of its bits
  function automatic void encoded_block(output block_t rows, input int errors);
    acf_tx_frame  frame;
    frame_words_t words;
    frame = new();
    frame.counter = rng.next();
    foreach (frame.slots[j])
    for (int w = 0; w < CLIENT_W / 32; w++) frame.slots[j][32*w+:32] = rng.next();
    tx.encode_frame(frame, words);
    foreach (words[k]) begin
      rows[2*k]   = words[k][ROW_W-1:0];
      rows[2*k+1] = words[k][LINE_W-1:ROW_W];
    end
    repeat (errors) begin
      int r;
      int c;
      r = rng.below(ROW_W);
      c = rng.below(ROW_W);
      rows[r][c] ^= 1'b1;
    end
  endfunction

  // One run: a primer and the blocks after it
  task automatic send_run(int blocks, bit encoded);
    block_t rows;
    for (int b = 0; b <= blocks; b++) begin
      if (encoded) encoded_block(rows, b % 3 == 0 ? 0 : rng.range(1, 40));
      else random_block(rows);
      send_block(rows, b == 0, WORDS_PER_FRAME);
    end
  endtask

  task automatic send_galois_run();
    block_t blocks[2];
    read_stc_blocks({CASE_DIR, "/stc_blocks.hex"}, "tb_syn_gen", blocks);
    send_block(blocks[0], 1'b1, WORDS_PER_FRAME);
    send_block(blocks[1], 1'b0, WORDS_PER_FRAME);
  endtask

  // Soft reset in the middle of a block, with the writes of that block cut off
  task automatic reset_mid_block(bit primer, int gap);
    block_t rows;
    int words;
    string kind;
    words = rng.range(1, WORDS_PER_FRAME - 1);
    random_block(rows);
    send_block(rows, primer, words);
    kind = primer ? "primer" : "decoded";
    report.note($sformatf("soft reset after %0d words of a %s block", words, kind));
    idle(rng.range(1, 5), 1'b1);
    idle(gap, 1'b0);
  endtask

  task automatic drain();
    idle(MAX_LATENCY + 2, 1'b0);
    report.check(flight.size() == 0, $sformatf("%0d expected writes never came", flight.size()));
    report.check(start_cycles.size() == 0, $sformatf(
                 "%0d block start pulses missing", start_cycles.size()));
  endtask

  initial begin
    int seed;
    string test;
    report = new("tb_syn_gen");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    rng = new(seed);
    write_latency = -1;
    start_latency = -1;
    blocks_sent = 0;
    primers_sent = 0;
    writes_checked = 0;
    nonzero_checked = 0;
    rst_n = 1'b0;
    rx_srst = 1'b0;
    align_gen_pair = '0;
    align_gen_primer = 1'b0;
    report.note($sformatf("test %s, seed %0d, building code tables", test, seed));
    bch = new();
    tx  = new(bch);

    // Leave reset
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    idle(3, 1'b0);

    case (test)
      "random": begin
        send_run(4, 1'b0);
        report.note($sformatf("first run done, %0d writes checked, gap of one cycle", writes_checked
                    ));
        idle(1, 1'b0);
        send_run(2, 1'b0);
        report.note("second run done, long gap");
        idle(rng.range(20, 60), 1'b0);
        send_run(3, 1'b0);
        reset_mid_block(1'b0, rng.range(1, 4));
        send_run(1, 1'b0);
        report.note("primer alone, then a gap");
        send_run(0, 1'b0);
        idle(rng.range(1, 8), 1'b0);
        send_run(1, 1'b0);
        reset_mid_block(1'b1, 0);
        report.note("new primer in the first cycle after reset");
        send_run(2, 1'b0);
        begin
          block_t rows;
          random_block(rows);
          send_block(rows, 1'b0, rng.range(1, WORDS_PER_FRAME - 1));
        end
        report.note("rst_n in the middle of a block, new primer in the first cycle after it");
        idle(rng.range(1, 4), 1'b0, 1'b1);
        send_run(2, 1'b0);
      end
      "encoded": begin
        send_galois_run();
        report.note($sformatf("galois blocks done, %0d writes checked", writes_checked));
        idle(rng.range(1, 10), 1'b0);
        send_run(6, 1'b1);
      end
      default: $fatal(1, "tb_syn_gen: unknown test %s", test);
    endcase
    drain();
    report.note($sformatf(
                "%0d blocks sent, %0d primers, %0d writes checked, %0d with a nonzero syndrome",
                blocks_sent,
                primers_sent,
                writes_checked,
                nonzero_checked
                ));
    report.check(writes_checked > 0, "no write checked");
    report.finish();
  end

endmodule
