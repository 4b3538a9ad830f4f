// Reference model against the galois vectors

module tb_model;

  import acf_pkg::*;
  import acf_model_pkg::*;

  localparam string CASE_DIR = "dv/tests/cases";
  localparam int MAX_REPORTS = 10;

  acf_bch bch;
  acf_tx_model tx;
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("tb_model: FAIL %s", what);
    end
  endfunction

  // Open a vector file and skip its comment lines
  function automatic int open_vectors(string name);
    int fd;
    fd = $fopen({CASE_DIR, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb_model: cannot open %s/%s", CASE_DIR, name);
    return fd;
  endfunction

  function automatic bit comment_line(string line);
    return line.len() < 2 || line.substr(0, 1) == "//";
  endfunction

  // Check the encoder and the syndrome of its codewords
  task automatic run_encoder();
    int fd;
    int count;
    string line;
    cw_info_t info;
    codeword_t expected;
    codeword_t got;
    fd = open_vectors("bch_encode.hex");
    count = 0;
    while ($fgets(
        line, fd
    )) begin
      if (comment_line(line)) continue;
      if ($sscanf(line, "%h %h", info, expected) != 2)
        $fatal(1, "tb_model: bad encoder line %s", line);
      got = bch.encode(info);
      check(got == expected, $sformatf("encoder vector %0d", count));
      check(bch.syndrome(got) == '0, $sformatf("syndrome of codeword %0d", count));
      count++;
    end
    $fclose(fd);
    $display("tb_model: %0d encoder vectors", count);
  endtask

  // Check the decoder result for every syndrome
  task automatic run_decoder();
    int fd;
    int count;
    string line;
    string label;
    syndrome_t syn;
    int fail;
    int flips;
    int pos[MAX_FLIPS];
    int weight;
    decode_result_t got;
    bit same;
    fd = open_vectors("bch_decode.hex");
    count = 0;
    while ($fgets(
        line, fd
    )) begin
      if (comment_line(line)) continue;
      if ($sscanf(
              line,
              "%h %h %h %h %h %h %h %s",
              syn,
              fail,
              flips,
              pos[0],
              pos[1],
              pos[2],
              weight,
              label
          ) != 8)
        $fatal(1, "tb_model: bad decoder line %s", line);
      got  = bch.decode(syn);
      same = got.fail == (fail != 0) && got.count == flips;
      for (int k = 0; k < MAX_FLIPS; k++) same &= got.pos[k] == pos[k];
      check(same, $sformatf(
            "decoder vector %0d (%s, weight %0d): syndrome %h expected fail %0d count %0d pos %0d %0d %0d, got fail %0d count %0d pos %0d %0d %0d",
            count,
            label,
            weight,
            syn,
            fail,
            flips,
            pos[0],
            pos[1],
            pos[2],
            got.fail,
            got.count,
            got.pos[0],
            got.pos[1],
            got.pos[2]
            ));

      // Clear the syndrome with the flips found
      if (!got.fail) begin
        syndrome_t residue;
        residue = syn;
        for (int k = 0; k < got.count; k++) residue ^= bch.position_syndrome_of(got.pos[k]);
        check(residue == '0, $sformatf("decoder vector %0d leaves a syndrome", count));
      end
      count++;
    end
    $fclose(fd);
    $display("tb_model: %0d decoder vectors", count);
  endtask

  // Check two staircase blocks from B_(-1) zero
  task automatic run_staircase();
    block_t blocks[2];
    block_t columns;
    read_stc_blocks({CASE_DIR, "/stc_blocks.hex"}, "tb_model", blocks);

    foreach (columns[r]) columns[r] = '0;
    for (int b = 0; b < 2; b++) begin
      int wrong;
      wrong = 0;
      for (int r = 0; r < ROW_W; r++) begin
        codeword_t word;
        word = bch.encode({blocks[b][r][ROW_INFO_W-1:0], columns[r]});
        if (word[CW_LEN-1:ROW_W] != blocks[b][r]) wrong++;
        if (bch.syndrome({blocks[b][r], columns[r]}) != '0) wrong++;
      end
      check(wrong == 0, $sformatf("staircase block %0d, %0d rows wrong", b, wrong));
      for (int r = 0; r < ROW_W; r++)
      for (int i = 0; i < ROW_W; i++) columns[r][i] = blocks[b][i][r];
    end
    $display("tb_model: 2 staircase blocks");
  endtask

  // Check the frame path against the same blocks through the transmit model
  task automatic run_frame();
    acf_tx_frame frame;
    acf_tx_frame parsed;
    frame_words_t words;
    logic [OH_MARKER_W-1:0] marker;
    bit same;
    frame = new();
    parsed = new();
    frame.counter = 32'h1234_5678;
    frame.mode.cur_chan = 2'd2;
    frame.bdi = 1'b1;
    frame.bei = 16'hbeef;
    frame.gcc_count = 7;
    for (int n = 0; n < 7; n++) frame.gcc[n] = 8'(n * 37 + 1);
    for (int j = 0; j < SLOTS_PER_FRAME; j++)
      for (int w = 0; w < CLIENT_W / 32; w++) frame.slots[j][32*w+:32] = $urandom();
    tx.restart();
    tx.encode_frame(frame, words);
    check(words[0][OH_MARKER_W-1:0] == MARKER, "marker in line word 0");

    // Every row and every column codeword of set 0 is valid
    same = 1;
    for (int r = 0; r < ROW_W; r++) begin
      codeword_t word;
      word = {r % 2 == 0 ? words[r/2][ROW_W-1:0] : words[r/2][LINE_W-1:ROW_W], {ROW_W{1'b0}}};
      same &= bch.syndrome(word) == '0;
    end
    check(same, "row codewords of frame 0");

    tx.parse_frame(words, parsed, marker);
    same = marker == MARKER && parsed.counter == frame.counter && parsed.mode == frame.mode && parsed.bdi == frame.bdi;
    same &= parsed.bei == frame.bei && parsed.gcc_count == frame.gcc_count;
    for (int n = 0; n < 7; n++) same &= parsed.gcc[n] == frame.gcc[n];
    for (int j = 0; j < SLOTS_PER_FRAME; j++) same &= parsed.slots[j] == frame.slots[j];
    check(same, "frame fields after descrambling");
    $display("tb_model: frame round trip");
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    $display("tb_model: building code tables");
    bch = new();
    tx  = new(bch);
    run_encoder();
    run_decoder();
    run_staircase();
    run_frame();

    $display("tb_model: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_model: failures");
    $finish;
  end

  // Stop a hung run
  initial begin
    #1ms;
    $fatal(1, "tb_model: watchdog expired");
  end

endmodule
