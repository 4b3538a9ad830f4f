// Decoding core corner tests

  localparam int CHANGE_EPOCH = 10;
  localparam int SQUARE_SIDE = 4;
  localparam int CHAIN_SPAN = 150;
  localparam int PARITY_FIRST_COLUMN = CW_INFO - ROW_W;
  localparam int MISCORRECT_TRIES = 200000;

  // Planned outcome of a corner test
  int planned_count[int];
  int planned_slot0[int];
  int planned_deferred[$];
  int planned_residual[int];
  int planned_applied = -1;
  int planned_stored = -1;
  int planned_lost = -1;
  bit slot0_in_catchup;
  bit check_unfit;
  bit check_no_deferral;

  // Block flags and counts at the core output
  bit flag_core[int];
  int count_core[int];
  int count_model[int];
  longint block_residual[int];
  int deferred_events[$];

  // Slot-0 flips into the block behind the window
  line_t slot0_before[WORDS_PER_FRAME];
  int slot0_block;
  int slot0_epoch[$];
  int slot0_flips[$];
  bit slot0_catchup[$];

  function automatic void add_error(ref test_config_t config_value, input int block,
                                    input int row, input int column);
    config_value.error_block.push_back(block);
    config_value.error_row.push_back(row);
    config_value.error_column.push_back(column);
  endfunction

  function automatic void add_row_errors(ref test_config_t config_value, input int block,
                                         input int row, input int column, input int length);
    for (int c = column; c < column + length; c++) add_error(config_value, block, row, c);
  endfunction

  // Shrink with failures: stalled squares in the five sets dropped at once
  function automatic void plan_shrink(ref test_config_t config_value);
    int squares[5];
    int next;
    squares = '{1, 1, 2, 2, 3};
    config_value = make_config(6);
    config_value.w_plan.push_back(2);
    config_value.change_epoch = CHANGE_EPOCH;
    config_value.out_frames = 11;

    // Place squares with rows and columns that no other square uses
    next = 0;
    foreach (squares[i]) begin
      int block;
      block = CHANGE_EPOCH - 6 + i;
      for (int n = 0; n < squares[i]; n++) begin
        for (int x = 0; x < SQUARE_SIDE; x++)
        for (int y = 0; y < SQUARE_SIDE; y++)
        add_error(config_value, block, 10 + 40 * next + x, 30 + 40 * next + y);
        next++;
      end
    end

    // Each set counts the rows of its own squares and the columns of the block before
    for (int block = 1; block <= config_value.out_frames; block++) planned_count[block] = 0;
    foreach (squares[i]) begin
      int block;
      block = CHANGE_EPOCH - 6 + i;
      planned_count[block] += SQUARE_SIDE * squares[i];
      planned_count[block+1] += SQUARE_SIDE * squares[i];
    end
  endfunction

  // Catch-up after 6 to 4, with the change epoch's own chain of releases
  function automatic void plan_change_chain(ref test_config_t config_value, input int m,
                                            input int base);
    int target;
    int rows[3];
    int columns[4];
    int key_a;
    int key_b;
    target = m - 4;
    rows = '{base, base + 2, base + 4};
    columns = '{base + 6, base + 7, base + 8, base + 9};
    key_a = base + 12;
    key_b = base + 13;

    // Rows of the target block stall on four columns, each column held by one key
    foreach (rows[i]) foreach (columns[j]) add_error(config_value, target, rows[i], columns[j]);
    foreach (columns[j]) add_error(config_value, target + 1, columns[j], j < 3 ? key_a : key_b);
    planned_slot0[m] = 12;
  endfunction

  // Catch-up in a steady W = 4 epoch: keys released in slots 2, 4 and 5 of epoch m - 1
  function automatic void plan_steady_chain(ref test_config_t config_value, input int m,
                                            input int base);
    int target;
    int rows[3];
    int columns[4];
    int starter;
    int key_b;
    int key_c;
    int key_d;
    int row_q;
    target = m - 4;
    rows = '{base, base + 2, base + 4};
    columns = '{base + 6, base + 7, base + 8, base + 9};
    row_q = base + 10;
    starter = base + 12;
    key_b = base + 13;
    key_c = base + 14;
    key_d = base + 15;

    // Target block: three rows stalled on four columns
    foreach (rows[i]) foreach (columns[j]) add_error(config_value, target, rows[i], columns[j]);

    // Next block: the column keys and row q, which frees them
    add_error(config_value, target + 1, columns[0], key_b);
    add_error(config_value, target + 1, columns[1], key_b);
    add_error(config_value, target + 1, columns[2], key_c);
    add_error(config_value, target + 1, columns[3], key_c);
    add_error(config_value, target + 1, row_q, starter);
    add_error(config_value, target + 1, row_q, key_b);
    add_error(config_value, target + 1, row_q, key_c);
    add_error(config_value, target + 1, row_q, key_d);

    // Block after: fourth errors that hold the key columns until row q is corrected
    add_error(config_value, target + 2, key_b, base + 17);
    add_error(config_value, target + 2, key_c, base + 18);
    add_error(config_value, target + 2, key_d, base + 19);
    add_error(config_value, target + 2, key_d, base + 21);
    add_error(config_value, target + 2, key_d, base + 23);
    planned_slot0[m] = 12;
  endfunction

  function automatic void plan_catchup(ref test_config_t config_value);
    config_value = make_config(6);
    config_value.w_plan.push_back(4);
    config_value.change_epoch = CHANGE_EPOCH;
    config_value.out_frames = 12;
    plan_change_chain(config_value, CHANGE_EPOCH, 20);
    for (int i = 1; i <= 3; i++)
      plan_steady_chain(config_value, CHANGE_EPOCH + i, 20 + CHAIN_SPAN * i);
    for (int block = 1; block <= config_value.out_frames; block++) planned_count[block] = 0;
    slot0_in_catchup = 1;
  endfunction

  // Row with four errors, so that its own codeword fails and its columns flip back into it
  function automatic void add_stalled_row(ref test_config_t config_value, input int block,
                                          input int row, input int issue, input int first_lane);
    add_row_errors(config_value, block, row, LANES * issue + first_lane, 4);
  endfunction

  // Port limits and full queues, one case per set at W = 2
  function automatic void plan_accept(ref test_config_t config_value);
    config_value = make_config(2);
    config_value.out_frames = 13;

    // Set 1, issue cycle 2: three forward groups in queue 8, lane 2 also with a primer flip
    add_error(config_value, 1, 32, 72);
    add_error(config_value, 1, 33, 136);
    add_error(config_value, 1, 34, 200);
    add_error(config_value, 0, 100, 34);
    add_error(config_value, 0, 101, 37);
    planned_deferred.push_back(1);

    // Set 2, issue cycle 5: three closing groups in queue 8, the third stored
    add_stalled_row(config_value, 1, 200, 5, 0);
    add_stalled_row(config_value, 1, 72, 5, 4);
    add_stalled_row(config_value, 1, 8, 5, 8);

    // Set 3, issue cycles 8 to 11: two closing groups a cycle fill backward queue 48, the last stored
    for (int j = 0; j < 8; j++) add_stalled_row(config_value, 2, 48 + 64 * j, 8 + j / 2, 4 * (j % 2));

    // Set 4, issue cycle 3: lanes 8 and 9 share a flip-map word, lane 9 loses the port
    add_error(config_value, 4, 48, 72);
    add_error(config_value, 4, 49, 136);
    add_error(config_value, 4, 56, 530);
    add_error(config_value, 4, 57, 8);
    planned_deferred.push_back(1);

    // Set 6, issue cycle 10: a forward group whose odd-row flip finds flip-map bank (6, 0) taken
    add_stalled_row(config_value, 5, 140, 10, 0);
    add_stalled_row(config_value, 5, 300, 10, 4);
    add_error(config_value, 6, 172, 600);
    add_error(config_value, 6, 173, 600);
    planned_deferred.push_back(2);

    // Set 8, issue cycles 20 to 24: flip-map bank (4, 0) full of closing groups when lanes 0 and 1
    // aim at row 488, whose two flips are stored
    add_stalled_row(config_value, 7, 8, 20, 0);
    add_stalled_row(config_value, 7, 105, 20, 4);
    add_stalled_row(config_value, 7, 168, 21, 0);
    add_stalled_row(config_value, 7, 265, 21, 4);
    add_stalled_row(config_value, 7, 328, 22, 0);
    add_stalled_row(config_value, 7, 425, 23, 0);
    add_row_errors(config_value, 7, 488, LANES * 24, 2);
    add_row_errors(config_value, 7, 488, 600, 2);
    check_unfit = 1;

    // Set 10, issue cycle 12: two closing groups take bank (0, 0) ahead of lane 1's forward word
    add_stalled_row(config_value, 9, 0, 12, 4);
    add_stalled_row(config_value, 9, 160, 12, 8);
    add_error(config_value, 10, 193, 400);
    planned_deferred.push_back(1);

    // Set 12, issue cycles 26 to 29: the forward word in bank (2, 3) keeps room for row 389
    add_stalled_row(config_value, 11, 4, 26, 0);
    add_stalled_row(config_value, 11, 69, 26, 4);
    add_stalled_row(config_value, 11, 164, 27, 0);
    add_stalled_row(config_value, 11, 229, 28, 8);
    add_error(config_value, 12, 452, 520);
    add_stalled_row(config_value, 11, 324, 29, 0);
    add_stalled_row(config_value, 11, 389, 29, 4);
    planned_deferred.push_back(1);

    // The closing store takes the flips that the queues of sets 2, 3 and 8 could not
    planned_residual = '{
        1: 0,
        2: 0,
        3: 0,
        4: 0,
        5: 0,
        6: 0,
        7: 0,
        9: 0,
        10: 0,
        11: 0,
        12: 0
    };
    planned_stored = 4 + 4 + 2;
    planned_lost = 0;
  endfunction

  // Set 6, issue cycle 5: lane l flips rows 10 + 64 (2l mod 8) and 10 + 64 (2l mod 8 + 1) of B_5
  function automatic void plan_store_full(ref test_config_t config_value);
    config_value = make_config(2);
    config_value.out_frames = 6;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 0; i < 2; i++) begin
        add_error(config_value, 5, 10 + 64 * ((2 * lane) % 8 + i), LANES * 5 + lane);
      end
    end

    // Queue 10 takes the groups of rows 10 and 74 (lanes 0, 4, 8, 12), the store closing ranks
    // 0 to 15 (lanes 0 to 7), so the flips of lanes 9, 10, 11, 13, 14 and 15 are lost
    planned_deferred.push_back(6);
    planned_residual = '{1: 0, 2: 0, 3: 0, 4: 0, 5: 12};
    planned_stored = 12;
    planned_lost = 12;
  endfunction

  // Sixteen-bit row bursts in adjacent and in separate blocks
  function automatic void plan_bursts(ref test_config_t config_value);
    config_value = make_config(2);
    config_value.out_frames = 13;

    // Adjacent, the second burst on a row that crosses the first, which leaves the crossing bit
    add_row_errors(config_value, 2, 100, 200, 16);
    add_row_errors(config_value, 3, 205, 400, 16);

    // Adjacent without a crossing
    add_row_errors(config_value, 6, 50, 300, 16);
    add_row_errors(config_value, 7, 500, 20, 16);

    // Separate, one of them across the parity columns
    add_row_errors(config_value, 10, 333, 610, 16);
    add_row_errors(config_value, 12, 7, 0, 16);
    planned_residual = '{2: 1, 3: 0, 6: 0, 7: 0, 10: 0, 12: 0};
  endfunction

  // Line errors every 1,280 bits in four blocks, then a 16-row column burst in one issue cycle
  function automatic void plan_columns(ref test_config_t config_value);
    config_value = make_config(2);
    config_value.out_frames = 11;

    // Put one error at column 639 of every odd row, as ERR_GAP = 1280 does
    for (int block = 2; block <= 5; block++)
      for (int row = 1; row < ROW_W; row += 2) add_error(config_value, block, row, ROW_W - 1);

    // Put the column burst on rows 16i to 16i + 15, which one issue cycle decodes
    for (int row = 3 * LANES; row < 4 * LANES; row++) add_error(config_value, 8, row, 250);
    check_no_deferral = 1;
  endfunction

  // Five errors in one row that the component decoder takes for three, one in a parity column
  function automatic bit find_miscorrection(acf_rx_random random, input bit with_last,
                                            output int errors[5], output decode_result_t result);
    for (int attempt = 0; attempt < MISCORRECT_TRIES; attempt++) begin
      syndrome_t syn;
      bit usable;
      bit parity_hit;
      syn = '0;
      for (int i = 0; i < 5; i++) begin
        bit repeated;
        do begin
          errors[i] = (with_last && i == 0) ? ROW_W - 1 : random.below(ROW_W);
          repeated = 0;
          for (int j = 0; j < i; j++) if (errors[j] == errors[i]) repeated = 1;
        end while (repeated);
        syn ^= bch.position_syndrome_of(ROW_W + errors[i]);
      end
      result = bch.decode(syn);
      if (result.fail || result.count != 3) continue;
      usable = 1;
      parity_hit = 0;
      for (int f = 0; f < 3; f++) begin
        int column;
        column = int'(result.pos[f]) - ROW_W;
        if (column < 0) usable = 0;
        foreach (errors[i]) if (errors[i] == column) usable = 0;
        if (column >= PARITY_FIRST_COLUMN) parity_hit = 1;
      end
      if (usable && parity_hit) begin
        report.note($sformatf("miscorrection found after %0d draws", attempt + 1));
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void plan_miscorrect(ref test_config_t config_value);
    acf_rx_random random;
    int errors[5];
    decode_result_t result;
    config_value = make_config(2);
    config_value.out_frames = 9;
    random = new(seed * 101 + 3);

    // Weight five into the parity columns, the second with an error in column 639
    for (int n = 0; n < 2; n++) begin
      int block;
      int row;
      block = 2 + 2 * n;
      row = 40 + 200 * n;
      if (!find_miscorrection(random, n == 1, errors, result)) begin
        report.check(0, "no miscorrecting pattern found");
        continue;
      end
      foreach (errors[i]) add_error(config_value, block, row, errors[i]);
      report.note($sformatf(
                  "block %0d row %0d: errors at columns %p, decoder flips positions %0d %0d %0d",
                  block,
                  row,
                  errors,
                  result.pos[0],
                  result.pos[1],
                  result.pos[2]
                  ));
    end

    // Weight four with two parity columns, including column 639, is detected
    add_error(config_value, 6, 77, 3);
    add_error(config_value, 6, 77, 290);
    add_error(config_value, 6, 77, 620);
    add_error(config_value, 6, 77, ROW_W - 1);

    // Weight three with column 639 is corrected by the row
    add_error(config_value, 8, 91, 15);
    add_error(config_value, 8, 91, 607);
    add_error(config_value, 8, 91, ROW_W - 1);
    planned_residual = '{2: 0, 4: 0, 6: 0, 8: 0};

    // Slot 0 of the next epoch corrects the five errors and undoes the three miscorrected bits
    planned_slot0 = '{4: 8, 6: 8, 8: 4};
    planned_applied = 2 * 11 + 4 + 3;
  endfunction

  // Pick a corner test by name
  function automatic bit corner_config(string name, ref test_config_t config_value,
                                       ref bit clean);
    check_unfit = 0;
    check_no_deferral = 0;
    planned_stored = -1;
    planned_lost = -1;
    slot0_in_catchup = 0;
    planned_applied = -1;
    case (name)
      "shrink_fail_6-2": plan_shrink(config_value);
      "catchup_6-4": begin
        plan_catchup(config_value);
        clean = 1;
      end
      "accept_w2": plan_accept(config_value);
      "store_full_w2": plan_store_full(config_value);
      "burst_16_adjacent_w2": plan_bursts(config_value);
      "column_w2": begin
        plan_columns(config_value);
        clean = 1;
      end
      "miscorrect_w2": begin
        plan_miscorrect(config_value);
        clean = 1;
      end
      default: return 0;
    endcase
    report.note($sformatf("%0d planned line errors", config_value.error_block.size()));
    return 1;
  endfunction

  // Note flags, counts, deferrals and slot-0 flips as the run goes
  function automatic void watch_corner(core_out_t expected);
    longint phase;
    if (window_deframer_word.valid && window_deframer_word.sof)
      flag_core[out_block] = window_deframer_word.uncorr;
    if (core_ctl_uncorr_valid) count_core[out_block] = int'(core_ctl_uncorr_count);
    if (expected.uncorr_valid) count_model[expected.block] = expected.uncorr_count;
    if (core_ctl_deferred != 0) deferred_events.push_back(int'(core_ctl_deferred));

    // Snapshot the block behind the window at the epoch start and after slot 0
    if (!model.running || model.epoch < 2) return;
    phase = model.now - 1 - model.epoch_start;
    if (phase == 0) begin
      slot0_block = model.oldest - 1;
      if (slot0_block >= 1)
        for (int k = 0; k < WORDS_PER_FRAME; k++)
          slot0_before[k] = model.applied[slot0_block % RAW_RING][k];
    end else if (phase == longint'(DUE_OFFSET) && slot0_block >= 1) begin
      int flips;
      bit catchup;
      flips = 0;
      for (int k = 0; k < WORDS_PER_FRAME; k++)
        flips += $countones(slot0_before[k] ^ model.applied[slot0_block % RAW_RING][k]);
      catchup = 0;
      foreach (model.out_blocks[i]) if (model.out_blocks[i].gain > 0) catchup = 1;
      slot0_epoch.push_back(model.epoch);
      slot0_flips.push_back(flips);
      slot0_catchup.push_back(catchup);
    end
  endfunction

  function automatic void note_residual(int block, int bits);
    if (!block_residual.exists(block)) block_residual[block] = 0;
    block_residual[block] += bits;
  endfunction

  // Judge the run against the plan
  function automatic void corner_finish();
    // Flags and counts of every planned block
    foreach (planned_count[block]) begin
      bit flag_expected;
      flag_expected = planned_count[block] != 0;
      report.note($sformatf(
                  "block %0d: planned count %0d, model %0d, core %0d, core flag %0d",
                  block,
                  planned_count[block],
                  count_model.exists(block) ? count_model[block] : -1,
                  count_core.exists(block) ? count_core[block] : -1,
                  flag_core.exists(block) ? int'(flag_core[block]) : -1
                  ));
      report.check(count_core.exists(block) && count_core[block] == planned_count[block],
                   $sformatf("block %0d: uncorrectable count differs from the plan", block));
      report.check(flag_core.exists(block) && flag_core[block] == flag_expected, $sformatf(
                   "block %0d: flag differs from the plan", block));
    end

    // Slot-0 flips into the block behind the window
    foreach (slot0_epoch[i])
    if (slot0_flips[i] != 0 || planned_slot0.exists(slot0_epoch[i]))
      report.note($sformatf(
                  "epoch %0d: %0d slot-0 flips into the block behind the window, %s",
                  slot0_epoch[i],
                  slot0_flips[i],
                  slot0_catchup[i] ? "in catch-up" : "no catch-up"
                  ));
    foreach (planned_slot0[m]) begin
      int found;
      found = -1;
      foreach (slot0_epoch[i]) if (slot0_epoch[i] == m) found = i;
      report.check(found >= 0 && slot0_flips[found] == planned_slot0[m] &&
                       (slot0_catchup[found] || !slot0_in_catchup), $sformatf(
                   "epoch %0d: expected %0d slot-0 flips into the block behind the window%s",
                   m,
                   planned_slot0[m],
                   slot0_in_catchup ? " in catch-up" : ""
                   ));
    end
    if (planned_stored >= 0) begin
      report.note($sformatf("closing flips: %0d stored and %0d lost in the model",
                            model.acceptance.closing_stored, model.acceptance.closing_lost));
      report.check(model.acceptance.closing_stored == planned_stored, $sformatf(
                   "the model stored %0d closing flips, planned %0d",
                   model.acceptance.closing_stored, planned_stored));
      report.check(model.acceptance.closing_lost == planned_lost, $sformatf(
                   "the model lost %0d closing flips, planned %0d",
                   model.acceptance.closing_lost, planned_lost));
    end
    if (planned_applied >= 0)
      report.check(model.applied_total == planned_applied, $sformatf(
                   "the model applied %0d flips, planned %0d", model.applied_total, planned_applied));

    // Deferrals in the order planned
    if (planned_deferred.size() != 0) begin
      report.note($sformatf("deferred lanes by acceptance cycle: planned %p, core %p",
                            planned_deferred, deferred_events));
      report.check(deferred_events == planned_deferred, "deferrals differ from the plan");
    end
    if (check_no_deferral)
      report.check(deferred_dut == 0 && deferred_model == 0, $sformatf(
                   "%0d lanes deferred in the core and %0d in the model, expected none",
                   deferred_dut, deferred_model));
    if (check_unfit) begin
      report.note($sformatf(
                  "model groups that did not fit: syndrome %0d by port and %0d by depth, flip map %0d by port and %0d by depth",
                  model.acceptance.unfit_port[0],
                  model.acceptance.unfit_depth[0],
                  model.acceptance.unfit_port[1],
                  model.acceptance.unfit_depth[1]
                  ));
      report.check(model.acceptance.unfit_port[0] >= 2 && model.acceptance.unfit_depth[0] >= 1 &&
                       model.acceptance.unfit_port[1] >= 1 && model.acceptance.unfit_depth[1] >= 1,
                   "a planned acceptance case did not occur");
    end

    // Residual bits of the planned blocks
    foreach (planned_residual[block]) begin
      longint bits;
      bits = block_residual.exists(block) ? block_residual[block] : -1;
      report.check(bits == planned_residual[block], $sformatf(
                   "block %0d: %0d residual bits, planned %0d", block, bits, planned_residual[block]));
    end
    foreach (block_residual[block])
    if (block_residual[block] != 0)
      report.note($sformatf("block %0d: %0d residual bits", block, block_residual[block]));
  endfunction
