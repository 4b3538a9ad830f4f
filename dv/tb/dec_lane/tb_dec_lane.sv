// Decoder lane testbench

module tb_dec_lane;

  import acf_pkg::*;
  import acf_model_pkg::*;
  import acf_unit_tb_pkg::*;

  localparam int TAG_W = 16;
  localparam string CASE_DIR = "dv/tests/cases";
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int PARITY_FIRST = CW_INFO;

  typedef struct {
    syndrome_t syn;
    bit        fail;
    int        count;
    int        pos[MAX_FLIPS];
    string     label;
  } lane_case_t;

  typedef struct {
    lane_case_t item;
    logic [TAG_W-1:0] tag;
    longint cycle;
  } flight_t;

  logic clk;
  logic rst_n;
  logic lane_in_valid;
  syn_t lane_in_syn;
  logic [TAG_W-1:0] lane_in_tag;
  logic lane_out_valid;
  dec_result_t lane_out_result;
  logic [TAG_W-1:0] lane_out_tag;
  syn_t lane_out_syn;

  acf_dec_lane #(
      .TAG_W(TAG_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lane_in_valid  (lane_in_valid),
      .lane_in_syn    (lane_in_syn),
      .lane_in_tag    (lane_in_tag),
      .lane_out_valid (lane_out_valid),
      .lane_out_result(lane_out_result),
      .lane_out_tag   (lane_out_tag),
      .lane_out_syn   (lane_out_syn)
  );

  acf_unit_report report;
  acf_unit_random rng;
  acf_bch bch;
  lane_case_t cases[$];
  flight_t flight[$];
  longint cycle;
  int bubble_percent;
  int outputs_seen;

  acf_unit_clock #(
      .BENCH("tb_dec_lane"),
      .LIMIT(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  function automatic lane_case_t make_case(syndrome_t syn, string label);
    lane_case_t item;
    decode_result_t result;
    result = bch.decode(syn);
    item.syn = syn;
    item.fail = result.fail;
    item.count = result.count;
    item.pos = result.pos;
    item.label = label;
    return item;
  endfunction

  function automatic void sort_positions(ref int pos[MAX_FLIPS], input int count);
    for (int i = 0; i < count; i++)
    for (int j = i + 1; j < count; j++)
    if (pos[j] < pos[i]) begin
      int swap;
      swap   = pos[i];
      pos[i] = pos[j];
      pos[j] = swap;
    end
  endfunction

  function automatic string result_text(bit fail, int count, int pos[MAX_FLIPS]);
    return $sformatf("fail %0d count %0d pos {%0d %0d %0d}", fail, count, pos[0], pos[1], pos[2]);
  endfunction

  // Compare a model result with an independent one
  function automatic void agree(lane_case_t item, bit fail, int count, int pos[MAX_FLIPS],
                                string source);
    int model_pos[MAX_FLIPS];
    bit same;
    model_pos = item.pos;
    sort_positions(model_pos, item.count);
    sort_positions(pos, count);
    same = item.fail == fail && item.count == count;
    for (int k = 0; k < count && k < MAX_FLIPS; k++) same &= model_pos[k] == pos[k];
    report.check(same, $sformatf(
                 "model and %s disagree on %s syndrome %h: model %s, %s %s",
                 source,
                 item.label,
                 item.syn,
                 result_text(
                     item.fail, item.count, model_pos
                 ),
                 source,
                 result_text(
                     fail, count, pos
                 )
                 ));
  endfunction

  // Read the galois decoder vectors
  task automatic load_vectors();
    int fd;
    int lines;
    string line;
    syndrome_t syn;
    int fail;
    int count;
    int pos[MAX_FLIPS];
    int weight;
    string label;
    lane_case_t item;
    fd = $fopen({CASE_DIR, "/bch_decode.hex"}, "r");
    if (fd == 0) $fatal(1, "tb_dec_lane: cannot open %s/bch_decode.hex", CASE_DIR);
    lines = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(
              line,
              "%h %h %h %h %h %h %h %s",
              syn,
              fail,
              count,
              pos[0],
              pos[1],
              pos[2],
              weight,
              label
          ) != 8)
        $fatal(1, "tb_dec_lane: bad vector line %s", line);
      item = make_case(syn, $sformatf("galois %0d (%s, weight %0d)", lines, label, weight));
      agree(item, fail != 0, count, pos, "galois");

      // Take the galois result as the expectation
      item.fail  = fail != 0;
      item.count = count;
      item.pos   = pos;
      cases.push_back(item);
      lines++;
    end
    $fclose(fd);
    report.note($sformatf("%0d galois vectors loaded", lines));
  endtask

  function automatic syndrome_t pattern_syndrome(int pos[$]);
    syndrome_t syn;
    syn = '0;
    foreach (pos[k]) syn ^= bch.position_syndrome_of(pos[k]);
    return syn;
  endfunction

  // Draw distinct positions from a range
  function automatic void draw_positions(ref int pos[$], input int weight, input int low,
                                         input int high);
    pos.delete();
    while (pos.size() < weight) begin
      int candidate;
      candidate = rng.range(low, high);
      if (!(candidate inside {pos})) pos.push_back(candidate);
    end
  endfunction

  // Random patterns of every weight, with independent expectations up to weight 4
  task automatic make_random(int count);
    int pos[$];
    int weight;
    int expected_pos[MAX_FLIPS];
    lane_case_t item;
    for (int n = 0; n < count; n++) begin
      weight = n % 13;
      if (rng.percent(20)) draw_positions(pos, weight, PARITY_FIRST, CW_LEN - 1);
      else draw_positions(pos, weight, 0, CW_LEN - 1);
      item = make_case(pattern_syndrome(pos), $sformatf("random %0d (weight %0d)", n, weight));
      if (weight <= MAX_FLIPS) begin
        foreach (expected_pos[k]) expected_pos[k] = k < weight ? pos[k] : 0;
        agree(item, 1'b0, weight, expected_pos, "pattern");
        item.fail  = 1'b0;
        item.count = weight;
        item.pos   = expected_pos;
      end else if (weight == MAX_FLIPS + 1) begin
        report.check(item.fail, $sformatf("model decodes weight-4 pattern %s", item.label));
        item.fail  = 1'b1;
        item.count = 0;
        foreach (item.pos[k]) item.pos[k] = 0;
      end
      cases.push_back(item);
    end
  endtask

  // Heavy words one to three parity-column bits away from a codeword
  task automatic make_miscorrections(int count);
    int flips[$];
    codeword_t word;
    cw_info_t info;
    int expected_pos[MAX_FLIPS];
    lane_case_t item;
    for (int n = 0; n < count; n++) begin
      for (int w = 0; w < CW_INFO; w += 32) info[w+:32] = rng.next();
      word = bch.encode(info);
      draw_positions(flips, rng.range(1, MAX_FLIPS), PARITY_FIRST, CW_LEN - 1);
      foreach (flips[k]) word[flips[k]] ^= 1'b1;
      item = make_case(
          bch.syndrome(
              word
          ),
          $sformatf(
              "miscorrection %0d (weight %0d, %0d parity flips)", n, $countones(word), flips.size())
      );
      foreach (expected_pos[k]) expected_pos[k] = k < flips.size() ? flips[k] : 0;
      agree(item, 1'b0, flips.size(), expected_pos, "codeword");
      item.fail  = 1'b0;
      item.count = flips.size();
      item.pos   = expected_pos;
      cases.push_back(item);
    end
  endtask

  // Drive every case with random bubbles
  task automatic drive_cases(int reset_at = -1);
    int index;
    logic [TAG_W-1:0] tag;
    index = 0;
    tag   = TAG_W'(rng.next());
    while (index < cases.size()) begin
      @(negedge clk);

      // Pulse rst_n with cases in flight, which are then lost
      if (index == reset_at) begin
        report.note($sformatf("rst_n with %0d cases in flight", flight.size()));
        rst_n <= 1'b0;
        lane_in_valid <= 1'b0;
        reset_at = -1;
        @(negedge clk);
        flight.delete();
        @(negedge clk);
        rst_n <= 1'b1;
      end
      if (rng.percent(bubble_percent)) begin
        lane_in_valid <= 1'b0;
        lane_in_syn   <= syn_t'({rng.next(), 2'(rng.next())});
        lane_in_tag   <= TAG_W'(rng.next());
      end else begin
        lane_in_valid <= 1'b1;
        lane_in_syn   <= syn_t'(cases[index].syn);
        lane_in_tag   <= tag;
        flight.push_back('{item: cases[index], tag: tag, cycle: cycle});
        tag = tag + 1'b1;
        index++;
      end
    end
    @(negedge clk);
    lane_in_valid <= 1'b0;
    repeat (LANE_LAT + 4) @(negedge clk);
  endtask

  // Check every output against the oldest case in flight
  always @(negedge clk) begin
    if (rst_n) begin
      bit due;
      due = flight.size() != 0 && flight[0].cycle + LANE_LAT == cycle;
      if (lane_out_valid !== due) begin
        report.check(1'b0, $sformatf(
                     "cycle %0d: lane_out_valid %b, expected %b", cycle, lane_out_valid, due));
      end
      if (due) begin
        flight_t entry;
        int got_pos[MAX_FLIPS];
        int expected_pos[MAX_FLIPS];
        int got_count;
        bit same;
        entry = flight.pop_front();
        got_count = int'(lane_out_result.count);
        foreach (got_pos[k]) got_pos[k] = int'(lane_out_result.pos[k]);
        expected_pos = entry.item.pos;
        sort_positions(expected_pos, entry.item.count);
        sort_positions(got_pos, got_count);
        same = lane_out_result.fail == entry.item.fail && got_count == entry.item.count;
        for (int k = 0; k < MAX_FLIPS; k++)
        same &= got_pos[k] == (k < entry.item.count ? expected_pos[k] : 0);
        report.check(same && lane_out_tag == entry.tag && lane_out_syn == syn_t'(entry.item.syn),
                     $sformatf(
                     "cycle %0d, %s: syndrome %h tag %h expected %s, got %s tag %h syn %h",
                     cycle,
                     entry.item.label,
                     entry.item.syn,
                     entry.tag,
                     result_text(
                         entry.item.fail, entry.item.count, expected_pos
                     ),
                     result_text(
                         lane_out_result.fail, got_count, got_pos
                     ),
                     lane_out_tag,
                     lane_out_syn
                     ));
        outputs_seen++;
      end
    end
  end

  initial begin
    int seed;
    int count;
    string test;
    report = new("tb_dec_lane");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "vectors";
    rng = new(seed);
    outputs_seen = 0;
    rst_n = 1'b0;
    lane_in_valid = 1'b0;
    lane_in_syn = '0;
    lane_in_tag = '0;
    report.note($sformatf("test %s, seed %0d, building code tables", test, seed));
    bch = new();

    // Build the stimulus
    case (test)
      "vectors": begin
        load_vectors();
        bubble_percent = 0;
      end
      "random": begin
        if (!$value$plusargs("CASES=%d", count)) count = 40000;
        make_random(count);
        make_miscorrections(count / 10);
        bubble_percent = 25;
      end
      default: $fatal(1, "tb_dec_lane: unknown test %s", test);
    endcase
    report.note($sformatf("%0d cases, %0d%% bubbles", cases.size(), bubble_percent));

    // Leave reset
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    // Run back to back first, then with bubbles
    drive_cases(test == "random" ? cases.size() / 2 : -1);
    if (test == "vectors") begin
      report.note($sformatf("%0d results back to back, repeating with bubbles", outputs_seen));
      bubble_percent = 30;
      drive_cases();
    end
    report.check(flight.size() == 0, $sformatf("%0d cases still in flight", flight.size()));
    report.note($sformatf("%0d results checked", outputs_seen));
    report.finish();
  end

endmodule
