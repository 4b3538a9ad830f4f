// Window memory checker

module acf_window_mem_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input logic clk,
    // Reset both clears the trackers and disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic sched_core_flush,
    // Blocks are output in order, so the model needs only the close count
    /* verilator lint_off UNUSEDSIGNAL */
    input close_event_t sched_window_close,
    /* verilator lint_on UNUSEDSIGNAL */
    input set_event_t sched_window_clear_early,
    input fm_port_t [FM_BANKS-1:0][FM_NEW_MAX-1:0] upd_window_fm_port,
    input fm_queue_state_t [FM_BANKS-1:0] window_upd_fm_state,
    // Only the control fields of the outputs are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_word_t window_deframer_word,
    input rx_word_t window_deframer_next_word,
    input out_read_t read_q,
    input cs_port_t [CS_DEPTH-1:0] upd_window_cs_port,
    input logic [CS_COUNT_W-1:0] window_upd_cs_free,
    input logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] store_flips_q1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [FM_BANKS-1:0] map_inflight,
    input logic [FM_BANKS-1:0] map_ram_en,
    input logic [FM_BANKS-1:0] map_ram_we,
    input logic [FM_BANKS-1:0][FM_ADDR_W-1:0] map_ram_addr,
    input logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0] map_tag_q1,
    input logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_forward_q1,
    input logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_ram_word,
    input logic [DL_BANKS-1:0] delay_buffer_valid,
    input logic [DL_BANKS-1:0] delay_buffer_load
);

  typedef struct {
    int first;
    bit second;
  } expected_t;

  // Take the slot clear as the flip-map banks register it
  set_event_t sched_window_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sched_window_clear <= '0;
    else sched_window_clear <= sched_window_clear_early;
  end

  // Model the flip-map queues from the ports, the reads and the port rule alone
  // The model is a testbench process, so it uses blocking assignments in order
  /* verilator lint_off BLKSEQ */
  localparam int MODEL_SLOTS = FM_Q_DEPTH + FM_NEW_MAX;

  typedef logic [FM_SEG_W-1:0] mask_t;
  typedef logic [FM_ADDR_W-1:0] addr_t;

  int    model_occ      [  FM_BANKS];
  addr_t model_addr     [  FM_BANKS] [MODEL_SLOTS];
  bit    model_inflight [  FM_BANKS];
  bit    model_wrote    [  FM_BANKS];
  addr_t model_wrote_addr[FM_BANKS];
  addr_t model_rmw_addr [  FM_BANKS];
  mask_t model_word     [  FM_BANKS] [   FM_WORDS];
  bit    expect_valid   [PAIR_SLOTS];
  mask_t expect_flips   [PAIR_SLOTS] [FM_SEGMENTS];
  int    expect_pair    [PAIR_SLOTS];

  // Closing store entries and the bits the last read should take from them
  cs_port_t store_model[$];
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] expect_store;
  bit expect_store_valid;
  int cover_stored;

  // Output reads that needed forwarding, for the testbench to require
  int    cover_words;
  int    cover_queued;
  int    cover_repeated;
  int    cover_inflight;

  // Find the word each bank serves to the output read
  function automatic bit out_read_of(input int bank, output addr_t addr);
    out_pair_t pair[PAIR_SLOTS];
    pair[0] = read_q.first;
    pair[1] = read_q.second;
    addr = '0;
    if (!read_q.valid) return 1'b0;
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      if (pair[slot].valid && int'(pair[slot].row) == bank / FM_COLS) begin
        addr = pair[slot].addr;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cover_words    = 0;
      cover_queued   = 0;
      cover_repeated = 0;
      cover_inflight = 0;
      foreach (model_occ[bank]) begin
        model_occ[bank] = 0;
        model_inflight[bank] = 1'b0;
        model_wrote[bank] = 1'b0;
        foreach (model_word[bank][word]) model_word[bank][word] = '0;
      end
      expect_valid = '{default: 1'b0};
      store_model.delete();
      expect_store_valid = 1'b0;
      cover_stored = 0;
    end else begin
      // Compare the store's bits of the last read, then its free count
      if (expect_store_valid) begin
        a_store_flips :
        assert (store_flips_q1 == expect_store)
        else $error("closing store bits of the last read differ from its entries");
      end
      expect_store_valid = 1'b0;
      a_store_free :
      assert (int'(window_upd_cs_free) == CS_DEPTH - store_model.size())
      else
        $error("closing store shows %0d free entries, %0d expected", window_upd_cs_free,
               CS_DEPTH - store_model.size());

      // Take the entries of the row pairs read, each once
      if (read_q.valid) begin
        for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
          for (int segment = 0; segment < FM_SEGMENTS; segment++) expect_store[slot][segment] = '0;
          if (slot == 0 || read_q.second.valid) begin
            int pair;
            int addr;
            pair = int'(read_q.first.pair) + slot;
            addr = int'(read_q.block_slot) * FM_WORDS_PER_BLOCK + pair / FM_ROWS;
            for (int e = store_model.size() - 1; e >= 0; e--) begin
              if (int'(store_model[e].addr) == addr && int'(store_model[e].row) == pair % FM_ROWS)
              begin
                int segment;
                segment = (int'(store_model[e].col) - pair % FM_COLS + FM_COLS) % FM_COLS;
                expect_store[slot][segment][store_model[e].bit_index] ^= 1'b1;
                store_model.delete(e);
                cover_stored++;
              end
            end
          end
        end
        expect_store_valid = !sched_core_flush;
      end
      if (sched_core_flush) store_model.delete();
      else
        for (int rank = 0; rank < CS_DEPTH; rank++)
          if (upd_window_cs_port[rank].valid) begin
            a_store_slot :
            assert (int'(upd_window_cs_port[rank].block_slot)
                    == int'(upd_window_cs_port[rank].addr) / FM_WORDS_PER_BLOCK)
            else
              $error("stored flip of rank %0d names block slot %0d for flip-map address %0d", rank,
                     upd_window_cs_port[rank].block_slot, upd_window_cs_port[rank].addr);
            store_model.push_back(upd_window_cs_port[rank]);
          end
      a_store_depth :
      assert (store_model.size() <= CS_DEPTH)
      else $error("closing store would hold %0d entries", store_model.size());

      // Compare the merged flips of the last read with the model words
      for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
        if (expect_valid[slot]) begin
          for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
            mask_t flips;
            flips = (map_tag_q1[slot][segment] ? map_ram_word[slot][segment] : '0)
                ^ map_forward_q1[slot][segment];
            a_merge_flips :
            assert (flips == expect_flips[slot][segment])
            else
              $error(
                  "row pair %0d segment %0d: merged flips differ from the requested ones in %0d bits",
                  expect_pair[slot],
                  segment,
                  $countones(
                      flips ^ expect_flips[slot][segment]
                  )
              );
          end
        end
        expect_valid[slot] = 1'b0;
      end

      // Take the words of this read before any update of the cycle
      if (read_q.valid) begin
        for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
          int pair;
          int addr;
          if (slot == 0 || read_q.second.valid) begin
            pair = (slot == 0) ? int'(read_q.first.pair) : int'(read_q.first.pair) + 1;
            addr = int'(read_q.block_slot) * FM_WORDS_PER_BLOCK + pair / FM_ROWS;
            expect_valid[slot] = !sched_core_flush;
            expect_pair[slot] = pair;
            for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
              int bank;
              bank = (pair % FM_ROWS) * FM_COLS + (segment + pair) % FM_COLS;
              expect_flips[slot][segment] = model_word[bank][addr];
              if (model_word[bank][addr] != '0) cover_words++;
            end
          end
        end
      end

      for (int bank = 0; bank < FM_BANKS; bank++) begin
        bit    out_read;
        addr_t out_addr;
        bit    pop;
        bit    write;
        bit    merged;
        int    staying;
        int    appends;
        out_read = out_read_of(bank, out_addr);
        pop      = model_occ[bank] != 0 && !model_inflight[bank] && !out_read;
        write    = model_inflight[bank] && !out_read;
        staying  = model_occ[bank] - int'(pop);

        // Count the forwarding cases of this read
        if (out_read) begin
          int queued_hits;
          queued_hits = 0;
          for (int e = 0; e < model_occ[bank]; e++) begin
            if (model_addr[bank][e] == out_addr) queued_hits++;
          end
          if (queued_hits >= 1) cover_queued++;
          if (queued_hits >= 2) cover_repeated++;
          if (model_inflight[bank] && model_rmw_addr[bank] == out_addr) cover_inflight++;

          // Name the forwarding cases of the test plan
          c_forward_queued :
          cover (queued_hits >= 1);
          c_forward_two_entries :
          cover (queued_hits >= 2);
          c_forward_inflight :
          cover (model_inflight[bank] && model_rmw_addr[bank] == out_addr);
          c_written_just_before :
          cover (model_wrote[bank] && model_wrote_addr[bank] == out_addr);
        end

        // Queue state shown to acceptance
        a_queue_occ :
        assert (int'(window_upd_fm_state[bank].occ) == model_occ[bank])
        else
          $error(
              "flip-map queue %0d shows %0d entries, %0d queued",
              bank,
              window_upd_fm_state[bank].occ,
              model_occ[bank]
          );

        a_queue_pop :
        assert (window_upd_fm_state[bank].pop == pop)
        else $error("flip-map queue %0d pop %b against the port rule", bank, !pop);

        if (model_occ[bank] != 0) begin
          a_queue_tail :
          assert (window_upd_fm_state[bank].tail_addr == model_addr[bank][model_occ[bank]-1])
          else
            $error(
                "flip-map queue %0d tail address %0d, newest entry %0d",
                bank,
                window_upd_fm_state[bank].tail_addr,
                model_addr[bank][model_occ[bank]-1]
            );
        end

        // Port use of the read-modify-write
        a_rmw_write :
        assert (map_ram_we[bank] == write
                && (!write || map_ram_en[bank] && map_ram_addr[bank] == model_rmw_addr[bank]))
        else
          $error("flip-map bank %0d write %b, port rule gives %b", bank, map_ram_we[bank], write);

        if (pop) begin
          a_rmw_read :
          assert (map_ram_en[bank] && !map_ram_we[bank] && map_ram_addr[bank] == model_addr[bank][0])
          else $error("flip-map bank %0d does not read its head word", bank);
        end

        // Requests of acceptance
        appends = 0;
        merged  = 1'b0;
        for (int port = 0; port < FM_NEW_MAX; port++) begin
          fm_port_t request;
          request = upd_window_fm_port[bank][port];

          // Name the tail-merge cases of the test plan
          c_merge_popping :
          cover (request.valid && request.merge && pop && model_occ[bank] >= 2);
          c_tail_append_popping :
          cover (request.valid && !request.merge && pop && model_occ[bank] == 1
                 && request.addr == model_addr[bank][0]);
          c_merge_below_append :
          cover (request.valid && !request.merge && merged);
          if (request.valid && request.merge) merged = 1'b1;

          if (request.valid && request.merge) begin
            a_merge_tail :
            assert (staying >= 1 && request.addr == model_addr[bank][model_occ[bank]-1])
            else
              $error(
                  "flip-map queue %0d merges port %0d (word %0d) with %0d entries staying, tail word %0d",
                  bank,
                  port,
                  request.addr,
                  staying,
                  model_addr[bank][model_occ[bank]-1]
              );
          end
          if (request.valid && !request.merge) appends++;
        end

        a_queue_depth :
        assert (staying + appends <= FM_Q_DEPTH)
        else $error("flip-map queue %0d would hold %0d entries", bank, staying + appends);

        if (sched_core_flush) begin
          model_occ[bank] = 0;
          model_inflight[bank] = 1'b0;
          model_wrote[bank] = 1'b0;
        end else begin
          // Retire the write and start the next one
          model_wrote[bank] = write;
          if (write) model_wrote_addr[bank] = model_rmw_addr[bank];
          if (write) model_inflight[bank] = 1'b0;
          if (pop) begin
            model_inflight[bank] = 1'b1;
            model_rmw_addr[bank] = model_addr[bank][0];
            for (int e = 1; e < MODEL_SLOTS; e++) begin
              model_addr[bank][e-1] = model_addr[bank][e];
            end
            model_occ[bank]--;
          end

          // Append in rank order, merges leave the addresses as they are
          for (int port = 0; port < FM_NEW_MAX; port++) begin
            fm_port_t request;
            request = upd_window_fm_port[bank][port];
            if (request.valid && !request.merge && model_occ[bank] < MODEL_SLOTS) begin
              model_addr[bank][model_occ[bank]] = request.addr;
              model_occ[bank]++;
            end
          end
        end
      end

      // Keep the requested flips of every word, cleared with its block slot
      if (sched_core_flush) begin
        foreach (model_word[bank, word]) model_word[bank][word] = '0;
      end else begin
        if (sched_window_clear.valid) begin
          for (int bank = 0; bank < FM_BANKS; bank++) begin
            for (int word = 0; word < FM_WORDS_PER_BLOCK; word++) begin
              model_word[bank][int'(sched_window_clear.index)*FM_WORDS_PER_BLOCK+word] = '0;
            end
          end
        end
        for (int bank = 0; bank < FM_BANKS; bank++) begin
          for (int port = 0; port < FM_NEW_MAX; port++) begin
            if (upd_window_fm_port[bank][port].valid) begin
              model_word[bank][upd_window_fm_port[bank][port].addr] ^=
                  upd_window_fm_port[bank][port].mask;
            end
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // One read-modify-write in flight, and a write only for it
  for (genvar bank = 0; bank < FM_BANKS; bank++) begin : g_bank
    a_one_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_upd_fm_state[bank].pop |-> !map_inflight[bank])
    else $error("flip-map bank %0d starts a second read-modify-write", bank);

    a_write_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        map_ram_en[bank] && map_ram_we[bank] |-> map_inflight[bank])
    else $error("flip-map bank %0d writes with nothing in flight", bank);
  end

  // Every output read gets its five banks with the right address
  always_ff @(posedge clk) begin
    if (rst_n && read_q.valid) begin
      for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
        int pair;
        int row;
        int addr;
        if (slot == 0 || read_q.second.valid) begin
          pair = (slot == 0) ? int'(read_q.first.pair) : int'(read_q.first.pair) + 1;
          row  = pair % FM_ROWS;
          addr = int'(read_q.block_slot) * FM_WORDS_PER_BLOCK + pair / FM_ROWS;
          for (int col = 0; col < FM_COLS; col++) begin
            int bank;
            bank = row * FM_COLS + col;
            a_out_bank :
            assert (map_ram_en[bank] && !map_ram_we[bank] && int'(map_ram_addr[bank]) == addr)
            else $error("output read of row pair %0d lost bank %0d", pair, bank);
          end
        end
      end
    end
  end

  // Delay-line write buffers
  for (genvar bank = 0; bank < DL_BANKS; bank++) begin : g_delay
    logic bank_read;
    assign bank_read = read_q.dl_read && read_q.dl_entry[0] == 1'(bank);

    a_one_buffered :
    assert property (@(posedge clk) disable iff (!rst_n)
        delay_buffer_load[bank] |-> !delay_buffer_valid[bank] || !bank_read)
    else $error("delay-line bank %0d write buffer overflows", bank);
  end

  // Row pairs of each block leave in order
  int next_pair;

  always_ff @(posedge clk) begin
    if (!rst_n || sched_core_flush) begin
      next_pair <= 0;
    end else begin
      if (next_pair != 0) begin
        a_no_gap :
        assert (window_deframer_word.valid)
        else $error("output stops inside a frame before row pair %0d", next_pair);
      end
      if (window_deframer_word.valid) begin
        a_in_order :
        assert (int'(window_deframer_word.word) == next_pair
                && window_deframer_word.sof == (next_pair == 0))
        else $error("row pair %0d out, %0d expected", window_deframer_word.word, next_pair);
        if (window_deframer_next_word.valid) begin
          a_next_in_order :
          assert (int'(window_deframer_next_word.word) == next_pair + 1
                  && !window_deframer_next_word.sof)
          else
            $error(
                "second row pair %0d out, %0d expected",
                window_deframer_next_word.word,
                next_pair + 1
            );
        end
        next_pair <= (next_pair + (window_deframer_next_word.valid ? 2 : 1)) % WORDS_PER_FRAME;
      end else begin
        a_next_alone :
        assert (!window_deframer_next_word.valid)
        else $error("second output port valid without the first");
      end
    end
  end

  // Model the output timing from the close events alone
  // The model is a testbench process, so it uses blocking assignments in order
  /* verilator lint_off BLKSEQ */
  longint now;
  longint busy_until;
  longint due[$];
  expected_t expected[longint];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now = 0;
      busy_until = 0;
      due.delete();
      expected.delete();
    end else begin
      if (expected.exists(now)) begin
        a_recurrence :
        assert (window_deframer_word.valid
                && int'(window_deframer_word.word) == expected[now].first
                && window_deframer_next_word.valid == expected[now].second)
        else
          $error(
              "output at cycle %0d is not row pair %0d of the recurrence", now, expected[now].first
          );
        expected.delete(now);
      end else begin
        a_recurrence_idle :
        assert (!window_deframer_word.valid)
        else $error("output at cycle %0d where the recurrence has none", now);
      end

      if (sched_core_flush) begin
        busy_until = 0;
        due.delete();
        expected.delete();
      end else begin
        if (due.size() > 0 && due[0] <= now && now >= busy_until) begin
          longint start;
          int gain;
          int pair;
          longint cycle;
          start = now;
          gain  = (start - due[0] > longint'(CATCHUP_PAIRS)) ? CATCHUP_PAIRS : int'(start - due[0]);
          void'(due.pop_front());
          pair  = 0;
          cycle = start + longint'(WIN_OUT_LAT);
          while (pair < WORDS_PER_FRAME) begin
            if (acf_rx_model_pkg::catchup_doubles(pair, gain)) begin
              expected[cycle] = '{first: pair, second: 1'b1};
              pair += 2;
            end else begin
              expected[cycle] = '{first: pair, second: 1'b0};
              pair++;
            end
            cycle++;
          end
          busy_until = start + longint'(WORDS_PER_FRAME) - longint'(gain);
        end
        if (sched_window_close.valid) begin
          for (int i = 0; i < int'(sched_window_close.count); i++) due.push_back(now + 1);
        end
      end
      now = now + 1;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
