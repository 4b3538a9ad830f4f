// Top-level receive environment

package acf_tb_rx_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_model_pkg::*;
  import acf_rx_model_pkg::*;
  import acf_tb_pkg::*;

  // Receive registers
  localparam logic [11:0] REG_CORR_ZEROS = 12'h034;
  localparam logic [11:0] REG_UNCORR = 12'h038;
  localparam logic [11:0] REG_DEFERRED = 12'h03C;
  localparam logic [11:0] REG_LOF_EVENTS = 12'h044;
  localparam logic [11:0] REG_GCC_DROP = 12'h048;
  localparam logic [11:0] REG_BEI_ACC = 12'h04C;
  localparam int CTRL_RX_SRST = 1;
  localparam int LINE_PRBS_CHK = 1;
  localparam int STATUS_IN_FRAME = 2;
  localparam int STATUS_LOF = 3;
  localparam logic [31:0] ALIGN_CFG_RESET = 32'h0004_0208;

  // Deframer and client adapter, two cycles each
  localparam int BACK_END_LAT = 4;
  // The deframer starts a frame, and the receive shadows load, two cycles after row pair 0
  // leaves the window
  localparam int RX_BOUNDARY_LAT = 2;
  localparam int PORT_LAT_BASE = 46 + ALIGN_LAT + int'(GEN_LAT) + BACK_END_LAT;
  localparam int PORT_LAT_LIMIT = 64;
  localparam int MARKER_GOOD_CHUNKS = 8;
  localparam int RX_RING = 8;
  // First read that shows a receive counter event, in cycles after the model cycle of the
  // event (interface specification, section Counter and interrupt timing). The model steps
  // sit at D(f, k) for the decoder output, at L(m) for loss of frame, at D(f, 0) for BEI, at
  // the write cycle for a GCC drop and at the line word for the PRBS checker.
  localparam int SHOW_CORR = 1;
  localparam int SHOW_FRAME_END = 1;
  localparam int SHOW_DEFERRED = 2;
  localparam int SHOW_LOF = 6;
  localparam int SHOW_GCC_DROP = 2;
  localparam int SHOW_BEI = RX_BOUNDARY_LAT + 3;
  localparam int SHOW_PRBS = 5;
  // STATUS.IN_FRAME changes in L(m) + 5, STATUS.LOMF in B(f) + 2
  localparam int IN_FRAME_LAT = 5;
  localparam int LOMF_STATUS_LAT = 2;
  // The model gives the deferred lanes of an acceptance cycle in the cycle after it
  localparam int MODEL_DEFERRED_LAG = 1;
  localparam int NO_DELAY = -1000;
  localparam int REPORT_LIMIT = 8;
  localparam int RESIDUAL_BITS_MAX = CLIENT_W / 4;

  // Error ratio by scenario code
  function automatic real ratio_of(int code);
    case (code)
      1: return 1.0e-4;
      2: return 1.0e-3;
      3: return 2.0e-3;
      default: return 0.0;
    endcase
  endfunction

  function automatic int w_of(logic [31:0] rx_cfg);
    int w;
    w = int'(rx_cfg[2:0]);
    if (w < int'(W_MIN)) return int'(W_MIN);
    if (w > int'(W_MAX)) return int'(W_MAX);
    return w;
  endfunction

  // Line bit of an information bit of a row pair
  function automatic int line_bit_of(int info_bit);
    return info_bit < int'(ROW_INFO_W) ? info_bit : int'(ROW_W) + info_bit - int'(ROW_INFO_W);
  endfunction

  // Receive latency of a slot at the ports in steady state
  function automatic int port_latency(int w, int slot, int offset);
    int first;
    int last;
    int spill;
    first = OH_BITS + CLIENT_W * slot;
    last  = first + CLIENT_W - 1;
    spill = (offset + line_bit_of(first % int'(INFO_W))) / int'(LINE_W);
    return 320 * w + PORT_LAT_BASE + (last / int'(INFO_W) - first / int'(INFO_W)) - spill;
  endfunction

  typedef struct {
    int frame_counter;
    int row;
    int column;
    int length;
  } row_burst_t;

  typedef struct {
    longint cycle;
    longint amount;
  } count_step_t;

  typedef struct {
    longint cycle;
    logic [7:0] data;
    int group;
    int lock;
  } gcc_expect_t;

  // Core flush in the model, placed in its epoch
  typedef struct {
    longint cycle;
    bit srst;
    int epoch;
    int phase;
    int w;
  } core_flush_t;

  // Scenario of one step of an end-to-end run
  class acf_tb_scenario;
    rand int w;
    rand int chan;
    rand int ratio_code;
    rand int burst_length;
    rand int burst_row;
    rand int burst_column;
    rand int burst_blocks;
    rand int offset;
    rand int valid_percent;
    rand int gcc_valid_percent;
    rand int gcc_ready_percent;
    rand bit gcc_overflow;
    rand int frames;
    int step;
    // Highest GCC input of the steps drawn so far, whose bytes can still be on their way to
    // the receive GCC FIFO when a later step starts
    int gcc_carried_percent;
    bit gcc_overflowed;
    acf_tb_random payload;
    logic [31:0] client_seed;
    logic [31:0] gcc_seed;
    logic [31:0] sink_seed;

    constraint c_window {w inside {[W_MIN : W_MAX]};}
    constraint c_chan {chan inside {CHAN_1X400, CHAN_2X200, CHAN_4X100};}
    constraint c_ratio {ratio_code inside {[0 : 3]};}
    constraint c_burst {
      burst_length inside {0, 16, 96, 640};
      burst_row inside {[0 : ROW_W - 1]};
      burst_column inside {[0 : ROW_W - 1]};
      burst_column + burst_length <= ROW_W;
      burst_blocks inside {[0 : 3]};
      (burst_length == 0) -> burst_blocks == 0;
      (burst_length != 0) -> burst_blocks != 0;
      (burst_length != 0) -> ratio_code == 0;
    }
    constraint c_offset {offset inside {[0 : LINE_W - 1]};}
    constraint c_gaps {valid_percent inside {[60 : 100]};}
    constraint c_gcc {
      gcc_valid_percent inside {[0 : 100]};
      gcc_ready_percent inside {[10 : 100]};
      !gcc_overflow -> gcc_ready_percent >= ((gcc_valid_percent < 80) ? gcc_valid_percent : 80) + 12;
      gcc_overflow -> gcc_ready_percent + 30 <= gcc_valid_percent;
    }
    // Keep m_gcc fast enough for the GCC input of the earlier steps as well, because their
    // bytes reach the FIFO more than W frames after they were sent
    constraint c_gcc_carried {
      !gcc_overflow -> gcc_ready_percent >= ((gcc_carried_percent < 80) ? gcc_carried_percent : 80) + 12;
    }
    constraint c_frames {frames inside {[3 : 6]};}

    covergroup scenario_cg;
      coverpoint w {bins window[] = {[2 : 6]};}
      coverpoint chan {bins mode[] = {[0 : 2]};}
      coverpoint ratio_code {bins ratio[] = {[0 : 3]};}
      coverpoint burst_length {bins length[] = {0, 16, 96, 640};}
      coverpoint gcc_overflow;
      coverpoint valid_percent {
        bins gappy = {[60 : 89]}; bins dense = {[90 : 99]}; bins full = {100};
      }
      coverpoint gcc_ready_percent {
        bins slow = {[10 : 49]}; bins middle = {[50 : 89]}; bins fast = {[90 : 100]};
      }
      window_ratio: cross w, ratio_code;
      window_burst: cross w, burst_length;
    endgroup

    function new(int seed);
      payload = new(seed * 13 + 5);
      step = 0;
      gcc_carried_percent = 0;
      gcc_overflowed = 1'b0;
      scenario_cg = new();
      this.srandom(seed);
    endfunction

    // Draw the payload seeds of the step
    function void post_randomize();
      client_seed = payload.next();
      gcc_seed = payload.next();
      sink_seed = payload.next();
      carry_gcc();
      if (gcc_overflow) gcc_overflowed = 1'b1;
      step++;
      scenario_cg.sample();
    endfunction

    // Keep the GCC input of this step for the sink rates of the steps after it
    virtual function void carry_gcc();
      if (gcc_valid_percent > gcc_carried_percent) gcc_carried_percent = gcc_valid_percent;
    endfunction

    function string describe();
      return $sformatf(
          "step %0d: W %0d, chan %0d, ratio %.0e, burst %0d x %0d at row %0d column %0d, offset %0d, tvalid %0d%%, GCC %0d%% in %0d%% out",
          step, w, chan, ratio_of(ratio_code), burst_blocks, burst_length, burst_row,
          burst_column, offset, valid_percent, gcc_valid_percent, gcc_ready_percent);
    endfunction
  endclass

  localparam int PRE_FEC_INNER_MAX = 9;

  // Single flips of one PRE_FEC run, one in each end frame and a drawn number between.
  // The frame field of each flip counts from the first frame of the run.
  class acf_tb_pre_fec_run;
    rand int inner_flips;
    rand int first_row;
    rand int last_row;
    int avoid_total;
    int run_frames;
    row_burst_t flips[$];
    acf_tb_random payload;

    constraint c_inner {inner_flips inside {[1 : PRE_FEC_INNER_MAX]};}
    // Keep row 0 clean, because it holds the marker that the aligner judges
    constraint c_ends {
      first_row inside {[1 : 3]};
      last_row inside {[ROW_W - 2 : ROW_W - 1]};
    }
    constraint c_differ {inner_flips + 2 != avoid_total;}

    function new(int seed, int frames);
      payload = new(seed * 29 + 3);
      avoid_total = 0;
      run_frames = frames;
      this.srandom(seed);
    endfunction

    function void post_randomize();
      flips.delete();
      flips.push_back('{frame_counter: 0, row: first_row, column: payload.below(ROW_INFO_W),
                        length: 1});
      for (int i = 0; i < inner_flips; i++)
        flips.push_back('{frame_counter: 1 + payload.below(run_frames - 2),
                          row: 1 + payload.below(ROW_W - 1), column: payload.below(ROW_INFO_W),
                          length: 1});
      flips.push_back('{frame_counter: run_frames - 1, row: last_row,
                        column: payload.below(ROW_INFO_W), length: 1});
    endfunction

    function int total();
      return flips.size();
    endfunction
  endclass

  // One PRBS_CHK_EN window written while the receive shadow loads in every cycle
  class acf_tb_held_window;
    rand int lead;
    rand int span;

    // A span of two cycles puts the two writes back to back on APB
    constraint c_lead {lead inside {[6 : 40]};}
    constraint c_span {span inside {[2 : 30]};}

    function new(int seed);
      this.srandom(seed);
    endfunction
  endclass

  // Port-level line loopback through the channel model
  class acf_line_channel;
    tb_vif_t vif;
    acf_channel channel;
    acf_tb_random random;
    acf_tx_model tx;
    bit random_source;
    bit keep_words;
    int marker_flips;
    int marker_cycles[$];
    line_t tx_seen[int];
    line_t rx_sent[int];
    line_t rx_ring[RX_RING];
    line_t replay[$];
    row_burst_t bursts[$];
    int burst_bits;
    int frame_counter;
    int frame_word;
    int frame_start[int];
    int frame_offset[int];
    int counter_at[int];

    function new(tb_vif_t vif_in, acf_tx_model tx_model, int seed);
      vif = vif_in;
      tx = tx_model;
      channel = new(seed, 0, 0.0);
      random = new(seed * 4 + 7);
      random_source = 1'b0;
      keep_words = 1'b0;
      marker_flips = 0;
      burst_bits = 0;
      frame_counter = -1;
      frame_word = 0;
    endfunction

    function void set_error_ratio(real ratio);
      channel.ratio = ratio;
      channel.next_error = channel.sent_bits + channel.draw_gap() - 1;
    endfunction

    function void add_row_burst(int counter, int row, int column, int length);
      bursts.push_back('{frame_counter: counter, row: row, column: column, length: length});
    endfunction

    // Follow the transmit frames by their markers
    function void track_frame(line_t sent, int cycle);
      if (sent[OH_MARKER_W-1:0] == MARKER) begin
        logic [OH_FC_W-1:0] counter;
        counter = sent[OH_FC_LSB+:OH_FC_W] ^ tx.scramble_mask[0][OH_FC_LSB+:OH_FC_W];
        frame_counter = int'(counter);
        frame_word = 0;
        frame_start[frame_counter] = cycle;
        frame_offset[frame_counter] = channel.offset;
        counter_at[cycle] = frame_counter;
        marker_cycles.push_back(cycle);
      end else if (frame_counter >= 0) begin
        frame_word++;
        if (frame_word >= FRAME_WORDS) frame_counter = -1;
      end
    endfunction

    // Flip the bursts that fall on this word
    function line_t apply_bursts(line_t sent);
      if (frame_counter < 0) return sent;
      foreach (bursts[i]) begin
        int base;
        if (bursts[i].frame_counter != frame_counter || bursts[i].row / 2 != frame_word) continue;
        base = int'(ROW_W) * (bursts[i].row % 2);
        for (int c = bursts[i].column; c < bursts[i].column + bursts[i].length && c < ROW_W; c++) begin
          sent[base+c] ^= 1'b1;
          burst_bits++;
        end
      end
      return sent;
    endfunction

    task run();
      forever begin
        line_t sent;
        line_t received;
        int cycle;
        @(negedge vif.clk);
        cycle = vif.cycle;
        sent  = vif.tx_line_data;

        // Send recorded words in place of the transmitter while any are queued
        if (replay.size() != 0) sent = replay.pop_front();
        if (keep_words) tx_seen[cycle] = sent;
        track_frame(sent, cycle);
        if (random_source) begin
          received = random.word();
        end else begin
          // Damage every marker with a burst
          if (marker_flips > 0 && sent[OH_MARKER_W-1:0] == MARKER) begin
            int first;
            first = channel.random.below(OH_MARKER_W - marker_flips + 1);
            for (int i = 0; i < marker_flips; i++) sent[first+i] ^= 1'b1;
          end
          sent = apply_bursts(sent);

          // Add random bit errors
          while (channel.next_error < channel.sent_bits + LINE_W) begin
            sent[int'(channel.next_error-channel.sent_bits)] ^= 1'b1;
            channel.errors++;
            channel.next_error += channel.draw_gap();
          end
          channel.sent_bits += LINE_W;
          received = channel.receive(sent);
        end
        vif.rx_line_data = received;
        rx_ring[cycle%RX_RING] = received;
        if (keep_words) rx_sent[cycle] = received;
      end
    endtask

    function line_t rx_at(longint cycle);
      return rx_ring[cycle%RX_RING];
    endfunction
  endclass

  // Frame aligner as the interface specification gives it
  class acf_align_model;
    align_state_e state;
    int offset;
    longint next_marker;
    int good;
    int bad;
    int limit;
    int n_lock;
    int n_loss;
    longint block_start[$];
    bit block_primer[$];
    count_step_t lof_events[$];
    longint sync_cycles[$];

    function new();
      restart();
    endfunction

    function void restart();
      state = ALIGN_HUNT;
      block_start.delete();
      block_primer.delete();
      good = 0;
      bad = 0;
    endfunction

    function void configure(logic [31:0] align_cfg);
      limit  = int'(align_cfg[3:0]) > 8 ? 8 : int'(align_cfg[3:0]);
      n_lock = int'(align_cfg[11:8]) < 2 ? 2 : int'(align_cfg[11:8]);
      n_loss = int'(align_cfg[19:16]) == 0 ? 1 : int'(align_cfg[19:16]);
    endfunction

    function bit in_frame();
      return state == ALIGN_SYNC || state == ALIGN_LOSS;
    endfunction

    static function logic [OH_MARKER_W-1:0] candidate(line_t first, line_t second, int at);
      logic [2*LINE_W-1:0] joined;
      joined = {second, first};
      return joined[at+:OH_MARKER_W];
    endfunction

    // Lowest offset with enough exact chunks, checked against the limit
    function int search(line_t first, line_t second);
      for (int at = 0; at < LINE_W; at++) begin
        logic [OH_MARKER_W-1:0] value;
        int exact;
        value = candidate(first, second, at) ^ MARKER;
        exact = 0;
        for (int k = 0; k < MARKER_CHUNKS; k++) if (value[MARKER_CHUNK_W*k+:MARKER_CHUNK_W] == '0) exact++;
        if (exact < MARKER_GOOD_CHUNKS) continue;
        return $countones(value) <= limit ? at : -1;
      end
      return -1;
    endfunction

    function void open_block(longint first, bit primer);
      block_start.push_back(first);
      block_primer.push_back(primer);
    endfunction

    function void leave_frame(longint cycle);
      state = ALIGN_HUNT;
      lof_events.push_back('{cycle: cycle, amount: 1});
    endfunction

    // Judge the marker of the word before this cycle, then give the aligned pair
    function void step(longint cycle, acf_line_channel line, bit srst, output line_word_t pair,
                       output bit primer);
      line_t older;
      line_t newer;
      pair = '0;
      primer = 1'b0;
      if (srst) begin
        restart();
        return;
      end
      older = line.rx_at(cycle - 1);
      newer = line.rx_at(cycle);
      if (state == ALIGN_HUNT) begin
        int found;
        found = search(older, newer);
        if (found >= 0) begin
          offset = found;
          good = 1;
          state = ALIGN_PRESYNC;
          next_marker = cycle - 1 + FRAME_WORDS;
        end
      end else if (cycle - 1 == next_marker) begin
        bit hit;
        hit = $countones(candidate(older, newer, offset) ^ MARKER) <= limit;
        next_marker += FRAME_WORDS;
        case (state)
          ALIGN_PRESYNC: begin
            if (!hit) begin
              state = ALIGN_HUNT;
            end else begin
              good++;
              if (good >= n_lock) begin
                state = ALIGN_SYNC;
                sync_cycles.push_back(cycle - 1);
                open_block(cycle - 1, 1'b1);
              end
            end
          end
          ALIGN_SYNC: begin
            if (hit) begin
              open_block(cycle - 1, 1'b0);
            end else if (n_loss == 1) begin
              leave_frame(cycle - 1);
            end else begin
              state = ALIGN_LOSS;
              bad = 1;
              open_block(cycle - 1, 1'b0);
            end
          end
          default: begin
            if (hit) begin
              state = ALIGN_SYNC;
              open_block(cycle - 1, 1'b0);
            end else begin
              bad++;
              if (bad >= n_loss) leave_frame(cycle - 1);
              else open_block(cycle - 1, 1'b0);
            end
          end
        endcase
      end

      // Row pair of the open block
      while (block_start.size() != 0 && cycle - ALIGN_LAT >= block_start[0] + FRAME_WORDS) begin
        void'(block_start.pop_front());
        void'(block_primer.pop_front());
      end
      if (block_start.size() != 0 && cycle - ALIGN_LAT >= block_start[0]) begin
        longint k;
        k = cycle - ALIGN_LAT - block_start[0];
        pair.valid = 1'b1;
        pair.sof = k == 0;
        pair.word = WORD_IDX_W'(k);
        pair.data = pair_data(line.rx_at(cycle - ALIGN_LAT), line.rx_at(cycle - ALIGN_LAT + 1));
        primer = block_primer[0];
      end
    endfunction

    function line_t pair_data(line_t first, line_t second);
      logic [2*LINE_W-1:0] joined;
      joined = {second, first} >> offset;
      return joined[LINE_W-1:0];
    endfunction
  endclass

  // Receive model fed from the line, cycle by cycle
  class acf_rx_predictor;
    acf_rx_model model;
    acf_align_model aligner;
    acf_tb_report report;
    logic [31:0] rx_shadow;
    logic [31:0] align_shadow;
    bit started;
    bit srst_before;
    client_record_t clients[$];
    client_record_t history[$];
    bit keep_history;
    // Receive start and offset of every block, by lock and block number, by which its words
    // are timed. The frame counter is no key, because TX_SRST reuses it and receive bypass
    // can leave line errors in it.
    longint block_rx_start[longint];
    int block_offset[longint];
    // Output frames in receive bypass whose counter breaks the sequence, by lock and block
    bit bypass_out_of_sequence[longint];
    // Delivered words for which the last transmit frame with their counter is another frame
    int counter_lookup_misses;
    // Loss of multiframe at the receive boundary of the frame that decides it
    count_step_t lomf_changes[$];
    // STATUS.LOMF by the cycle of each change: B(f) + 2 for a frame that decides it, the
    // cycle of a new lock or reset that clears it
    count_step_t lomf_status[$];
    longint last_cycle;
    bit lomf_now;
    gcc_expect_t gcc[$];
    logic [7:0] gcc_all[$];
    int gcc_groups;
    int open_group;
    // Byte held on m_gcc since the CTRL write that set RX_SRST, as the scoreboard saw it, and
    // the last group emptied by a reset
    bit gcc_held;
    int gcc_fresh_group;
    longint gcc_emptied_at;
    count_step_t corr_ones[$];
    count_step_t corr_zeros[$];
    count_step_t uncorr[$];
    count_step_t deferred[$];
    count_step_t frames_out[$];
    count_step_t bei[$];
    longint frame_starts[$];
    longint boundaries[$];
    longint boundary_due;
    longint frame_ends[$];
    longint uncorr_frames;
    longint corrected_bits;
    int highest_w;
    core_flush_t core_flushes[$];
    // Cycle c of the CTRL write that set RX_SRST, until the model has stepped c + 1
    longint srst_written;

    function new(acf_bch code, acf_tx_model tx, acf_tb_report report_in);
      model = new(code, tx);
      model.core.keep_records = 0;
      model.deframer.client_latency = BACK_END_LAT;
      aligner = new();
      report = report_in;
      rx_shadow = 32'd6;
      align_shadow = ALIGN_CFG_RESET;
      started = 1'b0;
      srst_before = 1'b0;
      lomf_now = 1'b0;
      counter_lookup_misses = 0;
      keep_history = 1'b0;
      gcc_groups = 0;
      open_group = 0;
      gcc_held = 1'b0;
      gcc_fresh_group = 0;
      gcc_emptied_at = -1;
      uncorr_frames = 0;
      corrected_bits = 0;
      highest_w = 0;
      boundary_due = -1;
      last_cycle = -1;
      srst_written = -1;
    endfunction

    // Keep the count of a step only if its increment cycle, the cycle before the first read
    // that shows it, is no later than the last one counted. A step that is not counted keeps
    // its cycle with amount zero, because the model event itself still happened.
    static function void drop_uncounted(ref count_step_t steps[$], input int show,
                                        input longint last_counted);
      for (int i = steps.size() - 1; i >= 0; i--) begin
        if (steps[i].cycle + show - 1 <= last_counted) break;
        steps[i].amount = 0;
      end
    endfunction

    // Apply the increment-cycle rule of RX_SRST once the model has stepped c + 1. The PRBS
    // checker is not part of the receive model and keeps counting.
    function void drop_after_srst(longint cycle);
      drop_uncounted(corr_ones, SHOW_CORR, cycle);
      drop_uncounted(corr_zeros, SHOW_CORR, cycle);
      drop_uncounted(uncorr, SHOW_FRAME_END, cycle);
      drop_uncounted(frames_out, SHOW_FRAME_END, cycle);
      drop_uncounted(deferred, SHOW_DEFERRED - MODEL_DEFERRED_LAG, cycle);
      drop_uncounted(bei, SHOW_BEI, cycle);
      drop_uncounted(aligner.lof_events, SHOW_LOF, cycle);
    endfunction

    // Expect the GCC bytes of a frame once its GCC words are out of the window
    function void take_gcc(longint cycle, int lock);
      int count;
      count = int'(acf_deframer_model::field(model.deframer.info, OH_GCC_CNT_LSB, OH_GCC_CNT_W));
      if (count > GCC_BYTES_PER_FRAME) count = GCC_BYTES_PER_FRAME;
      gcc_groups++;
      open_group = gcc_groups;
      for (int n = 0; n < count; n++) begin
        logic [7:0] data;
        data = 8'(acf_deframer_model::field(model.deframer.info, OH_GCC_LSB + 8 * n, 8));
        gcc.push_back('{cycle: cycle, data: data, group: gcc_groups, lock: lock});
        gcc_all.push_back(data);
      end
    endfunction

    // Bytes of a frame cut short may or may not be written
    function void cut_frame();
      foreach (gcc[i]) if (gcc[i].group == open_group) gcc[i].group = -open_group;
      open_group = 0;
    endfunction

    // Empty the FIFO at a reset. Only a byte offered in the cycle of the CTRL write and not
    // taken by then stays, and it must still leave.
    function void empty_gcc_fifo(longint cycle);
      gcc_groups++;
      gcc_fresh_group = gcc_groups;
      gcc_emptied_at = cycle;
      if (gcc_held && gcc.size() != 0) gcc = gcc[0:0];
      else gcc.delete();
    endfunction

    // Drop the words that a reset catches in the deframer and client adapter.
    // Words due in this cycle were compared before the model reached it.
    function void drop_in_flight(longint cycle);
      client_record_t kept[$];
      foreach (clients[i]) if (clients[i].cycle <= cycle) kept.push_back(clients[i]);
      if (kept.size() == clients.size()) return;
      $display("tb_top: %0d predicted words from cycle %0d on dropped, caught in flight by a receive reset",
               clients.size() - kept.size(), cycle + 1);
      clients = kept;
    endfunction

    static function longint block_key(int lock, int block);
      return (longint'(lock) << 32) | longint'(unsigned'(block));
    endfunction

    // Cycle in which rx_line_data carries word 0 of the frame of a delivered word, and the
    // line offset of that frame
    function bit frame_rx_start(client_record_t record, output longint start, output int offset);
      longint key;
      key = block_key(record.lock, record.frame);
      start = -1;
      offset = 0;
      if (!block_rx_start.exists(key)) return 1'b0;
      start = block_rx_start[key];
      offset = block_offset[key];
      return 1'b1;
    endfunction

    // Cycle in which rx_line_data carries the first bit of a delivered word
    function bit word_rx_cycle(client_record_t record, output longint rx_cycle, output int offset);
      longint start;
      int first;
      rx_cycle = -1;
      if (!frame_rx_start(record, start, offset)) return 1'b0;
      first = OH_BITS + CLIENT_W * record.slot;
      rx_cycle = start + first / int'(INFO_W) +
          (offset + line_bit_of(first % int'(INFO_W))) / int'(LINE_W);
      return 1'b1;
    endfunction

    // Judge the frame counter of a frame at its start, as the deframer compares it with the
    // frame before, and place a change of loss of multiframe at the frame's receive boundary
    function void judge_multiframe(longint cycle);
      acf_deframer_model deframer;
      bit lomf_next;
      bit in_sequence;
      deframer = model.deframer;
      in_sequence = deframer.frame_counter == deframer.reference + 1;
      lomf_next = lomf_now;
      if (deframer.have_reference) begin
        if (in_sequence) lomf_next = 1'b0;
        else if (deframer.mismatch_run + 1 >= LOMF_RUN) lomf_next = 1'b1;
      end
      bypass_out_of_sequence[block_key(deframer.lock_count, deframer.block)] =
          deframer.frame_bypass && deframer.have_reference && !in_sequence;
      if (lomf_next == lomf_now) return;
      lomf_changes.push_back('{cycle: cycle + RX_BOUNDARY_LAT, amount: longint'(lomf_next)});
      lomf_status.push_back('{cycle: cycle + RX_BOUNDARY_LAT + LOMF_STATUS_LAT,
                              amount: longint'(lomf_next)});
      lomf_now = lomf_next;
    endfunction

    // One receive cycle: shadows, aligner, core, deframer
    function void step(longint cycle, acf_line_channel line, bit srst, bit srst_next,
                       logic [31:0] rx_cfg, logic [31:0] align_cfg);
      core_in_t in;
      core_out_t out;
      int frames_before;
      int clients_before;
      int lock_before;
      int gcc_before;
      bit running_before;
      core_flush_t flush;
      longint elapsed;

      if (!started) begin
        model.core.now = cycle;
        started = 1'b1;
      end
      last_cycle = cycle;
      if (srst_next && !srst) srst_written = cycle;
      if (srst && !srst_before) empty_gcc_fifo(cycle);
      if (srst || srst_next) drop_in_flight(cycle);
      srst_before = srst;
      if (srst) boundary_due = -1;
      if (srst || !aligner.in_frame()) begin
        rx_shadow = rx_cfg;
        align_shadow = align_cfg;
      end
      aligner.configure(align_shadow);
      aligner.step(cycle, line, srst, in.pair, in.primer);
      in.srst = srst;
      in.w = w_of(rx_shadow);
      in.bypass = rx_shadow[3];

      frames_before = model.deframer.frames.size();
      clients_before = model.deframer.clients.size();
      lock_before = model.deframer.lock_count;
      gcc_before = model.deframer.gcc_frames;
      running_before = model.core.running;
      flush.cycle = cycle;
      flush.srst = srst;
      flush.epoch = model.core.epoch;
      flush.w = model.core.w_now;
      elapsed = model.core.now - model.core.epoch_start;
      out = model.step(in);

      // Place a flush of the running core in its epoch
      if (running_before && !model.core.running) begin
        flush.phase = int'(elapsed);
        if (flush.epoch == 1 && elapsed >= longint'(START_TO_EPOCH)) begin
          flush.epoch = 2;
          flush.phase = int'(elapsed) - START_TO_EPOCH;
        end else if (flush.epoch >= 2 && elapsed >= longint'(EPOCH_CYCLES)) begin
          flush.epoch++;
          flush.phase = int'(elapsed) - EPOCH_CYCLES;
        end
        core_flushes.push_back(flush);
      end

      // Note where each block starts on rx_line_data
      if (in.pair.valid && in.pair.sof && model.core.raw_active) begin
        block_rx_start[block_key(model.deframer.lock_count, model.core.raw_block)] =
            cycle - ALIGN_LAT;
        block_offset[block_key(model.deframer.lock_count, model.core.raw_block)] = aligner.offset;
      end

      // A frame cut in the same cycle as its GCC field arrived is cut as well
      if (model.deframer.gcc_frames != gcc_before) take_gcc(cycle, lock_before);
      if (model.deframer.lock_count != lock_before && open_group != 0) cut_frame();

      // A new lock or a receive reset starts the multiframe state again
      if (model.deframer.lock_count != lock_before && lomf_now) begin
        lomf_changes.push_back('{cycle: cycle, amount: 0});
        lomf_status.push_back('{cycle: cycle, amount: 0});
        lomf_now = 1'b0;
      end
      if (out.word.valid && out.word.sof && model.deframer.in_frame) judge_multiframe(cycle);
      if (model.deframer.lock_count != lock_before && model.deframer.cut_pairs != 0)
        $display("tb_top: output frame of block %0d cut in cycle %0d after %0d row pairs",
                 model.deframer.block, cycle, model.deframer.cut_pairs);
      if (out.w_in_use > highest_w) highest_w = out.w_in_use;

      // Receive frame boundary, where the shadows take the registers for the next cycle
      if (boundary_due == cycle) begin
        rx_shadow = rx_cfg;
        align_shadow = align_cfg;
        boundaries.push_back(cycle);
        boundary_due = -1;
      end
      if (out.word.valid && out.word.sof) begin
        frame_starts.push_back(cycle);
        boundary_due = cycle + RX_BOUNDARY_LAT;
      end

      // Counter steps at the window output
      if (out.corr_ones != 0) corr_ones.push_back('{cycle: cycle, amount: out.corr_ones});
      if (out.corr_zeros != 0) corr_zeros.push_back('{cycle: cycle, amount: out.corr_zeros});
      corrected_bits += out.corr_ones + out.corr_zeros;
      if (out.deferred != 0) deferred.push_back('{cycle: cycle, amount: out.deferred});
      if (out.uncorr_valid) begin
        frames_out.push_back('{cycle: cycle, amount: 1});
        frame_ends.push_back(cycle);
        if (out.uncorr_count != 0) begin
          uncorr.push_back('{cycle: cycle, amount: out.uncorr_count});
          uncorr_frames++;
        end
      end

      // Client words, received BEI at row pair 0, finished frames
      for (int i = clients_before; i < model.deframer.clients.size(); i++) begin
        longint start;
        int offset;
        int counter;
        counter = int'(model.deframer.clients[i].counter);
        if (frame_rx_start(model.deframer.clients[i], start, offset) &&
            line.frame_start.exists(counter) && longint'(line.frame_start[counter]) != start)
          counter_lookup_misses++;
        clients.push_back(model.deframer.clients[i]);
        if (keep_history) history.push_back(model.deframer.clients[i]);
      end
      model.deframer.clients.delete();
      foreach (model.deframer.bei_records[i])
      if (model.deframer.bei_records[i].bei != 0)
        bei.push_back('{cycle: model.deframer.bei_records[i].cycle,
                        amount: longint'(model.deframer.bei_records[i].bei)});
      model.deframer.bei_records.delete();
      if (model.deframer.frames.size() != frames_before) begin
        open_group = 0;
        report.check(model.deframer.frames[$].lomf == lomf_now, $sformatf(
                     "cycle %0d: the model decides loss of multiframe %0d at the end of frame %0d, %0d at its start",
                     cycle, model.deframer.frames[$].lomf, model.deframer.frames[$].counter,
                     lomf_now));
      end

      // Count what RX_SRST still lets through, with every output of c + 1 in
      if (srst_written >= 0 && cycle == srst_written + 1) begin
        if (srst) drop_after_srst(cycle);
        srst_written = -1;
      end
    endfunction
  endclass

  // Receive state of the transmitted BDI and BEI, from the model and the register log
  class acf_rx_feedback extends acf_feedback_source;
    acf_rx_predictor predictor;
    acf_tb_log log;

    function new(acf_rx_predictor predictor_in, acf_tb_log log_in);
      predictor = predictor_in;
      log = log_in;
    endfunction

    // RX_SRST holds the path from c + 1 to c', and rst_n until R
    function bit in_reset(longint cycle);
      logic [31:0] ctrl;
      if (cycle < longint'(log.reset_release)) return 1'b1;
      ctrl = '0;
      foreach (log.apb[i]) begin
        apb_access_t access;
        access = log.apb[i];
        if (longint'(access.cycle) >= cycle) break;
        if (access.cycle < log.reset_release) continue;
        if (!access.write || access.slverr || access.addr != REG_CTRL) continue;
        ctrl = merge_write(ctrl, access.data, access.strb, write_mask(REG_CTRL));
      end
      return ctrl[CTRL_RX_SRST];
    endfunction

    // First cycle of an RX_SRST hold after a cycle and up to another
    function bit reset_between(longint after, longint upto);
      logic [31:0] ctrl;
      ctrl = '0;
      foreach (log.apb[i]) begin
        apb_access_t access;
        logic [31:0] next;
        access = log.apb[i];
        if (longint'(access.cycle) >= upto) break;
        if (access.cycle < log.reset_release) continue;
        if (!access.write || access.slverr || access.addr != REG_CTRL) continue;
        next = merge_write(ctrl, access.data, access.strb, write_mask(REG_CTRL));
        if (next[CTRL_RX_SRST] && !ctrl[CTRL_RX_SRST] && longint'(access.cycle) + 1 > after)
          return 1'b1;
        ctrl = next;
      end
      return 1'b0;
    endfunction

    // STATUS.IN_FRAME: set from L(m) + 5 of the last sync, unless a loss of frame or a
    // receive reset came after that marker
    function bit in_frame_at(longint cycle);
      longint sync;
      sync = -1;
      foreach (predictor.aligner.sync_cycles[i])
        if (predictor.aligner.sync_cycles[i] >= longint'(log.reset_release) &&
            predictor.aligner.sync_cycles[i] + IN_FRAME_LAT <= cycle)
          sync = predictor.aligner.sync_cycles[i];
      if (sync < 0) return 1'b0;
      foreach (predictor.aligner.lof_events[i])
        if (predictor.aligner.lof_events[i].cycle > sync &&
            predictor.aligner.lof_events[i].cycle + IN_FRAME_LAT <= cycle)
          return 1'b0;
      return !reset_between(sync, cycle);
    endfunction

    function bit lomf_at(longint cycle);
      bit lomf;
      lomf = 1'b0;
      foreach (predictor.lomf_status[i])
        if (predictor.lomf_status[i].cycle <= cycle &&
            predictor.lomf_status[i].cycle >= longint'(log.reset_release))
          lomf = predictor.lomf_status[i].amount != 0;
      return lomf;
    endfunction

    virtual function bit bdi_at(longint cycle);
      return in_reset(cycle) || !in_frame_at(cycle) || lomf_at(cycle);
    endfunction

    virtual function bit lomf_alone_at(longint cycle);
      return !in_reset(cycle) && in_frame_at(cycle) && lomf_at(cycle);
    endfunction

    virtual function longint uncorr_between(longint after, longint upto);
      longint total;
      total = 0;
      foreach (predictor.uncorr[i])
        if (predictor.uncorr[i].cycle > after && predictor.uncorr[i].cycle <= upto)
          total += predictor.uncorr[i].amount;
      return total;
    endfunction

    virtual function longint modelled_until();
      return predictor.last_cycle;
    endfunction
  endclass

  // Receive scoreboards, compared as the ports move
  class acf_rx_scoreboard;
    tb_vif_t vif;
    acf_tb_log log;
    acf_tb_report report;
    acf_rx_predictor predictor;
    acf_line_channel line;
    string test_name;
    int seed;

    // m_client
    int client_matched;
    int client_wrong;
    int client_missing;
    int client_extra;
    int client_reported;
    client_beat_t out_beats[$];
    bit out_user[$];
    int latency_low;
    int latency_high;
    int latency_wrong;
    int latency_untimed;
    int latency_high_cycle;
    int latency_by_slot[int];
    int latency_w;
    bit check_latency;
    int first_frames[$];
    int last_lock;
    int out_lock[$];
    bit out_model[$];
    int held_words;
    int ctrl_seen;
    logic [31:0] ctrl_now;
    bit srst_before;

    // m_gcc
    int gcc_beats;
    int gcc_wrong;
    int gcc_skipped;
    int gcc_reported;
    bit gcc_lossy;

    // m_gcc across a receive reset
    int gcc_ctrl_seen;
    logic [31:0] gcc_ctrl_now;
    bit gcc_offer_before;
    logic [7:0] gcc_data_before;
    bit gcc_srst_closed;
    bit gcc_srst_held;
    logic [7:0] gcc_srst_data;
    int gcc_srst_cycle;
    int gcc_srst_resets;
    int gcc_srst_holds;
    int gcc_watched;
    logic [7:0] gcc_out[$];
    int gcc_out_lock[$];
    bit gcc_out_model[$];

    function new(tb_vif_t vif_in, acf_tb_log log_in, acf_tb_report report_in,
                 acf_rx_predictor predictor_in, acf_line_channel line_in, string name, int seed_in);
      vif = vif_in;
      log = log_in;
      report = report_in;
      predictor = predictor_in;
      line = line_in;
      test_name = name;
      seed = seed_in;
      last_lock = -1;
      held_words = 0;
      ctrl_seen = 0;
      ctrl_now = '0;
      srst_before = 1'b0;
      gcc_ctrl_seen = 0;
      gcc_ctrl_now = '0;
      gcc_offer_before = 1'b0;
      gcc_data_before = '0;
      gcc_srst_closed = 1'b0;
      gcc_srst_held = 1'b0;
      gcc_srst_cycle = -1;
      gcc_srst_resets = 0;
      gcc_srst_holds = 0;
      gcc_watched = -1;
      latency_low = 1 << 30;
      latency_high = 0;
      check_latency = 1'b0;
    endfunction

    // Print a short case line for the failure list
    function void record_failure(longint cycle, string expected, string got);
      $display("tb_top: case %s seed %0d cycle %0d: expected %s, got %s", test_name, seed, cycle,
               expected, got);
    endfunction

    function void client_mismatch(longint cycle, string expected, string got);
      client_reported++;
      if (client_reported > REPORT_LIMIT) return;
      $display("tb_top: FAIL m_client cycle %0d: expected %s, got %s", cycle, expected, got);
      if (client_reported <= 2) record_failure(cycle, expected, got);
    endfunction

    static function string word_text(client_t data, int dest, bit user);
      return $sformatf("word %08h.. tdest %0d tuser %0d", data[31:0], dest, user);
    endfunction

    // Latency from the first bit on rx_line_data to the word on m_client
    function void measure(client_record_t expected, int cycle);
      longint rx_cycle;
      int offset;
      int latency;
      if (!predictor.word_rx_cycle(expected, rx_cycle, offset)) begin
        latency_untimed++;
        return;
      end
      latency = cycle - int'(rx_cycle);
      if (latency < latency_low) latency_low = latency;
      if (latency > latency_high) begin
        latency_high = latency;
        latency_high_cycle = cycle;
      end
      latency_by_slot[expected.slot] = latency;
      if (check_latency && latency != port_latency(latency_w, expected.slot, offset)) begin
        latency_wrong++;
        if (latency_wrong <= 2) begin
          $display("tb_top: FAIL slot %0d of frame %0d: latency %0d, expected %0d", expected.slot,
                   expected.counter, latency, port_latency(latency_w, expected.slot, offset));
          record_failure(cycle, $sformatf("latency %0d", port_latency(latency_w, expected.slot,
                                                                       offset)), $sformatf(
                         "latency %0d", latency));
        end
      end
    endfunction

    // RX_SRST holds m_client low while set and in the cycle after. CTRL acts in the
    // cycle after the write completes, and rst_n clears it.
    function bit port_held(int cycle);
      bit held;
      while (ctrl_seen < log.apb.size() && log.apb[ctrl_seen].cycle < cycle) begin
        apb_access_t access;
        access = log.apb[ctrl_seen];
        ctrl_seen++;
        if (access.write && !access.slverr && access.addr == REG_CTRL &&
            access.cycle >= log.reset_release)
          ctrl_now = merge_write(ctrl_now, access.data, access.strb, write_mask(REG_CTRL));
      end
      if (cycle <= log.reset_release) begin
        ctrl_now = '0;
        srst_before = 1'b0;
      end
      held = ctrl_now[CTRL_RX_SRST] || srst_before;
      srst_before = ctrl_now[CTRL_RX_SRST];
      return held;
    endfunction

    // Compare one cycle of m_client
    function void sample_client(int cycle, bit valid, client_t data, int dest, bit user);
      if (port_held(cycle)) begin
        while (predictor.clients.size() != 0 && predictor.clients[0].cycle == cycle) begin
          void'(predictor.clients.pop_front());
          held_words++;
        end
      end
      while (predictor.clients.size() != 0 && predictor.clients[0].cycle < cycle) begin
        client_record_t expected;
        expected = predictor.clients.pop_front();
        client_missing++;
        client_mismatch(expected.cycle, word_text(expected.data, expected.dest, expected.user),
                        "no word");
      end
      if (predictor.clients.size() != 0 && predictor.clients[0].cycle == cycle &&
          predictor.clients[0].lock != last_lock) begin
        first_frames.push_back(int'(predictor.clients[0].counter));
        last_lock = predictor.clients[0].lock;
      end
      if (valid) begin
        out_beats.push_back('{cycle: cycle, data: data, dest: CHAN_W'(dest)});
        out_user.push_back(user);
        out_lock.push_back(last_lock);
        out_model.push_back(predictor.clients.size() != 0 && predictor.clients[0].cycle == cycle &&
                            predictor.clients[0].data == data);
      end
      if (predictor.clients.size() != 0 && predictor.clients[0].cycle == cycle) begin
        client_record_t expected;
        expected = predictor.clients.pop_front();
        if (!valid) begin
          client_missing++;
          client_mismatch(cycle, word_text(expected.data, expected.dest, expected.user), "no word");
        end else if (expected.data != data || expected.dest != dest || expected.user != user) begin
          client_wrong++;
          client_mismatch(cycle, $sformatf(
                          "frame %0d slot %0d %s", expected.counter, expected.slot, word_text(
                          expected.data, expected.dest, expected.user)), $sformatf(
                          "%s (%0d bits differ)", word_text(data, dest, user), $countones(
                          expected.data ^ data)));
        end else begin
          client_matched++;
          if (!expected.user) measure(expected, cycle);
        end
      end else if (valid) begin
        client_extra++;
        client_mismatch(cycle, "no word", word_text(data, dest, user));
      end
    endfunction

    function void gcc_srst_fail(int cycle, string what);
      gcc_wrong++;
      if (gcc_reported++ < REPORT_LIMIT)
        $display("tb_top: FAIL m_gcc cycle %0d, RX_SRST set in cycle %0d: %s", cycle,
                 gcc_srst_cycle, what);
      if (gcc_reported <= 2) record_failure(cycle, "no byte but the held one", what);
    endfunction

    // Follow m_gcc across the CTRL writes that set RX_SRST, one cycle late so that a write
    // completing in the cycle before is logged. A byte offered in the write cycle c and not
    // taken in it is held, and no other byte may leave until the FIFO holds bytes of a frame
    // output after the reset.
    function void watch_gcc(int cycle, bit valid, bit ready, logic [7:0] data);
      if (cycle == gcc_watched) return;
      gcc_watched = cycle;
      if (vif.rst_n !== 1'b1 || cycle <= log.reset_release) begin
        gcc_ctrl_now = '0;
        gcc_srst_closed = 1'b0;
        gcc_srst_held = 1'b0;
        while (gcc_ctrl_seen < log.apb.size() && log.apb[gcc_ctrl_seen].cycle < cycle)
          gcc_ctrl_seen++;
      end
      while (gcc_ctrl_seen < log.apb.size() && log.apb[gcc_ctrl_seen].cycle < cycle) begin
        apb_access_t access;
        logic [31:0] ctrl_next;
        access = log.apb[gcc_ctrl_seen];
        gcc_ctrl_seen++;
        if (!access.write || access.slverr || access.addr != REG_CTRL) continue;
        ctrl_next = merge_write(gcc_ctrl_now, access.data, access.strb, write_mask(REG_CTRL));
        if (ctrl_next[CTRL_RX_SRST] && !gcc_ctrl_now[CTRL_RX_SRST]) begin
          gcc_srst_cycle = access.cycle;
          gcc_srst_closed = 1'b1;
          gcc_srst_held = gcc_offer_before && access.cycle == cycle - 1;
          gcc_srst_data = gcc_data_before;
          gcc_srst_resets++;
          if (gcc_srst_held) gcc_srst_holds++;
        end
        gcc_ctrl_now = ctrl_next;
      end
      predictor.gcc_held = gcc_srst_closed && gcc_srst_held;
      gcc_offer_before = valid && !ready;
      gcc_data_before = data;
    endfunction

    // Judge a transfer made after RX_SRST was set: first the held byte, then only bytes of
    // frames that the model output after it emptied the FIFO
    function void judge_gcc_after_srst(int cycle, logic [7:0] data);
      bit fresh;
      if (gcc_srst_held) begin
        if (data != gcc_srst_data)
          gcc_srst_fail(cycle, $sformatf("byte %02h taken, %02h held since the CTRL write", data,
                                         gcc_srst_data));
        gcc_srst_held = 1'b0;
        predictor.gcc_held = 1'b0;
        return;
      end
      fresh = 1'b0;
      if (predictor.gcc_emptied_at > longint'(gcc_srst_cycle))
        foreach (predictor.gcc[i])
          if ((predictor.gcc[i].group < 0 ? -predictor.gcc[i].group : predictor.gcc[i].group) >
              predictor.gcc_fresh_group)
            fresh = 1'b1;
      if (!fresh) gcc_srst_fail(cycle, $sformatf("byte %02h taken before any byte of a frame output after the reset", data));
      gcc_srst_closed = 1'b0;
    endfunction

    // Compare one m_gcc transfer with the bytes of the output frames
    function void sample_gcc(int cycle, logic [7:0] data);
      gcc_beats++;
      gcc_out.push_back(data);
      gcc_out_lock.push_back(last_lock);
      gcc_out_model.push_back(1'b0);
      if (gcc_srst_closed && cycle > gcc_srst_cycle) judge_gcc_after_srst(cycle, data);
      if (gcc_lossy) return;
      // Bytes of a cut frame are optional as a whole
      while (predictor.gcc.size() != 0 && predictor.gcc[0].group < 0 &&
             predictor.gcc[0].data != data) begin
        int group;
        group = predictor.gcc[0].group;
        while (predictor.gcc.size() != 0 && predictor.gcc[0].group == group)
          void'(predictor.gcc.pop_front());
      end
      if (predictor.gcc.size() == 0) begin
        gcc_wrong++;
        if (gcc_reported++ < REPORT_LIMIT)
          $display("tb_top: FAIL m_gcc cycle %0d: byte %02h with no frame byte due", cycle, data);
        return;
      end
      if (predictor.gcc[0].data != data) begin
        gcc_wrong++;
        if (gcc_reported++ < REPORT_LIMIT) begin
          $display("tb_top: FAIL m_gcc cycle %0d: expected %02h, got %02h", cycle,
                   predictor.gcc[0].data, data);
          if (gcc_reported <= 2)
            record_failure(cycle, $sformatf("m_gcc %02h", predictor.gcc[0].data), $sformatf(
                           "m_gcc %02h", data));
        end
      end
      gcc_out_lock[gcc_out_lock.size()-1] = predictor.gcc[0].lock;
      gcc_out_model[gcc_out_model.size()-1] = predictor.gcc[0].data == data;
      void'(predictor.gcc.pop_front());
    endfunction

  endclass

  // Receive half of the environment
  class acf_tb_rx_env;
    acf_tb_env env;
    tb_vif_t vif;
    acf_line_channel line;
    acf_rx_predictor predictor;
    acf_rx_scoreboard scoreboard;
    acf_rx_feedback feedback;
    acf_tb_scenario scenario;
    bit predicting;
    bit gcc_drops_allowed;
    logic [31:0] counter_reads[logic [11:0]][$];
    int counter_cycles[logic [11:0]][$];

    function new(acf_tb_env env_in, int seed, string name);
      env = env_in;
      vif = env.vif;
      line = new(vif, env.model, seed);
      predictor = new(env.bch, env.model, env.report);
      scoreboard = new(vif, env.log, env.report, predictor, line, name, seed);
      feedback = new(predictor, env.log);
      scenario = new(seed);
      predicting = 1'b0;
      gcc_drops_allowed = 1'b0;
    endfunction

    // Register value in force in a cycle, from the completed writes before it
    function logic [31:0] reg_before(logic [11:0] addr, int cycle);
      logic [31:0] value;
      value = reset_value(addr);
      foreach (env.log.apb[i]) begin
        apb_access_t access;
        access = env.log.apb[i];
        if (access.cycle >= cycle) break;
        if (access.cycle < env.log.reset_release) continue;
        if (!access.write || access.slverr || access.addr != addr) continue;
        value = merge_write(value, access.data, access.strb, write_mask(addr));
      end
      return value;
    endfunction

    task run_predictor();
      logic [31:0] rx_cfg;
      logic [31:0] align_cfg;
      logic [31:0] ctrl;
      logic [31:0] ctrl_next;
      int seen;
      int last_low;
      bit block_reset;
      last_low = -100;
      rx_cfg = reset_value(REG_RX_CFG);
      align_cfg = ALIGN_CFG_RESET;
      ctrl = '0;
      seen = 0;
      forever begin
        int cycle;
        @(negedge vif.clk);

        // Step the cycle before, whose line word is surely on rx_line_data by now
        cycle = vif.cycle - 1;
        while (seen < env.log.apb.size() && env.log.apb[seen].cycle < cycle) begin
          apb_access_t access;
          access = env.log.apb[seen];
          seen++;
          if (!access.write || access.slverr) continue;
          if (access.addr == REG_RX_CFG)
            rx_cfg = merge_write(rx_cfg, access.data, access.strb, write_mask(REG_RX_CFG));
          if (access.addr == REG_ALIGN_CFG)
            align_cfg = merge_write(align_cfg, access.data, access.strb, write_mask(REG_ALIGN_CFG));
          if (access.addr == REG_CTRL)
            ctrl = merge_write(ctrl, access.data, access.strb, write_mask(REG_CTRL));
        end

        // Treat rst_n as a receive reset that also returns the registers to their reset values.
        // The low cycles are remembered because rst_n rises on the same edge as this sample.
        if (vif.rst_n !== 1'b1) last_low = cycle;
        block_reset = cycle <= last_low + RESET_RELEASE_CYCLES || cycle < env.log.reset_release;
        if (block_reset) begin
          rx_cfg = reset_value(REG_RX_CFG);
          align_cfg = ALIGN_CFG_RESET;
          ctrl = '0;
          while (seen < env.log.apb.size() && env.log.apb[seen].cycle <= cycle) seen++;
        end

        // Look ahead at a CTRL write that completes in this cycle. RX_SRST acts from the
        // next cycle, whose m_client sample comes before the model steps that cycle.
        ctrl_next = ctrl;
        for (int i = seen; i < env.log.apb.size() && env.log.apb[i].cycle == cycle; i++) begin
          apb_access_t access;
          access = env.log.apb[i];
          if (access.write && !access.slverr && access.addr == REG_CTRL)
            ctrl_next = merge_write(ctrl_next, access.data, access.strb, write_mask(REG_CTRL));
        end
        if (predicting)
          predictor.step(cycle, line, ctrl[CTRL_RX_SRST] || block_reset, ctrl_next[CTRL_RX_SRST],
                         rx_cfg, align_cfg);
      end
    endtask

    task run_monitor();
      forever begin
        @(posedge vif.clk);
        scoreboard.watch_gcc(vif.cycle, vif.m_gcc_tvalid === 1'b1, vif.m_gcc_tready === 1'b1,
                             vif.m_gcc_tdata);
        if (!predicting) continue;
        scoreboard.sample_client(vif.cycle, vif.m_client_tvalid === 1'b1, vif.m_client_tdata,
                                 int'(vif.m_client_tdest), vif.m_client_tuser === 1'b1);
        if (vif.m_gcc_tvalid === 1'b1 && vif.m_gcc_tready === 1'b1)
          scoreboard.sample_gcc(vif.cycle, vif.m_gcc_tdata);
      end
    endtask

    task start();
      fork
        line.run();
        run_predictor();
        run_monitor();
      join_none
    endtask

    // Keep a counter read for the final comparison
    function void note_counter_read(logic [11:0] addr, logic [31:0] value, int cycle);
      counter_reads[addr].push_back(value);
      counter_cycles[addr].push_back(cycle);
    endfunction

    // Read a receive counter and keep the value for the final comparison
    task read_counter(logic [11:0] addr);
      logic [31:0] value;
      env.apb.read(addr, value);
      note_counter_read(addr, value, env.log.apb[$].cycle);
    endtask

    task read_counters();
      read_counter(REG_CORR_ONES);
      read_counter(REG_CORR_ZEROS);
      read_counter(REG_UNCORR);
      read_counter(REG_DEFERRED);
      read_counter(REG_RX_FRAMES);
      read_counter(REG_BEI_ACC);
      read_counter(REG_GCC_DROP);
      read_counter(REG_LOF_EVENTS);
    endtask

    static function longint sum_between(const ref count_step_t steps[$], input longint after,
                                        input longint upto);
      longint total;
      total = 0;
      foreach (steps[i]) if (steps[i].cycle > after && steps[i].cycle <= upto) total += steps[i].amount;
      return total;
    endfunction

    // Check the reads of one counter against the model steps, each shown by the first read
    // that comes show cycles or more after the step
    function void check_counter(string name, logic [11:0] addr, const ref count_step_t steps[$],
                                input int show);
      int wrong;
      string values;
      if (!counter_reads.exists(addr) || counter_reads[addr].size() < 2) begin
        env.report.check(1'b0, $sformatf("%s read fewer than twice", name));
        return;
      end

      // Compare every read with the steps since the read before
      wrong = 0;
      values = "";
      for (int i = 1; i < counter_reads[addr].size(); i++) begin
        longint expected;
        expected = sum_between(steps, counter_cycles[addr][i-1] - show, counter_cycles[addr][i] - show);
        values = {values, $sformatf(" %0d/%0d", expected, counter_reads[addr][i])};
        if (longint'(counter_reads[addr][i]) == expected) continue;
        wrong++;
        if (wrong == 1)
          scoreboard.record_failure(longint'(counter_cycles[addr][i]), $sformatf(
                                    "%s read %0d with events shown %0d cycles later", name,
                                    expected, show), $sformatf("%0d", counter_reads[addr][i]));
      end
      env.report.check(wrong == 0, $sformatf(
                       "%s: %0d of %0d reads differ from the model with events shown %0d cycles later (model/read):%s",
                       name, wrong, counter_reads[addr].size() - 1, show, values));
      if (wrong == 0)
        env.report.note($sformatf("%s matches the model with events shown %0d cycles later (model/read:%s)",
                                  name, show, values));
    endfunction

    // Receive counters against the model
    function void check_counters();
      count_step_t gcc_drops[$];
      check_counter("CORR_ONES", REG_CORR_ONES, predictor.corr_ones, SHOW_CORR);
      check_counter("CORR_ZEROS", REG_CORR_ZEROS, predictor.corr_zeros, SHOW_CORR);
      check_counter("UNCORR", REG_UNCORR, predictor.uncorr, SHOW_FRAME_END);
      check_counter("DEFERRED", REG_DEFERRED, predictor.deferred, SHOW_DEFERRED - MODEL_DEFERRED_LAG);
      check_counter("RX_FRAMES", REG_RX_FRAMES, predictor.frames_out, SHOW_FRAME_END);
      check_counter("BEI_ACC", REG_BEI_ACC, predictor.bei, SHOW_BEI);
      check_counter("LOF_EVENTS", REG_LOF_EVENTS, predictor.aligner.lof_events, SHOW_LOF);
      if (!gcc_drops_allowed) check_counter("GCC_DROP", REG_GCC_DROP, gcc_drops, SHOW_GCC_DROP);
    endfunction

    // Client words out against client words in, channel by channel
    function void check_end_to_end(bit clean, int drops_allowed);
      int in_words[CHANNELS][$];
      int next[CHANNELS];
      int lock[CHANNELS];
      int skipped;
      int lost;
      int residual;
      int wrong;
      int compared;
      foreach (env.log.client_beats[i]) in_words[env.log.client_beats[i].dest].push_back(i);
      foreach (next[c]) next[c] = -1;
      foreach (lock[c]) lock[c] = -1;
      skipped = 0;
      lost = 0;
      residual = 0;
      wrong = 0;
      compared = 0;
      foreach (scoreboard.out_beats[i]) begin
        client_beat_t beat;
        int chan;
        bit relocked;
        beat = scoreboard.out_beats[i];
        chan = int'(beat.dest);
        if (beat.data == '0) continue;
        relocked = lock[chan] >= 0 && scoreboard.out_lock[i] != lock[chan];
        lock[chan] = scoreboard.out_lock[i];
        if (!relocked && next[chan] >= 0 && next[chan] < in_words[chan].size() &&
            env.log.client_beats[in_words[chan][next[chan]]].data == beat.data) begin
          next[chan]++;
          compared++;
          continue;
        end

        // A word close to a fill word or to the next sent word carries errors. It is
        // allowed when tuser flags it or when the model leaves the same residual error.
        if (!relocked) begin
          bit near_fill;
          bit near_next;
          near_fill = $countones(beat.data) < RESIDUAL_BITS_MAX;
          near_next = next[chan] >= 0 && next[chan] < in_words[chan].size() &&
              $countones(env.log.client_beats[in_words[chan][next[chan]]].data ^ beat.data) <
              RESIDUAL_BITS_MAX;
          if (near_fill || near_next) begin
            if (near_next && !near_fill) next[chan]++;
            if (!scoreboard.out_user[i] && !scoreboard.out_model[i]) begin
              wrong++;
              if (wrong <= 2)
                $display("tb_top: FAIL m_client word in cycle %0d on channel %0d has errors the model does not leave",
                         beat.cycle, chan);
            end else if (!scoreboard.out_user[i]) begin
              residual++;
              if (residual <= REPORT_LIMIT)
                $display("tb_top: m_client word in cycle %0d on channel %0d leaves with residual errors, as in the model (%s)",
                       beat.cycle, chan, near_fill ? "fill word" : "client word");
            end
            continue;
          end
          if (scoreboard.out_user[i]) begin
            if (next[chan] >= 0) next[chan]++;
            continue;
          end
        end

        // Find the word further on
        begin
          int from;
          int at;
          from = next[chan] < 0 ? 0 : next[chan];
          at = -1;
          for (int k = from; k < in_words[chan].size(); k++)
          if (env.log.client_beats[in_words[chan][k]].data == beat.data) begin
            at = k;
            break;
          end
          if (at < 0 && scoreboard.out_user[i]) continue;
          if (at < 0) begin
            wrong++;
            if (wrong <= 2)
              $display("tb_top: FAIL m_client word in cycle %0d on channel %0d was never sent",
                       beat.cycle, chan);
            continue;
          end
          // Words sent while the receiver was out of frame never come out
          if (relocked) lost += at - next[chan];
          else if (next[chan] >= 0) skipped += at - next[chan];
          next[chan] = at + 1;
          compared++;
        end
      end
      env.report.check(wrong == 0, $sformatf("%0d client words out were never sent on their channel", wrong));
      env.report.check(compared > 0, "no client word came out");
      env.report.check(skipped <= drops_allowed, $sformatf(
                       "%0d client words lost between the ports, %0d allowed", skipped, drops_allowed));
      env.report.check(!clean || residual == 0, $sformatf(
                       "%0d client words with residual errors on a clean line", residual));
      env.report.note($sformatf(
                      "end to end: %0d client words out found in order on their channel, %0d skipped, %0d lost at a re-lock, %0d with residual errors",
                      compared, skipped, lost, residual));
    endfunction

    // Compare the m_gcc stream with s_gcc, independent of the model. Bytes of frames
    // sent while the receiver was out of frame are lost, so each lock is found anew.
    function void check_gcc_end_to_end();
      int start;
      int wrong;
      int residual;
      int first;
      if (scoreboard.gcc_out.size() == 0) begin
        env.report.check(env.log.gcc_beats.size() == 0, "GCC bytes sent but none received");
        return;
      end
      start = 0;
      wrong = 0;
      residual = 0;
      first = 0;
      while (first < scoreboard.gcc_out.size()) begin
        int last;
        int found;
        last = first;
        while (last + 1 < scoreboard.gcc_out.size() &&
               scoreboard.gcc_out_lock[last+1] == scoreboard.gcc_out_lock[first])
          last++;
        found = -1;
        for (int i = start; i < env.log.gcc_beats.size() && found < 0; i++) begin
          bit same;
          same = 1'b1;
          for (int k = 0; k < 8 && first + k <= last && same; k++)
          same = i + k < env.log.gcc_beats.size() &&
              env.log.gcc_beats[i+k].data == scoreboard.gcc_out[first+k];
          if (same) found = i;
        end
        env.report.check(found >= 0, $sformatf(
                         "received GCC byte %0d, the first of lock %0d, not found in the sent stream",
                         first, scoreboard.gcc_out_lock[first]));
        if (found < 0) return;
        for (int k = first; k <= last; k++) begin
          if (found + k - first < env.log.gcc_beats.size() &&
              env.log.gcc_beats[found+k-first].data == scoreboard.gcc_out[k])
            continue;
          if (scoreboard.gcc_out_model[k]) residual++;
          else wrong++;
        end
        env.report.note($sformatf("end to end: GCC bytes %0d..%0d received in order from sent byte %0d",
                                  first, last, found));
        start = found + last - first + 1;
        first = last + 1;
      end
      env.report.check(wrong == 0, $sformatf(
                       "%0d of %0d received GCC bytes differ from the sent stream and the model",
                       wrong, scoreboard.gcc_out.size()));
      if (residual != 0)
        env.report.note($sformatf("%0d received GCC bytes keep residual errors, as in the model",
                                  residual));
    endfunction

    // Received GCC bytes in order within the bytes of the output frames, and every
    // byte of those frames received or counted in GCC_DROP. Drops can fall anywhere
    // in a frame, because its bytes reach the FIFO over more than one cycle.
    function void check_gcc_lossy();
      logic [7:0] expected[$];
      logic [7:0] got[$];
      int at;
      int found;
      int gaps;
      int gap_longest;
      longint drops;
      expected = predictor.gcc_all;
      got = scoreboard.gcc_out;
      at = 0;
      found = 0;
      gaps = 0;
      gap_longest = 0;
      foreach (got[k]) begin
        int from;
        from = at;
        while (at < expected.size() && expected[at] != got[k]) at++;
        if (at == expected.size()) break;
        if (at > from) begin
          gaps++;
          if (at - from > gap_longest) gap_longest = at - from;
        end
        at++;
        found++;
      end
      drops = 0;
      foreach (counter_reads[REG_GCC_DROP][i]) if (i > 0) drops += counter_reads[REG_GCC_DROP][i];
      env.report.check(found == got.size(), $sformatf(
                       "%0d of %0d received GCC bytes not in order in the output frames",
                       got.size() - found, got.size()));
      env.report.check(drops > 0, "GCC overflow: GCC_DROP counted nothing");
      env.report.check(longint'(got.size()) + drops == longint'(expected.size()), $sformatf(
                       "GCC overflow: %0d bytes in the output frames, %0d received and %0d counted in GCC_DROP",
                       expected.size(), got.size(), drops));
      env.report.note($sformatf(
                      "GCC overflow: %0d bytes in the output frames, %0d received, GCC_DROP %0d, %0d gaps, longest %0d",
                      expected.size(), got.size(), drops, gaps, gap_longest));
    endfunction

    // Close the m_client and m_gcc comparisons
    function void check_ports();
      int late;
      late = 0;
      foreach (predictor.clients[i]) if (predictor.clients[i].cycle < vif.cycle) late++;
      scoreboard.client_missing += late;
      env.report.check(scoreboard.client_matched > 0, "no m_client word matched the model");
      env.report.check(scoreboard.client_wrong == 0 && scoreboard.client_missing == 0 &&
                       scoreboard.client_extra == 0, $sformatf(
                       "m_client: %0d words differ, %0d missing, %0d extra, %0d match the model",
                       scoreboard.client_wrong, scoreboard.client_missing, scoreboard.client_extra,
                       scoreboard.client_matched));
      env.report.check(scoreboard.gcc_wrong == 0, $sformatf(
                       "m_gcc: %0d of %0d bytes differ from the model", scoreboard.gcc_wrong,
                       scoreboard.gcc_beats));
      if (scoreboard.gcc_srst_resets != 0)
        env.report.note($sformatf("m_gcc followed across %0d RX_SRST writes, %0d with a byte held",
                                  scoreboard.gcc_srst_resets, scoreboard.gcc_srst_holds));
      env.report.note($sformatf(
                      "m_client: %0d words match the model, m_gcc: %0d bytes, model: %0d frames, %0d corrected bits, %0d uncorrectable frames",
                      scoreboard.client_matched, scoreboard.gcc_beats, predictor.frame_ends.size(),
                      predictor.corrected_bits, predictor.uncorr_frames));
    endfunction
  endclass

endpackage
