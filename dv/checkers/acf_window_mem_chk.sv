// Window memory checker

module acf_window_mem_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input logic                                         clk,
    // Reset both clears the trackers and disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic                                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                         sched_core_flush,
    // Blocks are output in order, so the model needs only the close count
    /* verilator lint_off UNUSEDSIGNAL */
    input close_event_t                                 sched_window_close,
    /* verilator lint_on UNUSEDSIGNAL */
    input fm_queue_view_t [FM_BANKS-1:0]                window_upd_fm_queue,
    // Only the control fields of the outputs are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_word_t                                     window_deframer_word,
    input rx_word_t                                     window_deframer_next_word,
    input out_read_t                                    read_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [FM_BANKS-1:0]                map_inflight,
    input logic           [FM_BANKS-1:0]                map_ram_en,
    input logic           [FM_BANKS-1:0]                map_ram_we,
    input logic           [FM_BANKS-1:0][FM_ADDR_W-1:0] map_ram_addr,
    input logic           [DL_BANKS-1:0]                delay_buffer_valid,
    input logic           [DL_BANKS-1:0]                delay_buffer_load
);

  localparam int PAIR_LIST[CATCHUP_PAIRS] = '{
      0,
      2,
      18,
      37,
      56,
      75,
      94,
      112,
      131,
      150,
      169,
      188,
      207,
      225,
      244,
      263,
      282,
      301
  };

  typedef struct {
    int first;
    bit second;
  } expected_t;

  // Queues and in-flight read-modify-writes
  for (genvar bank = 0; bank < FM_BANKS; bank++) begin : g_bank
    a_queue_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_upd_fm_queue[bank].occ <= FM_Q_COUNT_W'(FM_Q_DEPTH))
    else $error("flip-map queue %0d above its depth", bank);

    a_pop_needs_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_upd_fm_queue[bank].pop |-> window_upd_fm_queue[bank].occ != '0)
    else $error("flip-map queue %0d pops while empty", bank);

    a_one_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_upd_fm_queue[bank].pop |-> !map_inflight[bank])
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
          int used;
          longint cycle;
          start = now;
          gain  = (start - due[0] > longint'(CATCHUP_PAIRS)) ? CATCHUP_PAIRS : int'(start - due[0]);
          void'(due.pop_front());
          pair  = 0;
          used  = 0;
          cycle = start + longint'(WIN_OUT_LAT);
          while (pair < WORDS_PER_FRAME) begin
            if (used < gain && pair == PAIR_LIST[used]) begin
              expected[cycle] = '{first: pair, second: 1'b1};
              pair += 2;
              used++;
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
