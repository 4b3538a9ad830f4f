// Arcata-FEC receive model

package acf_rx_model_pkg;

  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_model_pkg::*;

  localparam int RAW_RING = 16;
  localparam int SYN_QUEUES = 2 * 64;
  localparam int FM_QUEUE_BASE = SYN_QUEUES;
  localparam int ALL_QUEUES = SYN_QUEUES + 80;
  localparam int FORWARD_BASE = 0;
  localparam int BACKWARD_BASE = 64;
  localparam int NO_SET = -1;
  localparam int OUT_LAT = 6;
  localparam int ALIGN_LAT = 5;
  localparam int COMMIT_PHASE = 52;
  localparam int ISSUE_PHASES = 40;
  localparam int CHUNK_W = 64;
  localparam int CHUNKS_PER_PAIR = LINE_W / CHUNK_W;
  localparam int DECODE_CACHE_LIMIT = 400000;
  localparam int PAYLOAD_FIRST_PAIR = OH_BITS / INFO_W;
  localparam int CLIENT_SPAN = 3 * INFO_W;
  localparam int LOMF_RUN = 3;
  localparam int GCC_LAST_PAIR = (OH_GCC_LSB + 8 * GCC_BYTES_PER_FRAME - 1) / INFO_W;

  // Catch-up pairs, first row pair of each in frame order
  localparam int CATCHUP_FIRST[18] = '{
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

  // Tell whether a row pair leaves together with the next one in a frame of this gain
  function automatic bit catchup_doubles(int pair, int gain);
    for (int i = 0; i < gain && i < $size(CATCHUP_FIRST); i++) begin
      if (CATCHUP_FIRST[i] == pair) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Keep the slot counts apart from the design package, so that a fault in its table is caught
  function automatic int epoch_slots(int w);
    case (w)
      2, 3, 4: return 6;
      5: return 4;
      6: return 5;
      default: return 0;
    endcase
  endfunction

  // W of epoch m in a plan: the first value, then one change per epoch
  function automatic int planned_w(int w_plan[$], int change_epoch, int m);
    int step;
    if (m < change_epoch) return w_plan[0];
    step = m - change_epoch + 1;
    if (step >= w_plan.size()) step = w_plan.size() - 1;
    return w_plan[step];
  endfunction

  typedef logic [FM_SEG_W-1:0] segment_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [CLIENT_SPAN-1:0] client_span_t;

  // Queue entry, syndrome entries use the low bits of the value
  typedef struct {
    int       target;
    segment_t value;
  } queue_entry_t;

  // Core inputs of one cycle
  typedef struct {
    bit         srst;
    line_word_t pair;
    bit         primer;
    int         w;
    bit         bypass;
  } core_in_t;

  // Core outputs of one cycle
  typedef struct {
    longint   cycle;
    int       block;
    rx_word_t word;
    rx_word_t next_word;
    int       corr_ones;
    int       corr_zeros;
    bit       adjusting;
    bit       uncorr_valid;
    int       uncorr_count;
    int       deferred;
    int       w_in_use;
  } core_out_t;

  // Row pair on its way to the window output
  typedef struct {
    longint   cycle;
    int       block;
    int       gain;
    rx_word_t word;
    rx_word_t next_word;
    line_t    raw;
    line_t    next_raw;
    int       corr_ones;
    int       corr_zeros;
    bit       uncorr_valid;
    int       uncorr_count;
  } out_event_t;

  // Block waiting for or in output
  typedef struct {
    int     block;
    longint due;
    longint start;
    int     gain;
  } out_block_t;

  // Row pair as it left the window memory
  typedef struct {
    longint cycle;
    longint written;
    int     lock;
    int     block;
    int     pair;
    int     gain;
    bit     uncorr;
    line_t  data;
    line_t  raw;
  } pair_record_t;

  // Client word as it leaves the receive path
  typedef struct {
    longint             cycle;
    int                 lock;
    int                 frame;
    logic [OH_FC_W-1:0] counter;
    int                 slot;
    client_t            data;
    int                 dest;
    bit                 user;
  } client_record_t;

  // Overhead of an output frame
  typedef struct {
    int                  lock;
    int                  block;
    logic [OH_FC_W-1:0]  counter;
    mode_id_t            mode;
    bit                  bdi;
    logic [OH_BEI_W-1:0] bei;
    int                  gcc_count;
    logic [7:0]          gcc[GCC_BYTES_PER_FRAME];
    int                  chan;
    bit                  lomf;
    bit                  mode_mismatch;
    bit                  uncorr;
  } frame_record_t;

  // Received BEI of an output frame, taken with its row pair 0
  typedef struct {
    longint              cycle;
    int                  lock;
    int                  block;
    logic [OH_BEI_W-1:0] bei;
  } bei_record_t;

  // Seeded generator
  class acf_rx_random;
    logic [63:0] state;

    function new(int seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function logic [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int below(int limit);
      return int'(next() % 64'(limit));
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 1.0) / 9007199254740993.0;
    endfunction

    function line_t line();
      line_t value;
      for (int i = 0; i < LINE_W / 64; i++) value[64*i+:64] = next();
      return value;
    endfunction
  endclass

  // Line channel: errors, bursts and bit offset
  class acf_channel;
    acf_rx_random random;
    int offset;
    real ratio;
    longint next_error;
    longint sent_bits;
    line_t carry;
    int errors;
    int burst_frame[$];
    int burst_row[$];
    int burst_column[$];
    int burst_length[$];
    int burst_word[$];
    int burst_bit[$];
    int burst_bits[$];
    int random_bursts;
    int random_burst_max;
    int column_frame[$];
    int column_row[$];
    int column_column[$];
    int column_length[$];
    int period;

    function new(int seed, int bit_offset, real error_ratio);
      random = new(seed);
      offset = bit_offset;
      ratio = error_ratio;
      sent_bits = 0;
      errors = 0;
      carry = random.line();
      random_bursts = 0;
      random_burst_max = 0;
      period = 0;
      next_error = draw_gap() - 1;
    endfunction

    // Draw the distance to the next error bit
    function longint draw_gap();
      real u;
      if (ratio <= 0.0) return 64'sh3FFF_FFFF_FFFF_FFFF;
      u = random.uniform();
      return longint'($floor($ln(u) / $ln(1.0 - ratio))) + 1;
    endfunction

    // Flip L bits along row p of the block sent in a given frame
    function void add_row_burst(int frame, int row, int column, int length);
      burst_frame.push_back(frame);
      burst_row.push_back(row);
      burst_column.push_back(column);
      burst_length.push_back(length);
    endfunction

    // Flip L bits down column y of the block sent in a given frame
    function void add_column_burst(int frame, int row, int column, int length);
      column_frame.push_back(frame);
      column_row.push_back(row);
      column_column.push_back(column);
      column_length.push_back(length);
    endfunction

    // Flip consecutive bits of one line word of a frame
    function void add_word_burst(int frame, int word, int first, int length);
      burst_frame.push_back(frame);
      burst_row.push_back(-1 - word);
      burst_column.push_back(first);
      burst_length.push_back(length);
    endfunction

    // Corrupt one frame of line words in place
    function void corrupt(ref frame_words_t words, input int frame);
      foreach (burst_frame[i]) begin
        if (burst_frame[i] != frame) continue;
        if (burst_row[i] >= 0) begin
          int word;
          int base;
          word = burst_row[i] / 2;
          base = ROW_W * (burst_row[i] % 2);
          for (
              int c = burst_column[i]; c < burst_column[i] + burst_length[i] && c < ROW_W; c++
          ) begin
            words[word][base+c] ^= 1'b1;
            errors++;
          end
        end else begin
          int word;
          word = -1 - burst_row[i];
          for (
              int b = burst_column[i]; b < burst_column[i] + burst_length[i] && b < LINE_W; b++
          ) begin
            words[word][b] ^= 1'b1;
            errors++;
          end
        end
      end

      foreach (column_frame[i]) begin
        if (column_frame[i] != frame) continue;
        for (int x = column_row[i]; x < column_row[i] + column_length[i] && x < ROW_W; x++) begin
          words[x/2][ROW_W*(x%2)+column_column[i]] ^= 1'b1;
          errors++;
        end
      end

      // Flip the last bit of every period, counted over the whole stream
      if (period > 0) begin
        for (int k = 0; k < WORDS_PER_FRAME; k++)
        for (int b = 0; b < LINE_W; b++)
        if ((sent_bits + longint'(LINE_W * k + b)) % longint'(period) == longint'(period - 1)) begin
          words[k][b] ^= 1'b1;
          errors++;
        end
      end

      for (int n = 0; n < random_bursts; n++) begin
        int word;
        int first;
        int length;
        word   = random.below(WORDS_PER_FRAME);
        first  = random.below(LINE_W);
        length = 1 + random.below(random_burst_max);
        for (int b = first; b < first + length && b < LINE_W; b++) begin
          words[word][b] ^= 1'b1;
          errors++;
        end
      end

      for (int k = 0; k < WORDS_PER_FRAME; k++) begin
        while (next_error < sent_bits + LINE_W) begin
          words[k][int'(next_error-sent_bits)] ^= 1'b1;
          errors++;
          next_error += draw_gap();
        end
        sent_bits += LINE_W;
      end
    endfunction

    // Shift a corrupted word into the received stream
    function line_t receive(line_t sent);
      logic [2*LINE_W-1:0] joined;
      joined = {sent, carry} << offset;
      carry  = sent;
      return joined[2*LINE_W-1:LINE_W];
    endfunction
  endclass

  // Marker search and realignment of received words
  class acf_rx_frontend;
    int limit;

    function new();
      limit = 8;
    endfunction

    function int marker_distance(line_t first, line_t second, int offset);
      logic [2*LINE_W-1:0] joined;
      logic [OH_MARKER_W-1:0] candidate;
      joined = {second, first} >> offset;
      candidate = joined[OH_MARKER_W-1:0];
      return $countones(candidate ^ MARKER);
    endfunction

    // Lowest offset whose marker is within the limit, or -1
    function int find_offset(line_t first, line_t second);
      for (int offset = 0; offset < LINE_W; offset++)
      if (marker_distance(first, second, offset) <= limit) return offset;
      return -1;
    endfunction

    function line_t pair_at(line_t first, line_t second, int offset);
      logic [2*LINE_W-1:0] joined;
      joined = {second, first} >> offset;
      return joined[LINE_W-1:0];
    endfunction
  endclass

  // Applied flip with its syndrome and flip-map requests
  typedef struct {
    int        lane;
    bit        backward;
    int        syn_queue;
    int        syn_target;
    syndrome_t term;
    int        fm_queue;
    int        fm_target;
    int        fm_bit;
    int        syn_group;
    int        fm_group;
    bit        closing;
    int        crank;
    bit        accepted;
    bit        stored;
  } flip_t;

  // Closing flip kept in the closing store
  typedef struct {
    int block;
    int pair;
    int bit_index;
  } store_entry_t;

  // Group of flips bound for one queue
  typedef struct {
    bit       is_fm;
    bit       backward;
    int       queue;
    int       target;
    int       lane;
    segment_t value;
    int       rank;
    bit       merge;
    bit       fits;
    bit       whole;
    bit       taken;
    segment_t taken_value;
  } group_t;

  // Queue update at the end of the acceptance cycle
  typedef struct {
    int       queue;
    bit       merge;
    int       target;
    segment_t value;
  } queue_update_t;

  // Group acceptance over the 208 queues of one acceptance cycle
  class acf_acceptance;
    int depth[ALL_QUEUES];
    int new_max[ALL_QUEUES];
    int occ[ALL_QUEUES];
    bit pop[ALL_QUEUES];
    int tail[ALL_QUEUES];
    flip_t flips[$];
    group_t groups[$];
    bit lane_deferred[LANES];
    longint unfit_port[2];
    longint unfit_depth[2];
    bit closing;
    int cs_free;
    longint closing_stored;
    longint closing_lost;
    longint closing_inside;
    longint closing_pairs;
    longint closing_shared;
    longint closing_kept;

    function new();
      for (int kind = 0; kind < 2; kind++) begin
        unfit_port[kind]  = 0;
        unfit_depth[kind] = 0;
      end
      closing_stored = 0;
      closing_lost = 0;
      closing_inside = 0;
      closing_pairs = 0;
      closing_shared = 0;
      closing_kept = 0;
      for (int q = 0; q < ALL_QUEUES; q++) begin
        depth[q]   = (q < SYN_QUEUES) ? SYN_Q_DEPTH : FM_Q_DEPTH;
        new_max[q] = (q < SYN_QUEUES) ? SYN_NEW_MAX : FM_NEW_MAX;
      end
      clear();
    endfunction

    function void clear();
      for (int q = 0; q < ALL_QUEUES; q++) begin
        occ[q]  = 0;
        pop[q]  = 0;
        tail[q] = -1;
      end
      closing = 0;
      cs_free = CS_DEPTH;
      flips.delete();
      groups.delete();
      for (int l = 0; l < LANES; l++) lane_deferred[l] = 0;
    endfunction

    function bit has_tail(int queue);
      return occ[queue] - int'(pop[queue]) >= 1;
    endfunction

    // Add an eligible flip to its syndrome and flip-map groups
    function void add_flip(int lane, bit backward, int syn_queue, int syn_target, syndrome_t term,
                           int fm_queue, int fm_target, int fm_bit);
      flip_t flip;
      flip.lane       = lane;
      flip.backward   = backward;
      flip.syn_queue  = syn_queue;
      flip.syn_target = syn_target;
      flip.term       = term;
      flip.fm_queue   = fm_queue;
      flip.fm_target  = fm_target;
      flip.fm_bit     = fm_bit;
      flip.syn_group  = find_group(0, syn_queue, syn_target, 1);
      flip.fm_group   = find_group(1, fm_queue, fm_target, 1);
      flip.closing    = closing && backward;
      flip.crank      = 0;
      flip.accepted   = 0;
      flip.stored     = 0;
      groups[flip.syn_group].backward = backward;
      groups[flip.fm_group].backward = backward;
      groups[flip.syn_group].value ^= segment_t'(term);
      groups[flip.fm_group].value[fm_bit] = 1'b1;
      if (lane < groups[flip.syn_group].lane) groups[flip.syn_group].lane = lane;
      if (lane < groups[flip.fm_group].lane) groups[flip.fm_group].lane = lane;
      flips.push_back(flip);
    endfunction

    // Group of a queue and target, a new one unless shared
    function int find_group(bit is_fm, int queue, int target, bit shared);
      group_t group;
      if (shared)
        foreach (groups[g])
        if (groups[g].is_fm == is_fm && groups[g].queue == queue && groups[g].target == target)
          return g;
      group.is_fm = is_fm;
      group.queue = queue;
      group.target = target;
      group.lane = LANES;
      group.value = '0;
      group.rank = 0;
      group.merge = 0;
      group.fits = 0;
      group.whole = 0;
      group.taken = 0;
      group.taken_value = '0;
      groups.push_back(group);
      return groups.size() - 1;
    endfunction

    // Order two groups of one queue: backward first, then lowest member lane, then target
    function bit ranks_before(int a, int b);
      if (groups[a].backward != groups[b].backward) return groups[a].backward;
      if (groups[a].lane != groups[b].lane) return groups[a].lane < groups[b].lane;
      if (groups[a].target != groups[b].target) return groups[a].target < groups[b].target;
      return a < b;
    endfunction

    // Rank, fit and accept every flip, return the deferred lanes
    function int judge();
      int count;

      // Rank the groups of every queue
      foreach (groups[g]) begin
        int rank;
        rank = 0;
        foreach (groups[h])
        if (h != g && groups[h].queue == groups[g].queue && ranks_before(h, g)) rank++;
        groups[g].rank = rank;
      end

      // Fit every group against its queue
      foreach (groups[g]) begin
        int q;
        int n;
        int free;
        q = groups[g].queue;
        n = groups[g].rank;
        free = depth[q] - occ[q] + int'(pop[q]);
        if (!groups[g].is_fm) begin
          groups[g].fits = n < new_max[q] && n < free;
        end else begin
          int m;
          groups[g].merge = has_tail(q) && groups[g].target == tail[q];
          m = 0;
          foreach (groups[h])
          if (groups[h].queue == q && groups[h].rank < n && has_tail(
                  q
              ) && groups[h].target == tail[q])
            m = 1;
          if (closing && !groups[g].backward) begin
            if (n < new_max[q] && !groups[g].merge && n - m < free && n - m >= free - int'(FM_KEEP))
              closing_kept++;
            free -= FM_KEEP;
          end
          groups[g].fits = n < new_max[q] && (groups[g].merge || n - m < free);
        end
      end

      // Count the groups that do not fit by cause
      foreach (groups[g]) begin
        if (groups[g].fits) continue;
        if (groups[g].rank >= new_max[groups[g].queue]) unfit_port[groups[g].is_fm]++;
        else unfit_depth[groups[g].is_fm]++;
      end

      // Accept a syndrome group whole when it and the flip-map groups of its flips fit
      foreach (groups[g]) if (!groups[g].is_fm) groups[g].whole = groups[g].fits;
      foreach (flips[f])
      if (!groups[flips[f].fm_group].fits) groups[flips[f].syn_group].whole = 0;
      // Rank the closing flips by lane, then by position, and store those not accepted
      foreach (flips[f]) begin
        if (!flips[f].closing) continue;
        foreach (flips[h])
        if (flips[h].closing && (flips[h].lane < flips[f].lane || (flips[h].lane == flips[f].lane
            && flips[h].syn_target < flips[f].syn_target)))
          flips[f].crank++;
      end
      count = 0;
      foreach (flips[f]) begin
        flips[f].accepted = groups[flips[f].syn_group].whole;
        flips[f].stored = flips[f].closing && !flips[f].accepted && flips[f].crank < cs_free;
        if (!flips[f].accepted && !flips[f].stored) lane_deferred[flips[f].lane] = 1;
        if (flips[f].stored) closing_stored++;
        if (!flips[f].accepted && !flips[f].stored && flips[f].closing) closing_lost++;
      end
      for (int l = 0; l < LANES; l++) if (lane_deferred[l]) count++;

      // Values of the accepted groups
      foreach (flips[f]) begin
        int s;
        int m;
        if (!flips[f].accepted) continue;
        s = flips[f].syn_group;
        m = flips[f].fm_group;
        groups[s].taken = 1;
        groups[s].taken_value ^= segment_t'(flips[f].term);
        groups[m].taken = 1;
        groups[m].taken_value[flips[f].fm_bit] = 1'b1;
      end
      return count;
    endfunction

    // Count the closing flips lost although the store had room for every closing flip
    function int closing_check();
      int count;
      int closing_flips;
      bit seen[ALL_QUEUES];
      int per_queue[ALL_QUEUES];
      for (int q = 0; q < ALL_QUEUES; q++) begin
        seen[q] = 0;
        per_queue[q] = 0;
      end
      foreach (groups[g]) begin
        if (!groups[g].backward) continue;
        per_queue[groups[g].queue]++;
        seen[groups[g].queue] = 1;
      end
      foreach (groups[g])
      if (groups[g].is_fm && !groups[g].backward && seen[groups[g].queue]) closing_shared++;
      for (int q = 0; q < SYN_QUEUES; q++) if (per_queue[q] >= 2) closing_pairs++;

      closing_flips = 0;
      foreach (flips[f]) if (flips[f].closing) closing_flips++;
      count = 0;
      if (closing_flips <= cs_free)
        foreach (flips[f]) if (flips[f].closing && !flips[f].accepted && !flips[f].stored) count++;
      closing_inside += count;
      return count;
    endfunction

    // Queue updates of the accepted groups in rank order
    function void updates(ref queue_update_t list[$]);
      int order[$];
      list.delete();
      foreach (groups[g]) if (groups[g].taken) order.push_back(g);
      order.sort() with (groups[item].queue * 1000 + groups[item].rank);
      foreach (order[i]) begin
        queue_update_t update;
        group_t group;
        group = groups[order[i]];
        update.queue = group.queue;
        update.merge = group.merge;
        update.target = group.target;
        update.value = group.taken_value;
        list.push_back(update);
      end
    endfunction
  endclass

  // Decoding core, cycle by cycle
  class acf_core_model;
    acf_bch bch;
    acf_acceptance acceptance;
    syndrome_t pos_syn[CW_LEN];
    decode_result_t decode_cache[syndrome_t];

    // Cycle and run state
    longint now;
    bit running;
    longint start;
    int epoch;
    longint epoch_start;
    int w_now;
    int w_before;
    int oldest;
    int oldest_before;
    bit growth;
    int slot_count;
    int slot_set[SLOTS_PER_EPOCH];
    int retire_first;
    int retire_count;
    int w_shown;
    int deferred_shown;

    // Delay line, raw blocks by number since the primer
    row_t raw_rows[RAW_RING][ROW_W];
    row_t raw_cols[RAW_RING][ROW_W];
    int raw_block;
    bit raw_active;
    longint arrival[RAW_RING];

    // Generator writes in flight
    longint gen_cycle[$];
    int gen_block[$];
    int gen_pair[$];

    // Set memories
    int owner[SET_MEMS];
    syndrome_t memory[SET_MEMS][CW_PER_SET];
    syndrome_t gen_syn[SET_MEMS][CW_PER_SET];
    syndrome_t expected[CW_PER_SET];

    // Applied flips by block, and primer flips
    line_t applied[RAW_RING][WORDS_PER_FRAME];
    line_t primer_flips[WORDS_PER_FRAME];

    // Queues: 64 forward, 64 backward, 80 flip-map
    queue_entry_t queues[ALL_QUEUES][$];
    bit fm_busy[FM_BANKS];
    int fm_busy_addr[FM_BANKS];
    segment_t fm_busy_mask[FM_BANKS];
    segment_t fm_busy_data[FM_BANKS];
    segment_t fm_ram[FM_BANKS][FM_WORDS];
    bit fm_tag[FM_BANKS][FM_WORDS];

    // Closing store, entries written this cycle, and the stored flips of each block
    store_entry_t store[$];
    store_entry_t store_new[$];
    line_t stored_bits[RAW_RING][WORDS_PER_FRAME];
    syndrome_t stored_cross[CW_PER_SET];
    bit stored_row[CW_PER_SET];
    int stored_cross_set;
    int max_store_occ;

    // Crossing updates of the running slot
    syndrome_t cross_applied[2][CW_PER_SET];
    syndrome_t cross_committed[2][CW_PER_SET];

    // Own write-backs of the last acceptance cycle, written a cycle later
    bit own_held;
    int own_held_set;
    int own_held_issue;
    syndrome_t own_held_delta[LANES];

    // Lane results between issue and acceptance
    bit pipe_valid[16];
    int pipe_set[16];
    int pipe_slot[16];
    int pipe_issue[16];
    decode_result_t pipe_result[16][LANES];

    // Block table and output sequencer
    bit table_flag[int];
    int table_count[int];
    longint table_scan[int];
    out_block_t out_blocks[$];
    int out_next_pair;
    longint out_next_cycle;
    longint last_start;
    int last_gain;
    bit first_closed;
    bit out_started;
    bit bypass_frame;
    out_event_t pending[$];
    line_t view[SET_MEMS][WORDS_PER_FRAME];
    int view_block[SET_MEMS];

    // Statistics and records
    int errors;
    int checks;
    longint deferred_total;
    longint dropped_total;
    longint primer_total;
    longint applied_total;
    longint decodes;
    longint forwarded_busy;
    longint forwarded_queue;
    int max_syn_occ;
    int max_fm_occ;
    longint pause_cycles;
    int catchup_frames;
    pair_record_t records[$];
    bit keep_records;
    int lock_count;

    function new(acf_bch code);
      bch = code;
      acceptance = new();
      for (int p = 0; p < CW_LEN; p++) pos_syn[p] = bch.position_syndrome_of(p);
      now = 0;
      errors = 0;
      checks = 0;
      deferred_total = 0;
      dropped_total = 0;
      primer_total = 0;
      applied_total = 0;
      decodes = 0;
      forwarded_busy = 0;
      forwarded_queue = 0;
      max_syn_occ = 0;
      max_fm_occ = 0;
      keep_records = 1;
      lock_count = 0;
      raw_active = 0;
      raw_block = 0;
      deferred_shown = 0;
      max_store_occ = 0;
      for (int i = 0; i < RAW_RING; i++)
        for (int k = 0; k < WORDS_PER_FRAME; k++) begin
          applied[i][k] = '0;
          stored_bits[i][k] = '0;
        end
      reset_core();
    endfunction

    function void fail(string what);
      errors++;
      if (errors <= 20) $display("acf_core_model: ERROR at cycle %0d: %s", now, what);
    endfunction

    function void expect_true(bit ok, string what);
      checks++;
      if (!ok) fail(what);
    endfunction

    // Return to idle, as after a flush
    function void reset_core();
      running = 0;
      epoch = 0;
      w_now = 0;
      w_before = 0;
      w_shown = 0;
      slot_count = 0;
      retire_count = 0;
      growth = 0;
      for (int i = 0; i < SET_MEMS; i++) begin
        owner[i] = NO_SET;
        view_block[i] = NO_SET;
        for (int r = 0; r < CW_PER_SET; r++) begin
          memory[i][r]  = '0;
          gen_syn[i][r] = '0;
        end
      end
      for (int q = 0; q < ALL_QUEUES; q++) queues[q].delete();
      for (int b = 0; b < FM_BANKS; b++) begin
        fm_busy[b] = 0;
        fm_busy_addr[b] = 0;
        fm_busy_mask[b] = '0;
        fm_busy_data[b] = '0;
        for (int a = 0; a < FM_WORDS; a++) begin
          fm_tag[b][a] = 0;
          fm_ram[b][a] = '0;
        end
      end
      for (int i = 0; i < 16; i++) pipe_valid[i] = 0;
      own_held = 0;
      store.delete();
      store_new.delete();
      clear_stored_cross();
      for (int k = 0; k < WORDS_PER_FRAME; k++) primer_flips[k] = '0;
      table_flag.delete();
      table_count.delete();
      table_scan.delete();
      out_blocks.delete();
      pending.delete();
      gen_cycle.delete();
      gen_block.delete();
      gen_pair.delete();
      out_next_pair = 0;
      first_closed = 0;
      out_started = 0;
      last_gain = 0;
      last_start = 0;
      bypass_frame = 0;
      pause_cycles = 0;
      catchup_frames = 0;
      clear_cross();
    endfunction

    function void clear_cross();
      for (int d = 0; d < 2; d++)
      for (int r = 0; r < CW_PER_SET; r++) begin
        cross_applied[d][r]   = '0;
        cross_committed[d][r] = '0;
      end
    endfunction

    function void clear_stored_cross();
      stored_cross_set = NO_SET;
      for (int r = 0; r < CW_PER_SET; r++) begin
        stored_cross[r] = '0;
        stored_row[r] = 0;
      end
    endfunction

    function longint epoch_cycle(int m);
      return start + longint'(START_TO_EPOCH) + longint'(EPOCH_CYCLES) * longint'(m - 2);
    endfunction

    // Cycle of the generator write of pair k of set t
    function longint write_cycle(int t, int k);
      return start + longint'(EPOCH_CYCLES) * longint'(t - 1) + longint'(k);
    endfunction

    function int fm_bank(int x, int y);
      int k;
      int b;
      k = x / 2;
      b = ROW_W * (x % 2) + y;
      return (k % FM_ROWS) * FM_COLS + ((b / FM_SEG_W) + k) % FM_COLS;
    endfunction

    function int fm_word(int block, int k);
      return FM_WORDS_PER_BLOCK * (block % BLOCK_SLOTS) + k / FM_ROWS;
    endfunction

    function decode_result_t decode(syndrome_t syn);
      decode_result_t result;
      if (decode_cache.exists(syn)) return decode_cache[syn];
      if (decode_cache.size() > DECODE_CACHE_LIMIT) decode_cache.delete();
      result = bch.decode(syn);
      decode_cache[syn] = result;
      decodes++;
      return result;
    endfunction

    // Read a set memory word, zero when the set is not stored
    function syndrome_t read_set(int set, int r);
      int index;
      index = set % SET_MEMS;
      if (owner[index] != set) begin
        fail($sformatf("read of set %0d, memory %0d holds %0d", set, index, owner[index]));
        return '0;
      end
      if (own_held && own_held_set == set && r / LANES == own_held_issue)
        fail($sformatf("read of set %0d codeword %0d before its own write-back lands", set, r));
      return memory[index][r];
    endfunction

    function void write_set(int set, int r, syndrome_t delta, string who);
      int index;
      index = set % SET_MEMS;
      if (owner[index] != set) begin
        fail($sformatf("%s write to set %0d, memory %0d holds %0d", who, set, index, owner[index]));
        return;
      end
      memory[index][r] ^= delta;
    endfunction

    // Handling of a flip by the state of its block
    function flip_kind_e flip_kind(int block, int slot);
      if (block == 0) return FLIP_OWN;
      if (block >= oldest) return FLIP_APPLY;
      if (block == oldest - 1 && slot == 0 && !growth) return FLIP_APPLY;
      return FLIP_DROP;
    endfunction

    // Delay line write of an aligned row pair
    function void store_pair(line_word_t pair, bit primer);
      int slot;
      if (!pair.valid) return;
      if (primer && pair.word == 0) begin
        raw_block  = 0;
        raw_active = 1;
      end else if (pair.word == 0 && raw_active) begin
        raw_block++;
      end
      if (!raw_active) return;
      slot = raw_block % RAW_RING;
      if (pair.word == 0) arrival[slot] = now;
      raw_rows[slot][2*pair.word]   = pair.data[ROW_W-1:0];
      raw_rows[slot][2*pair.word+1] = pair.data[LINE_W-1:ROW_W];

      // Transpose a complete block for its column half
      if (pair.word == WORDS_PER_FRAME - 1) begin
        for (int c = 0; c < ROW_W; c++)
        for (int x = 0; x < ROW_W; x++) raw_cols[slot][c][x] = raw_rows[slot][x][c];
      end

      if (!primer) begin
        gen_cycle.push_back(now + GEN_LAT);
        gen_block.push_back(raw_block);
        gen_pair.push_back(int'(pair.word));
      end
    endfunction

    // Syndromes of words 2k and 2k+1 of the forming set
    function void generator_write(int set, int k);
      int index;
      index = set % SET_MEMS;
      if (owner[index] != set) begin
        fail($sformatf("generator write to set %0d, memory holds %0d", set, owner[index]));
        return;
      end
      for (int r = 2 * k; r <= 2 * k + 1; r++) begin
        syndrome_t syn;
        syn = bch.syndrome({raw_rows[set%RAW_RING][r], raw_cols[(set-1)%RAW_RING][r]});
        gen_syn[index][r] = syn;
        memory[index][r] ^= syn;
      end
    endfunction

    // Adopt W and lay out the epoch
    function void begin_epoch(int w_requested);
      int w_taken;
      epoch++;
      epoch_start = now;
      w_taken = w_requested < W_MIN ? W_MIN : (w_requested > W_MAX ? W_MAX : w_requested);
      w_before = w_now;
      oldest_before = oldest;
      w_now = (w_taken < w_before + 1) ? w_taken : w_before + 1;
      oldest = epoch - w_now + 1;
      growth = (w_now == w_before + 1);
      retire_first = oldest_before;
      retire_count = oldest - oldest_before;
      slot_count = epoch_slots(w_now);
      for (int j = 0; j < slot_count; j++) begin
        case (w_now)
          2: slot_set[j] = oldest;
          3: slot_set[j] = oldest + j % 2;
          4: slot_set[j] = oldest + j % 3;
          default: slot_set[j] = oldest + j;
        endcase
      end
      expect_true(retire_count >= 0 && retire_count <= int'(MAX_RETIRE),
                  "retire count out of range");
    endfunction

    // Flip-map word as the output merge forms it
    function segment_t fm_merged(int bank, int addr, bit count_forward);
      segment_t value;
      value = fm_tag[bank][addr] ? fm_ram[bank][addr] : '0;
      if (fm_busy[bank] && fm_busy_addr[bank] == addr) begin
        value ^= fm_busy_mask[bank];
        if (count_forward) forwarded_busy++;
      end
      foreach (queues[FM_QUEUE_BASE+bank][e]) begin
        if (queues[FM_QUEUE_BASE+bank][e].target == addr) begin
          value ^= queues[FM_QUEUE_BASE+bank][e].value;
          if (count_forward) forwarded_queue++;
        end
      end
      return value;
    endfunction

    function line_t pair_flips(int block, int k, bit count_forward);
      line_t flips;
      for (int segment = 0; segment < FM_COLS; segment++) begin
        int bank;
        bank = (k % FM_ROWS) * FM_COLS + (segment + k) % FM_COLS;
        flips[FM_SEG_W*segment+:FM_SEG_W] = fm_merged(bank, fm_word(block, k), count_forward);
      end
      return flips;
    endfunction

    // Closing store entries of a row pair as the output merge applies them
    function line_t store_flips(int block, int k);
      line_t flips;
      flips = '0;
      foreach (store[e]) if (store[e].block == block && store[e].pair == k) flips[store[e].bit_index] ^= 1'b1;
      return flips;
    endfunction

    // Corrected view of a block for the syndrome invariant
    function void load_view(int block);
      int index;
      index = block % SET_MEMS;
      if (view_block[index] == block) return;
      for (int k = 0; k < WORDS_PER_FRAME; k++)
      view[index][k] = (block == 0) ? primer_flips[k]
          : pair_flips(block, k, 0) ^ stored_bits[block%RAW_RING][k];
      view_block[index] = block;
    endfunction

    // Stored syndromes against the syndromes of the corrected data
    function void check_syndromes();
      for (int index = 0; index < SET_MEMS; index++) view_block[index] = NO_SET;
      for (int index = 0; index < SET_MEMS; index++) begin
        int set;
        int wrong;
        set = owner[index];
        if (set == NO_SET || set == epoch) continue;
        for (int r = 0; r < CW_PER_SET; r++) begin
          expected[r] = gen_syn[index][r];
          if (set == stored_cross_set) expected[r] ^= stored_cross[r];
        end
        load_view(set - 1);
        for (int k = 0; k < WORDS_PER_FRAME; k++)
        for (int h = 0; h < CHUNKS_PER_PAIR; h++) begin
          chunk_t chunk;
          chunk = view[(set-1)%SET_MEMS][k][CHUNK_W*h+:CHUNK_W];
          if (chunk == 0) continue;
          for (int i = 0; i < CHUNK_W; i++) begin
            int b;
            if (!chunk[i]) continue;
            b = CHUNK_W * h + i;
            expected[b%ROW_W] ^= pos_syn[2*k+b/ROW_W];
          end
        end
        load_view(set);
        for (int k = 0; k < WORDS_PER_FRAME; k++)
        for (int h = 0; h < CHUNKS_PER_PAIR; h++) begin
          chunk_t chunk;
          chunk = view[set%SET_MEMS][k][CHUNK_W*h+:CHUNK_W];
          if (chunk == 0) continue;
          for (int i = 0; i < CHUNK_W; i++) begin
            int b;
            if (!chunk[i]) continue;
            b = CHUNK_W * h + i;
            expected[2*k+b/ROW_W] ^= pos_syn[ROW_W+b%ROW_W];
          end
        end
        wrong = 0;
        for (int r = 0; r < CW_PER_SET; r++) if (memory[index][r] != expected[r]) wrong++;
        expect_true(wrong == 0, $sformatf(
                    "set %0d: %0d stored syndromes differ from the corrected data", set, wrong));
      end
    endfunction

    // Slot commits against the crossing terms of its applied flips
    function void check_crossing(int slot);
      int wrong;
      wrong = 0;
      for (int d = 0; d < 2; d++)
      for (int r = 0; r < CW_PER_SET; r++)
      if (cross_applied[d][r] != cross_committed[d][r]) wrong++;
      for (int q = 0; q < SYN_QUEUES; q++) if (queues[q].size() != 0) wrong++;
      expect_true(wrong == 0, $sformatf(
                  "slot %0d of epoch %0d: %0d crossing words not committed once", slot, epoch, wrong
                  ));
      clear_cross();
    endfunction

    // Flip-map words of a block slot against the applied flips, before the tags clear
    function void check_block_slot(int slot_index, int block);
      int wrong;
      wrong = 0;
      for (int bank = 0; bank < FM_BANKS; bank++) begin
        if (fm_busy[bank] && fm_busy_addr[bank] / FM_WORDS_PER_BLOCK == slot_index) wrong++;
        foreach (queues[FM_QUEUE_BASE+bank][e])
        if (queues[FM_QUEUE_BASE+bank][e].target / FM_WORDS_PER_BLOCK == slot_index) wrong++;
      end
      if (block >= 1) begin
        for (int k = 0; k < WORDS_PER_FRAME; k++) begin
          line_t stored;
          for (int segment = 0; segment < FM_COLS; segment++) begin
            int bank;
            int addr;
            bank = (k % FM_ROWS) * FM_COLS + (segment + k) % FM_COLS;
            addr = fm_word(block, k);
            stored[FM_SEG_W*segment+:FM_SEG_W] = fm_tag[bank][addr] ? fm_ram[bank][addr] : '0;
          end
          if (stored != (applied[block%RAW_RING][k] ^ stored_bits[block%RAW_RING][k])) wrong++;
        end
      end
      expect_true(
          wrong == 0, $sformatf(
          "block slot %0d (block %0d): %0d flip-map words wrong at clear", slot_index, block, wrong
          ));
    endfunction

    // Close blocks and fix their output start
    function void close_blocks(longint due);
      for (int t = retire_first; t < retire_first + retire_count; t++) begin
        out_block_t entry;
        longint follow;
        entry.block = t;
        entry.due   = due;
        if (!first_closed) begin
          entry.start  = due;
          first_closed = 1;
        end else begin
          follow = last_start + longint'(EPOCH_CYCLES) - longint'(last_gain);
          entry.start = (due > follow) ? due : follow;
          if (entry.start > follow) pause_cycles += entry.start - follow;
        end
        entry.gain = (entry.start - due > longint'(CATCHUP_PAIRS)) ? CATCHUP_PAIRS : int'(entry.start - due);
        if (entry.gain > 0) catchup_frames++;
        last_start = entry.start;
        last_gain  = entry.gain;
        if (out_blocks.size() == 0) begin
          out_next_pair  = 0;
          out_next_cycle = entry.start;
        end
        out_blocks.push_back(entry);
      end
    endfunction

    // Row pairs read from the window this cycle
    function void output_reads(ref int blocks[$], ref int pairs[$]);
      out_block_t entry;
      blocks.delete();
      pairs.delete();
      if (out_blocks.size() == 0) return;
      entry = out_blocks[0];
      if (now != out_next_cycle) return;
      blocks.push_back(entry.block);
      pairs.push_back(out_next_pair);
      if (catchup_doubles(out_next_pair, entry.gain)) begin
        blocks.push_back(entry.block);
        pairs.push_back(out_next_pair + 1);
      end
    endfunction

    function void advance_output(int read_count);
      out_next_pair += read_count;
      out_next_cycle++;
      if (out_next_pair == WORDS_PER_FRAME) begin
        void'(out_blocks.pop_front());
        out_next_pair = 0;
        if (out_blocks.size() != 0) out_next_cycle = out_blocks[0].start;
      end
    endfunction

    // Build the output row pairs read this cycle
    function void read_output(int blocks[$], int pairs[$], bit bypass);
      out_event_t event_value;
      int block;
      block = blocks[0];
      event_value.cycle = now + OUT_LAT;
      event_value.block = block;
      event_value.gain = out_blocks[0].gain;
      event_value.word = '0;
      event_value.next_word = '0;
      event_value.raw = '0;
      event_value.next_raw = '0;
      event_value.corr_ones = 0;
      event_value.corr_zeros = 0;
      event_value.uncorr_valid = 0;
      event_value.uncorr_count = 0;
      if (pairs[0] == 0) bypass_frame = bypass;
      foreach (pairs[i]) begin
        int k;
        int slot;
        line_t raw;
        line_t flips;
        rx_word_t word;
        k = pairs[i];
        slot = block % RAW_RING;
        raw = {raw_rows[slot][2*k+1], raw_rows[slot][2*k]};
        flips = pair_flips(block, k, 1) ^ store_flips(block, k);
        for (int e = store.size() - 1; e >= 0; e--)
        if (store[e].block == block && store[e].pair == k) store.delete(e);
        expect_true(flips == applied[slot][k], $sformatf(
                    "merged flips of block %0d pair %0d", block, k));
        expect_true(now - arrival[slot] - longint'(k) < longint'(DL_ROW_PAIRS), $sformatf(
                    "block %0d pair %0d overwritten in the delay line", block, k));
        word.valid = 1;
        word.sof = (k == 0);
        word.word = WORD_IDX_W'(k);
        word.uncorr = 1'b0;
        word.data = bypass_frame ? raw : raw ^ flips;
        event_value.corr_ones += $countones(raw & flips);
        event_value.corr_zeros += $countones(~raw & flips);
        if (k == WORDS_PER_FRAME - 1) event_value.uncorr_valid = 1;
        if (i == 0) begin
          event_value.word = word;
          event_value.raw  = raw;
        end else begin
          event_value.next_word = word;
          event_value.next_raw  = raw;
        end
      end
      pending.push_back(event_value);
    endfunction

    // Slot running in the current cycle, or -1
    function int slot_now(output int phase);
      longint offset;
      phase = 0;
      if (epoch < 2) return -1;
      offset = now - epoch_start;
      if (offset >= longint'(slot_count * SLOT_CYCLES)) return -1;
      phase = int'(offset % SLOT_CYCLES);
      return int'(offset / SLOT_CYCLES);
    endfunction

    // One cycle of the core
    function core_out_t step(core_in_t in);
      core_out_t out;
      bit gen_valid;
      int gen_set;
      int gen_k;
      bit flush;

      // Outputs of this cycle
      out.cycle = now;
      out.block = 0;
      out.word = '0;
      out.next_word = '0;
      out.corr_ones = 0;
      out.corr_zeros = 0;
      out.uncorr_valid = 0;
      out.uncorr_count = 0;
      out.deferred = deferred_shown;
      out.w_in_use = w_shown;
      deferred_shown = 0;
      out.adjusting = out_started;
      if (pending.size() != 0 && pending[0].cycle == now) begin
        out_event_t event_value;
        event_value = pending.pop_front();

        // Take the flag from the block table in R + 5, after its scan
        if (event_value.word.sof) begin
          expect_true(table_scan.exists(event_value.block
                      ) && table_scan[event_value.block] + 2 <= now, $sformatf(
                      "block %0d output before its scan", event_value.block));
        end
        if (table_flag.exists(event_value.block)) begin
          event_value.word.uncorr = table_flag[event_value.block];
          event_value.next_word.uncorr = event_value.next_word.valid && table_flag[event_value.block];
          if (event_value.uncorr_valid) event_value.uncorr_count = table_count[event_value.block];
        end
        out.block = event_value.block;
        out.word = event_value.word;
        out.next_word = event_value.next_word;
        out.corr_ones = event_value.corr_ones;
        out.corr_zeros = event_value.corr_zeros;
        out.uncorr_valid = event_value.uncorr_valid;
        out.uncorr_count = event_value.uncorr_count;
        out.adjusting = event_value.gain > 0;
        out_started = 1;
        if (keep_records) begin
          pair_record_t record;
          record.cycle = now;
          record.lock = lock_count;
          record.block = event_value.block;
          record.gain = event_value.gain;
          record.pair = int'(event_value.word.word);
          record.written = write_cycle(record.block, record.pair);
          record.uncorr = event_value.word.uncorr;
          record.data = event_value.word.data;
          record.raw = event_value.raw;
          records.push_back(record);
          if (event_value.next_word.valid) begin
            record.pair = int'(event_value.next_word.word);
            record.written = write_cycle(record.block, record.pair);
            record.data = event_value.next_word.data;
            record.raw = event_value.next_raw;
            records.push_back(record);
          end
        end
      end

      // Generator write of this cycle
      gen_valid = 0;
      gen_set = 0;
      gen_k = 0;
      if (gen_cycle.size() != 0 && gen_cycle[0] == now) begin
        gen_valid = 1;
        gen_set = gen_block.pop_front();
        gen_k = gen_pair.pop_front();
        void'(gen_cycle.pop_front());
      end
      store_pair(in.pair, in.primer);

      // Flush on a missing write or a soft reset
      flush = in.srst || (running && !gen_valid);
      if (flush) begin
        if (in.srst) begin
          raw_active = 0;
          gen_cycle.delete();
          gen_block.delete();
          gen_pair.delete();
        end
        reset_core();
        now++;
        return out;
      end

      // Start on pair 0 of set 1
      if (!running) begin
        if (!gen_valid || gen_set != 1 || gen_k != 0) begin
          now++;
          return out;
        end
        running = 1;
        lock_count++;
        start = now;
        epoch_start = now;
        epoch = 1;
        w_now = 1;
        oldest = 1;
        owner[1] = 1;
        w_shown = 1;
      end
      expect_true(write_cycle(gen_set, gen_k) == now, "generator write out of step");

      cycle_running(in, gen_set, gen_k);
      now++;
      return out;
    endfunction

    // Schedule, decode, accept, commit and output in a running cycle
    function void cycle_running(core_in_t in, int gen_set, int gen_k);
      int read_blocks[$];
      int read_pairs[$];
      bit bank_read[FM_BANKS];
      bit fm_pop[FM_BANKS];
      bit fm_write[FM_BANKS];
      int slot;
      int phase;
      int set;
      int accept_index;
      int deferred_count;
      queue_update_t updates[$];
      syndrome_t own_delta[LANES];
      int own_set;
      bit own_taken;
      int own_issue;
      longint phase_epoch;

      // Epoch start
      if (now == epoch_cycle(epoch + 1)) begin
        begin_epoch(in.w);
      end
      phase_epoch = now - epoch_start;
      slot = slot_now(phase);
      set = (slot >= 0) ? slot_set[slot] : 0;

      // Flip-map port of every bank
      output_reads(read_blocks, read_pairs);
      for (int b = 0; b < FM_BANKS; b++) bank_read[b] = 0;
      foreach (read_pairs[i])
      for (int c = 0; c < FM_COLS; c++) bank_read[(read_pairs[i]%FM_ROWS)*FM_COLS+c] = 1;
      for (int b = 0; b < FM_BANKS; b++) begin
        fm_write[b] = !bank_read[b] && fm_busy[b];
        fm_pop[b]   = !bank_read[b] && !fm_busy[b] && queues[FM_QUEUE_BASE+b].size() != 0;
      end

      // Queues are empty at every slot start
      if (slot >= 0 && phase == 0) begin
        int busy_queues;
        busy_queues = 0;
        for (int q = 0; q < SYN_QUEUES; q++) if (queues[q].size() != 0) busy_queues++;
        expect_true(busy_queues == 0, $sformatf(
                    "%0d syndrome queues busy at a slot start", busy_queues));
      end

      // Issue: read and decode 16 codewords
      if (slot >= 0 && phase < ISSUE_PHASES) begin
        int index;
        index = int'((now + ACCEPT_DELAY) % 16);
        pipe_valid[index] = 1;
        pipe_set[index] = set;
        pipe_slot[index] = slot;
        pipe_issue[index] = phase;
        for (int l = 0; l < LANES; l++) begin
          syndrome_t syn;
          syn = read_set(set, LANES * phase + l);
          if (syn == '0) begin
            pipe_result[index][l].fail  = 0;
            pipe_result[index][l].count = 0;
            pipe_result[index][l].pos   = '{default: 0};
          end else begin
            pipe_result[index][l] = decode(syn);
          end
        end
      end

      // Acceptance of the issue cycle 8 cycles back
      accept_index = int'(now % 16);
      deferred_count = 0;
      own_set = 0;
      own_issue = 0;
      own_taken = 0;
      for (int l = 0; l < LANES; l++) own_delta[l] = '0;
      if (pipe_valid[accept_index]) begin
        pipe_valid[accept_index] = 0;
        own_taken = 1;
        own_set = pipe_set[accept_index];
        own_issue = pipe_issue[accept_index];
        deferred_count = accept_groups(accept_index, fm_pop, updates, own_delta);
      end

      // Output reads see the flip map at the start of the cycle
      if (read_pairs.size() != 0) begin
        read_output(read_blocks, read_pairs, in.bypass);
        advance_output(read_pairs.size());
      end

      // Retire scan
      if (epoch >= 2 && phase_epoch >= SCAN_OFFSET && phase_epoch < SCAN_OFFSET + retire_count) begin
        int retiring;
        int index;
        int count;
        retiring = retire_first + int'(phase_epoch - SCAN_OFFSET);
        index = retiring % SET_MEMS;
        count = 0;
        if (owner[index] != retiring)
          fail($sformatf("scan of set %0d, memory holds %0d", retiring, owner[index]));
        for (int r = 0; r < CW_PER_SET; r++)
        if (memory[index][r] != '0 || (retiring == stored_cross_set && stored_row[r])) count++;
        table_flag[retiring]  = count != 0;
        table_count[retiring] = count;
        table_scan[retiring]  = now;
      end

      // Invariants at the spare cycle of every slot
      if (slot >= 0 && phase == COMMIT_PHASE) begin
        check_syndromes();
        check_crossing(slot);
      end

      // End of cycle: syndrome queue commits
      commit_syndromes(slot, set);

      // End of cycle: flip-map writes and reads of the head
      for (int b = 0; b < FM_BANKS; b++) begin
        if (fm_write[b]) begin
          fm_ram[b][fm_busy_addr[b]] = fm_busy_data[b] ^ fm_busy_mask[b];
          fm_tag[b][fm_busy_addr[b]] = 1;
          fm_busy[b] = 0;
        end else if (fm_pop[b]) begin
          queue_entry_t head;
          head = queues[FM_QUEUE_BASE+b].pop_front();
          fm_busy[b] = 1;
          fm_busy_addr[b] = head.target;
          fm_busy_mask[b] = head.value;
          fm_busy_data[b] = fm_tag[b][head.target] ? fm_ram[b][head.target] : '0;
        end
      end

      // End of cycle: tail merges, then new entries in rank order
      take_updates(updates);
      foreach (store_new[i]) store.push_back(store_new[i]);
      store_new.delete();
      if (store.size() > CS_DEPTH) fail($sformatf("closing store holds %0d entries", store.size()));
      if (store.size() > max_store_occ) max_store_occ = store.size();
      for (int q = 0; q < ALL_QUEUES; q++) begin
        int depth;
        depth = (q < SYN_QUEUES) ? SYN_Q_DEPTH : FM_Q_DEPTH;
        if (queues[q].size() > depth)
          fail($sformatf("queue %0d holds %0d entries", q, queues[q].size()));
        if (q < SYN_QUEUES && queues[q].size() > max_syn_occ) max_syn_occ = queues[q].size();
        if (q >= SYN_QUEUES && queues[q].size() > max_fm_occ) max_fm_occ = queues[q].size();
      end

      // End of cycle: own write-backs of the acceptance cycle before, then hold this one's
      if (own_held) begin
        for (int l = 0; l < LANES; l++)
        if (own_held_delta[l] != '0)
          write_set(own_held_set, LANES * own_held_issue + l, own_held_delta[l], "own");
      end
      own_held = own_taken;
      own_held_set = own_set;
      own_held_issue = own_issue;
      own_held_delta = own_delta;
      deferred_shown = deferred_count;
      deferred_total += deferred_count;

      // End of cycle: generator write, forming set from E_m + 8
      if (epoch >= 2 && phase_epoch == longint'(EPOCH_LEAD + 1)) begin
        if (owner[epoch%SET_MEMS] != NO_SET)
          fail($sformatf("forming set %0d finds memory held by %0d", epoch, owner[epoch%SET_MEMS]));
        owner[epoch%SET_MEMS] = epoch;
      end
      generator_write(gen_set, gen_k);

      // End of cycle: free a scanned set
      if (epoch >= 2 && phase_epoch >= SCAN_OFFSET && phase_epoch < SCAN_OFFSET + retire_count) begin
        int index;
        index = (retire_first + int'(phase_epoch - SCAN_OFFSET)) % SET_MEMS;
        owner[index] = NO_SET;
        for (int r = 0; r < CW_PER_SET; r++) begin
          memory[index][r]  = '0;
          gen_syn[index][r] = '0;
        end
      end

      // End of cycle: close at the last acceptance of slot 0
      if (epoch >= 2 && phase_epoch == DUE_OFFSET - 1 && retire_count > 0) close_blocks(now + 1);

      // End of cycle: clear the tags of block m-1
      if (epoch >= 2 && phase_epoch == 0) begin
        int slot_index;
        int block;
        slot_index = (epoch - 1) % BLOCK_SLOTS;
        block = epoch - 1 - BLOCK_SLOTS;
        check_block_slot(slot_index, block);
        foreach (out_blocks[i])
        if (out_blocks[i].block == block)
          fail($sformatf("tags of block %0d cleared before its output", block));
        for (int b = 0; b < FM_BANKS; b++)
        for (int a = 0; a < FM_WORDS_PER_BLOCK; a++) fm_tag[b][FM_WORDS_PER_BLOCK*slot_index+a] = 0;
        for (int k = 0; k < WORDS_PER_FRAME; k++) begin
          applied[(epoch-1)%RAW_RING][k] = '0;
          stored_bits[(epoch-1)%RAW_RING][k] = '0;
        end
        foreach (store[e])
        if (store[e].block == block)
          fail($sformatf("closing store entry of block %0d left at its tag clear", block));
      end

      if (epoch >= 2 && phase_epoch == 0) w_shown = w_now;
    endfunction

    // Commit the head of every syndrome queue
    function void commit_syndromes(int slot, int set);
      for (int q = 0; q < SYN_QUEUES; q++) begin
        queue_entry_t head;
        int direction;
        if (queues[q].size() == 0) continue;
        head = queues[q].pop_front();
        direction = (q < BACKWARD_BASE) ? 0 : 1;
        if (slot < 0) begin
          fail("syndrome commit outside a slot");
          continue;
        end
        write_set(direction == 0 ? set + 1 : set - 1, head.target, head.value[SYN_W-1:0], "commit");
        cross_committed[direction][head.target] ^= head.value[SYN_W-1:0];
      end
    endfunction

    // Apply the accepted groups after the pops of the cycle
    function void take_updates(const ref queue_update_t updates[$]);
      foreach (updates[i]) begin
        int q;
        q = updates[i].queue;
        if (!updates[i].merge) continue;
        if (queues[q].size() == 0 || queues[q][$].target != updates[i].target) begin
          fail($sformatf("merge into queue %0d finds no tail for %0d", q, updates[i].target));
          continue;
        end
        queues[q][$].value ^= updates[i].value;
      end
      foreach (updates[i]) begin
        queue_entry_t entry;
        if (updates[i].merge) continue;
        entry.target = updates[i].target;
        entry.value  = updates[i].value;
        queues[updates[i].queue].push_back(entry);
      end
    endfunction

    // Group the flips of one issue cycle and accept them
    function int accept_groups(int index, bit fm_pop[FM_BANKS], ref queue_update_t updates[$],
                               ref syndrome_t own_delta[LANES]);
      int set;
      int slot;
      int issue;
      int deferred_count;
      int flip_block[$];
      int flip_x[$];
      int flip_y[$];
      int flip_p[$];
      set   = pipe_set[index];
      slot  = pipe_slot[index];
      issue = pipe_issue[index];
      acceptance.clear();
      acceptance.closing = slot == 0 && !growth && set - 1 >= 1 && set - 1 == oldest - 1;
      acceptance.cs_free = CS_DEPTH - store.size();

      // Queue views at the start of the cycle
      for (int q = 0; q < ALL_QUEUES; q++) begin
        acceptance.occ[q]  = queues[q].size();
        acceptance.pop[q]  = (q < SYN_QUEUES) ? (queues[q].size() != 0) : fm_pop[q-FM_QUEUE_BASE];
        acceptance.tail[q] = (queues[q].size() != 0) ? queues[q][$].target : -1;
      end

      // Applied flips of every lane, primer flips go to the own syndrome at once
      for (int l = 0; l < LANES; l++) begin
        decode_result_t result;
        int r;
        r = LANES * issue + l;
        result = pipe_result[index][l];
        if (result.fail || result.count == 0) continue;
        for (int f = 0; f < result.count; f++) begin
          int p;
          int block;
          int x;
          int y;
          bit backward;
          flip_kind_e kind;
          p = result.pos[f];
          backward = p < ROW_W;
          block = backward ? set - 1 : set;
          x = backward ? p : r;
          y = backward ? r : p - ROW_W;
          kind = flip_kind(block, slot);
          if (kind == FLIP_DROP) begin
            dropped_total++;
            continue;
          end
          if (kind == FLIP_OWN) begin
            own_delta[l] ^= pos_syn[p];
            primer_flips[x/2][ROW_W*(x%2)+y] ^= 1'b1;
            primer_total++;
            continue;
          end
          if (backward)
            acceptance.add_flip(l, 1, BACKWARD_BASE + p % 64, p, pos_syn[ROW_W+r],
                                FM_QUEUE_BASE + fm_bank(x, y), fm_word(block, x / 2),
                                (ROW_W * (x % 2) + y) % FM_SEG_W);
          else
            acceptance.add_flip(l, 0, FORWARD_BASE + (p - ROW_W) % 64, p - ROW_W, pos_syn[r],
                                FM_QUEUE_BASE + fm_bank(x, y), fm_word(block, x / 2),
                                (ROW_W * (x % 2) + y) % FM_SEG_W);
          flip_block.push_back(block);
          flip_x.push_back(x);
          flip_y.push_back(y);
          flip_p.push_back(p);
        end
      end

      deferred_count = acceptance.judge();
      acceptance.updates(updates);
      if (acceptance.closing)
        expect_true(acceptance.closing_check() == 0, $sformatf(
                    "closing flip lost in issue cycle %0d although the store had room", issue));

      // A backward group is taken whole
      foreach (acceptance.groups[g])
      if (!acceptance.groups[g].is_fm && acceptance.groups[g].taken)
        expect_true(acceptance.groups[g].taken_value == acceptance.groups[g].value, $sformatf(
                    "syndrome group of queue %0d target %0d taken in part",
                    acceptance.groups[g].queue,
                    acceptance.groups[g].target
                    ));

      // Own write-backs and the record of the accepted flips
      foreach (acceptance.flips[f]) begin
        int x;
        int y;
        x = flip_x[f];
        y = flip_y[f];
        if (acceptance.flips[f].stored) begin
          store_entry_t entry;
          entry.block = flip_block[f];
          entry.pair = x / 2;
          entry.bit_index = ROW_W * (x % 2) + y;
          store_new.push_back(entry);
          own_delta[acceptance.flips[f].lane] ^= pos_syn[flip_p[f]];
          applied[flip_block[f]%RAW_RING][x/2][ROW_W*(x%2)+y] ^= 1'b1;
          stored_bits[flip_block[f]%RAW_RING][x/2][ROW_W*(x%2)+y] ^= 1'b1;
          if (stored_cross_set != flip_block[f]) begin
            clear_stored_cross();
            stored_cross_set = flip_block[f];
          end
          stored_cross[x] ^= pos_syn[ROW_W+y];
          stored_row[x] = 1;
          continue;
        end
        if (!acceptance.flips[f].accepted) continue;
        own_delta[acceptance.flips[f].lane] ^= pos_syn[flip_p[f]];
        applied[flip_block[f]%RAW_RING][x/2][ROW_W*(x%2)+y] ^= 1'b1;
        applied_total++;
        if (flip_block[f] == set - 1) cross_applied[1][x] ^= pos_syn[ROW_W+y];
        else cross_applied[0][y] ^= pos_syn[x];
      end
      return deferred_count;
    endfunction
  endclass

  // Receive deframer and client demultiplexer
  class acf_deframer_model;
    acf_tx_model tx;
    info_t info[WORDS_PER_FRAME];
    int block;
    int next_pair;
    bit in_frame;
    bit uncorr;
    bit expect_bypass;
    bit frame_bypass;
    int client_latency;

    // Channelization decision
    int chan_in_use;
    bit first_after_lock;
    bit armed;
    int armed_chan;
    logic [7:0] armed_fc;
    bit last_ann_valid;
    int last_ann_chan;
    logic [7:0] last_ann_fc;
    int cur_history[$];
    int frame_chan;
    logic [OH_FC_W-1:0] frame_counter;
    int lock_count;
    int gcc_frames;
    int cut_pairs;

    // Multiframe
    bit have_reference;
    logic [OH_FC_W-1:0] reference;
    int mismatch_run;
    bit lomf;

    frame_record_t frames[$];
    bei_record_t bei_records[$];
    client_record_t clients[$];
    int slot_of_pair[WORDS_PER_FRAME][$];

    function new(acf_tx_model model);
      tx = model;
      client_latency = 0;
      expect_bypass = 0;
      frame_bypass = 0;
      chan_in_use = CHAN_1X400;
      lomf = 0;
      lock_count = 0;
      gcc_frames = 0;
      in_frame = 0;
      for (int j = 0; j < SLOTS_PER_FRAME; j++)
        slot_of_pair[(OH_BITS+CLIENT_W*j+CLIENT_W-1)/INFO_W].push_back(j);
      restart();
    endfunction

    // New lock: the next frame is the first delivered
    function void restart();
      cut_pairs = in_frame ? next_pair : 0;
      lock_count++;
      in_frame = 0;
      next_pair = 0;
      first_after_lock = 1;
      armed = 0;
      last_ann_valid = 0;
      cur_history.delete();
      have_reference = 0;
      mismatch_run = 0;
      lomf = 0;
    endfunction

    static function logic [CLIENT_W-1:0] field(const ref info_t words[WORDS_PER_FRAME],
                                               input int start, input int width);
      logic [CLIENT_W-1:0] value;
      value = '0;
      for (int i = 0; i < width; i++) value[i] = words[(start+i)/INFO_W][(start+i)%INFO_W];
      return value;
    endfunction

    // Decide the channelization of a frame from its mode ID
    function int decide_chan(mode_id_t mode, logic [7:0] fc_low);
      bit announce;
      int cur;
      bit rule3;
      int chan;
      cur = int'(mode.cur_chan);
      announce = mode.ann_valid && mode.ann_chan != CHAN_RSVD;
      chan = chan_in_use;
      if (first_after_lock) begin
        if (cur != CHAN_RSVD) chan = cur;
        armed = 0;
        first_after_lock = 0;
      end else begin
        if (armed && fc_low == armed_fc) begin
          chan  = armed_chan;
          armed = 0;
        end
        if (announce && last_ann_valid && int'(mode.ann_chan) == last_ann_chan && mode.ann_fc == last_ann_fc)
        begin
          armed = 1;
          armed_chan = int'(mode.ann_chan);
          armed_fc = mode.ann_fc;
        end
        rule3 = cur != CHAN_RSVD && cur_history.size() >= 2 && cur_history[$] == cur &&
            cur_history[$-1] == cur && cur != chan_in_use;
        if (rule3) chan = cur;
      end
      last_ann_valid = announce;
      last_ann_chan = int'(mode.ann_chan);
      last_ann_fc = mode.ann_fc;
      cur_history.push_back(cur);
      if (cur_history.size() > 2) void'(cur_history.pop_front());
      chan_in_use = chan;
      return chan;
    endfunction

    // Take one output row pair
    function void take(longint cycle, int block_number, rx_word_t word);
      int k;
      k = int'(word.word);
      // Judge the frame against the bypass value in use before its own boundary
      if (word.sof) begin
        in_frame = 1;
        block = block_number;
        uncorr = word.uncorr;
        frame_bypass = expect_bypass;
      end
      if (!in_frame || k != next_pair) begin
        in_frame = 0;
        return;
      end
      info[k] = {word.data[ROW_W+ROW_INFO_W-1:ROW_W], word.data[ROW_INFO_W-1:0]} ^ tx.scramble_mask[k];
      next_pair = (k + 1) % WORDS_PER_FRAME;
      if (k == GCC_LAST_PAIR) gcc_frames++;

      if (k == 0) begin
        mode_id_t mode;
        logic [OH_FC_W-1:0] counter;
        mode = mode_id_t'(field(info, OH_MODE_LSB, OH_MODE_W));
        counter = OH_FC_W'(field(info, OH_FC_LSB, OH_FC_W));
        frame_chan = decide_chan(mode, counter[7:0]);
        frame_counter = counter;

        // Take the BEI now, so a frame cut short later still adds it
        bei_records.push_back('{cycle: cycle, lock: lock_count, block: block,
                              bei: OH_BEI_W'(field(info, OH_BEI_LSB, OH_BEI_W))});
      end

      foreach (slot_of_pair[k][i]) begin
        client_record_t client;
        client_span_t span;
        int j;
        int start;
        int first;
        j = slot_of_pair[k][i];
        start = OH_BITS + CLIENT_W * j;
        first = start / INFO_W;
        span = '0;
        for (int n = 0; n < 3; n++) if (first + n <= k) span[INFO_W*n+:INFO_W] = info[first+n];
        span = span >> (start % INFO_W);
        client.cycle = cycle + longint'(client_latency);
        client.lock = lock_count;
        client.frame = block;
        client.counter = frame_counter;
        client.slot = j;
        client.data = span[CLIENT_W-1:0];
        client.dest = j % chan_number(2'(frame_chan));
        client.user = uncorr;
        clients.push_back(client);
      end

      if (k == WORDS_PER_FRAME - 1) finish_frame();
    endfunction

    // Overhead and multiframe check of a whole frame
    function void finish_frame();
      frame_record_t record;
      record.lock = lock_count;
      record.block = block;
      record.counter = OH_FC_W'(field(info, OH_FC_LSB, OH_FC_W));
      record.mode = mode_id_t'(field(info, OH_MODE_LSB, OH_MODE_W));
      record.bdi = field(info, OH_BDI_LSB, 1) != 0;
      record.bei = OH_BEI_W'(field(info, OH_BEI_LSB, OH_BEI_W));
      record.gcc_count = int'(field(info, OH_GCC_CNT_LSB, OH_GCC_CNT_W));
      if (record.gcc_count > GCC_BYTES_PER_FRAME) record.gcc_count = GCC_BYTES_PER_FRAME;
      for (int n = 0; n < GCC_BYTES_PER_FRAME; n++)
      record.gcc[n] = (n < record.gcc_count) ? 8'(field(info, OH_GCC_LSB + 8 * n, 8)) : 8'd0;
      record.chan = frame_chan;
      record.uncorr = uncorr;
      record.mode_mismatch = record.mode.fec_bypass != frame_bypass;

      if (have_reference) begin
        if (record.counter == reference + 1) begin
          mismatch_run = 0;
          lomf = 0;
        end else begin
          mismatch_run++;
          if (mismatch_run >= LOMF_RUN) lomf = 1;
        end
      end
      have_reference = 1;
      reference = record.counter;
      record.lomf = lomf;
      frames.push_back(record);
      in_frame = 0;
    endfunction
  endclass

  // Decoding core, deframer and client demultiplexer in one
  class acf_rx_model;
    acf_core_model core;
    acf_deframer_model deframer;

    function new(acf_bch code, acf_tx_model tx);
      core = new(code);
      deframer = new(tx);
    endfunction

    function core_out_t step(core_in_t in);
      core_out_t out;
      bit was_running;
      was_running = core.running;
      out = core.step(in);

      // The window still delivers its word in a loss-of-frame flush cycle, but a
      // soft reset also clears the deframer, which then never sees that word.
      // Skip the take, or a row pair 0 in that cycle would open a frame.
      if (in.srst) begin
        if (was_running) deframer.restart();
        return out;
      end
      // Judge the mode ID of a frame against the bypass its output used
      if (out.word.valid && out.word.sof) deframer.expect_bypass = core.bypass_frame;
      if (out.word.valid) deframer.take(out.cycle, out.block, out.word);
      if (out.next_word.valid) deframer.take(out.cycle, out.block, out.next_word);
      if (was_running && !core.running) deframer.restart();
      return out;
    endfunction
  endclass

endpackage
