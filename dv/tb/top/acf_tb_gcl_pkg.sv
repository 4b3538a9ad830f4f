// GCC, loopback and far-end test helpers

package acf_tb_gcl_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_model_pkg::*;
  import acf_rx_model_pkg::*;
  import acf_tb_pkg::*;
  import acf_tb_rx_pkg::*;

  localparam int GCC_FIFO_BYTES = 512;
  // Cycles from row pair 1 of a frame leaving the decoder to the write of its GCC byte 0
  localparam int GCC_WRITE_LAT = 4;
  localparam int SQUARE_SIDE = 5;
  localparam int SQUARE_FIRST_ROW = 64;
  localparam int MARKER_DAMAGE_BITS = 16;
  localparam int BEI_SUM_FAR_FRAMES = 600;

  // GCC bytes of one output frame, with the cycle in which its row pair 1 leaves the decoder
  typedef struct {
    longint cycle;
    int first;
    int count;
  } gcc_frame_t;

  // Output frame as row pair 0 leaves the window
  typedef struct {
    longint cycle;
    int block;
    logic [OH_FC_W-1:0] counter;
    bit bdi;
    int bei;
  } frame_start_t;

  // m_gcc ready pattern of one phase, drawn as runs of ready and stalled cycles
  class acf_gcc_ready_pattern;
    rand bit overflow;
    rand int ready_min;
    rand int ready_max;
    rand int stall_min;
    rand int stall_max;
    acf_tb_random runs;
    bit ready;
    int left;

    constraint c_runs {
      ready_min inside {[1 : 64]};
      ready_max inside {[1 : 400]};
      stall_min inside {[1 : 32]};
      stall_max inside {[1 : 600]};
      ready_min <= ready_max;
      stall_min <= stall_max;
    }

    // Mean ready share, from the mean run lengths
    constraint c_share {
      !overflow -> 10 * (ready_min + ready_max) >= 9 * (ready_min + ready_max + stall_min + stall_max);
      overflow -> 5 * (ready_min + ready_max) <= 2 * (ready_min + ready_max + stall_min + stall_max);
      overflow -> 10 * (ready_min + ready_max) >= ready_min + ready_max + stall_min + stall_max;
    }

    function new(int seed);
      runs = new(seed);
      ready = 1'b0;
      left = 0;
      this.srandom(seed);
    endfunction

    function int share();
      return 100 * (ready_min + ready_max) / (ready_min + ready_max + stall_min + stall_max);
    endfunction

    function string describe();
      return $sformatf("ready runs %0d..%0d, stalls %0d..%0d, about %0d%% ready%s", ready_min,
                       ready_max, stall_min, stall_max, share(), overflow ? ", overflow" : "");
    endfunction

    function bit next();
      while (left == 0) begin
        ready = !ready;
        left = ready ? ready_min + runs.below(ready_max - ready_min + 1) :
            stall_min + runs.below(stall_max - stall_min + 1);
      end
      left--;
      return ready;
    endfunction
  endclass

  // Far-end frames with squares and the event of a BEI sum test, in transmit frames counted
  // from the first UNCORR read at a take
  class acf_bei_sum_plan;
    rand int window;
    rand int window_after;
    rand int squares;
    rand int damage_percent;
    rand int lead_frames;
    rand int hold_frames;
    rand int tail_frames;
    rand int event_phase;
    rand int release_phase;
    rand int far_phase;
    acf_tb_random random;
    int damaged[$];

    constraint c_ranges {
      window inside {[W_MIN : W_MAX]};
      window_after inside {[W_MIN : W_MAX]};
      squares inside {[1 : 6]};
      damage_percent inside {[30 : 90]};
      lead_frames inside {[4 : 8]};
      hold_frames inside {[1 : 4]};
      tail_frames inside {[6 : 12]};
      event_phase inside {[20 : 290]};
      release_phase inside {[20 : 300]};
      far_phase inside {[0 : FRAME_WORDS - 1]};
    }

    function new(int seed);
      random = new(seed);
      this.srandom(seed);
    endfunction

    // Far-end frames with squares, counted from the first one sent
    function void post_randomize();
      damaged.delete();
      for (int f = 0; f < BEI_SUM_FAR_FRAMES; f++) if (random.percent(damage_percent)) damaged.push_back(f);
    endfunction

    function string describe();
      return $sformatf(
          "W %0d then %0d, %0d squares in %0d%% of the far-end frames, far end from word %0d, event after %0d frames at phase %0d, held %0d frames, released at phase %0d, %0d frames after",
          window, window_after, squares, damage_percent, far_phase, lead_frames, event_phase,
          hold_frames, release_phase, tail_frames);
    endfunction
  endclass

  // Far-end transmitter, driving rx_line_data over the looped line
  class acf_far_end;
    tb_vif_t vif;
    acf_line_channel line;
    acf_tx_model model;
    acf_channel shifter;
    acf_tb_random random;
    bit enabled;
    logic [1:0] chan;
    logic [OH_FC_W-1:0] counter;
    int word;
    frame_words_t words;
    bit bdi_plan[$];
    int bei_plan[$];
    bit bdi_of[int];
    int bei_of[int];
    int marker_damage;
    int square_counters[$];
    int squares;
    int frames_sent;

    // Flips on the looped line, by transmit frame counter and word
    bit damage_loop;
    int loop_flips[int][$];

    function new(tb_vif_t vif_in, acf_line_channel line_in, acf_bch code, int seed, int offset);
      vif = vif_in;
      line = line_in;
      model = new(code);
      shifter = new(seed, offset, 0.0);
      random = new(seed * 5 + 11);
      enabled = 1'b0;
      chan = CHAN_1X400;
      counter = OH_FC_W'(random.next());
      word = 0;
      marker_damage = 0;
      squares = 3;
      frames_sent = 0;
      damage_loop = 1'b0;
    endfunction

    // Square corners in rows clear of the overhead
    function void draw_square(output int row, output int column);
      row = SQUARE_FIRST_ROW + random.below(ROW_W - SQUARE_FIRST_ROW - SQUARE_SIDE);
      column = random.below(ROW_W - SQUARE_SIDE);
    endfunction

    // Flip squares of bits, which leave every row and column codeword they touch
    // with more errors than the code corrects
    function void add_squares();
      for (int s = 0; s < squares; s++) begin
        int row;
        int column;
        draw_square(row, column);
        for (int r = row; r < row + SQUARE_SIDE; r++)
        for (int c = column; c < column + SQUARE_SIDE; c++) words[r/2][ROW_W*(r%2)+c] ^= 1'b1;
      end
    endfunction

    // Plan the same squares on a frame of the looped line, which must run at offset 0
    function void add_loop_squares(int frame_counter);
      for (int s = 0; s < squares; s++) begin
        int row;
        int column;
        draw_square(row, column);
        for (int r = row; r < row + SQUARE_SIDE; r++)
        for (int c = column; c < column + SQUARE_SIDE; c++)
        loop_flips[frame_counter*FRAME_WORDS+r/2].push_back(ROW_W * (r % 2) + c);
      end
    endfunction

    function void build_frame();
      acf_tx_frame frame;
      frame = new();
      frame.counter = counter;
      frame.mode = '0;
      frame.mode.cur_chan = chan;
      frame.bdi = bdi_plan.size() != 0 ? bdi_plan.pop_front() : 1'b0;
      frame.bei = bei_plan.size() != 0 ? OH_BEI_W'(bei_plan.pop_front()) : '0;
      frame.gcc_count = random.below(GCC_BYTES_PER_FRAME + 1);
      for (int n = 0; n < frame.gcc_count; n++) frame.gcc[n] = 8'(random.next());
      foreach (frame.slots[j]) frame.slots[j] = random.word();
      model.encode_frame(frame, words);
      bdi_of[int'(counter)] = frame.bdi;
      bei_of[int'(counter)] = int'(frame.bei);

      // Break the marker beyond any threshold
      if (marker_damage > 0) begin
        words[0][MARKER_DAMAGE_BITS-1:0] ^= '1;
        marker_damage--;
      end
      foreach (square_counters[i]) if (square_counters[i] == int'(counter)) add_squares();
      frames_sent++;
    endfunction

    // Run after the line channel in each cycle and replace or damage its word
    task run();
      forever begin
        int cycle;
        line_t received;
        @(negedge vif.clk);
        #(CLOCK_PERIOD / 8);
        cycle = vif.cycle;

        // Damage the looped line
        if (!enabled) begin
          int key;
          if (!damage_loop || line.frame_counter < 0) continue;
          key = line.frame_counter * FRAME_WORDS + line.frame_word;
          if (!loop_flips.exists(key)) continue;
          received = vif.rx_line_data;
          foreach (loop_flips[key][i]) received[loop_flips[key][i]] ^= 1'b1;
          vif.rx_line_data = received;
          line.rx_ring[cycle%RX_RING] = received;
          if (line.keep_words) line.rx_sent[cycle] = received;
          continue;
        end

        // Send the far-end frames instead
        if (word == 0) build_frame();
        received = shifter.receive(words[word]);
        vif.rx_line_data = received;
        line.rx_ring[cycle%RX_RING] = received;
        if (line.keep_words) line.rx_sent[cycle] = received;
        word++;
        if (word == FRAME_WORDS) begin
          word = 0;
          counter++;
        end
      end
    endtask
  endclass

  // Replay the receive GCC FIFO with byte n of a frame written in D(f, 1) + GCC_WRITE_LAT + n.
  // A write finds the FIFO full when 512 bytes were written and not yet taken before its
  // cycle, and a take in the same cycle does not make room. Returns 0 when a take finds no
  // byte.
  function automatic bit replay_gcc_fifo(const ref gcc_frame_t frames[$],
                                         const ref logic [7:0] bytes[$], const ref int taken[$],
                                         output logic [7:0] delivered[$],
                                         output count_step_t drops[$]);
    longint write_cycle[$];
    int write_index[$];
    int occupancy;
    int w;
    int t;
    delivered.delete();
    drops.delete();
    foreach (frames[f])
    for (int n = 0; n < frames[f].count; n++) begin
      write_cycle.push_back(frames[f].cycle + GCC_WRITE_LAT + n);
      write_index.push_back(frames[f].first + n);
    end

    // Step through the cycles with a write or a take
    occupancy = 0;
    w = 0;
    t = 0;
    while (w < write_cycle.size() || t < taken.size()) begin
      longint cycle;
      bit added;
      cycle = w < write_cycle.size() ? write_cycle[w] : longint'(taken[t]);
      if (t < taken.size() && longint'(taken[t]) < cycle) cycle = taken[t];
      added = 1'b0;
      if (w < write_cycle.size() && write_cycle[w] == cycle) begin
        if (occupancy >= GCC_FIFO_BYTES) begin
          drops.push_back('{cycle: cycle, amount: 1});
        end else begin
          delivered.push_back(bytes[write_index[w]]);
          added = 1'b1;
        end
        w++;
      end
      if (t < taken.size() && longint'(taken[t]) == cycle) begin
        if (occupancy == 0) return 1'b0;
        occupancy--;
        t++;
      end
      if (added) occupancy++;
    end
    return 1'b1;
  endfunction

endpackage
