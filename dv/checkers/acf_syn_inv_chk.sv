// Stored syndrome invariant checker

module acf_syn_inv_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input line_word_t align_window_pair,
    input logic align_window_primer,
    input logic ctl_window_fec_bypass,
    input gen_write_t gen_upd_write,
    input logic sched_core_flush,
    input slot_state_t sched_upd_slot,
    input logic [LANES-1:0] lane_out_valid,
    input dec_result_t [LANES-1:0] lane_out_result,
    input logic [LANES-1:0][ISSUE_IDX_W-1:0] lane_out_tag,
    input logic accept_valid,
    input logic [ISSUE_IDX_W-1:0] accept_issue,
    input logic [REQS-1:0] accept_flip,
    input logic [REQS-1:0] accept_stored,
    input flip_rank_t [REQS-1:0] rank_accept_flip_q2,
    input own_write_t [LANES-1:0] accept_own,
    input syn_port_t [SYN_QUEUES-1:0][SYN_NEW_MAX-1:0] accept_syn_port,
    input bank_write_t [1:0][SET_BANKS-1:0] queue_commit,
    input bank_write_t [SET_MEMS-1:0][SET_BANKS-1:0] mem_write,
    input logic [SET_MEMS-1:0] mem_clear,
    input bank_write_t [SET_BANKS-1:0] gen_bank_write,
    input logic [SET_BANKS-1:0][SET_SEL_W-1:0] gen_bank_mem,
    input syn_t [SET_MEMS-1:0][SET_BANKS-1:0][SET_BANK_WORDS-1:0] set_word,
    input logic [SET_MEMS-1:0][SET_BANKS-1:0][SET_BANK_WORDS-1:0] set_word_valid,
    input rx_word_t window_deframer_word,
    input rx_word_t window_deframer_next_word
);

  localparam int RING = 16;
  localparam int CHECK_PHASE = SLOT_CYCLES - 1;
  localparam int RECOMPUTES = 6;
  localparam int REPORT_LIMIT = 8;
  // Reduce by x^11 = x^2 + 1
  localparam logic [GF_M-1:0] REDUCE = 11'h005;

  typedef logic [ROW_W-1:0] row_t;

  // Own copy of the corrected blocks and of the syndromes they imply
  row_t block_row[RING][ROW_W];
  syn_t expected[RING][CW_PER_SET];
  syn_t pending[RING][CW_PER_SET];
  int expected_set[RING];
  syn_t position_term[CW_LEN];

  // Stream and set bookkeeping
  bit stream_locked;
  bit [GEN_LAT:0] locked_history;
  int stream_block;
  int forming_set;
  int held_set[SET_MEMS];
  bit freed[SET_MEMS];
  longint checked_cycle[SET_MEMS];
  longint last_check_cycle;

  // Lane results on their way to the acceptance cycle
  logic [REQ_STAGES:1] result_valid_q;
  logic [REQ_STAGES:1][ISSUE_IDX_W-1:0] result_issue_q;
  dec_result_t [REQ_STAGES:1][LANES-1:0] result_q;

  // Crossing updates of the running slot
  syn_t cross_wanted[2][CW_PER_SET];
  syn_t cross_done[2][CW_PER_SET];
  int push_count[SYN_QUEUES];
  int commit_count[SYN_QUEUES];

  // Own write-backs of the last acceptance cycle, due in this one
  bit own_pending;
  int own_pending_mem;
  int own_pending_issue;
  logic [LANES-1:0] own_pending_used;
  syn_t own_pending_delta[LANES];

  // Output position
  int out_block;
  bit out_bypass;
  logic [WIN_OUT_LAT:1] bypass_q;
  longint unsigned pick_state;

  // Results, read by the testbench
  longint cycle;
  int slot_checks;
  longint words_compared;
  int recomputed;
  longint flips_applied;
  longint flips_stored;
  longint own_landed;
  longint primer_applied;
  longint pairs_compared;
  int retired_checked;
  int reported;

  // Registered verdicts for the assertions
  logic stored_ok;
  logic recompute_ok;
  logic cross_ok;
  logic entries_ok;
  logic own_ok;
  logic own_land_ok;
  logic flip_ok;
  logic freed_ok;
  logic reuse_ok;
  logic retire_ok;
  logic numbering_ok;
  logic output_ok;

  // Multiply by alpha n times
  function automatic logic [GF_M-1:0] times_alpha(logic [GF_M-1:0] value, int n);
    for (int i = 0; i < n; i++) begin
      value = {value[GF_M-2:0], 1'b0} ^ (value[GF_M-1] ? REDUCE : '0);
    end
    return value;
  endfunction

  // Build S(i) from powers of alpha
  function automatic void build_terms();
    logic [GF_M-1:0] power[GF_ORDER];
    power[0] = GF_M'(1);
    for (int e = 1; e < GF_ORDER; e++) power[e] = times_alpha(power[e-1], 1);
    for (int i = 0; i < CW_LEN - 1; i++) begin
      int e;
      e = CW_LEN - 2 - i;
      position_term[i].s1 = power[e];
      position_term[i].s3 = power[(3*e)%GF_ORDER];
      position_term[i].s5 = power[(5*e)%GF_ORDER];
      position_term[i].par = 1'b1;
    end
    position_term[CW_LEN-1] = '{par: 1'b1, default: '0};
  endfunction

  // Syndrome of codeword r of set t by Horner's rule over the corrected bits
  function automatic syn_t codeword_syndrome(int t, int r);
    syn_t value;
    logic bit_value;
    value = '0;
    for (int i = 0; i < CW_LEN; i++) begin
      if (i < ROW_W) bit_value = block_row[(t-1)%RING][i][r];
      else bit_value = block_row[t%RING][r][i-ROW_W];
      value.par = value.par ^ bit_value;
      if (i < CW_LEN - 1) begin
        value.s1 = times_alpha(value.s1, 1) ^ GF_M'(bit_value);
        value.s3 = times_alpha(value.s3, 3) ^ GF_M'(bit_value);
        value.s5 = times_alpha(value.s5, 5) ^ GF_M'(bit_value);
      end
    end
    return value;
  endfunction

  // Flip one bit of block u and both codewords through it
  function automatic void toggle(int u, int x, int y);
    block_row[u%RING][x][y] = ~block_row[u%RING][x][y];
    if (u >= 1) expected[u%RING][x] = expected[u%RING][x] ^ position_term[ROW_W+y];
    expected[(u+1)%RING][y] = expected[(u+1)%RING][y] ^ position_term[x];
  endfunction

  // Open block u and the set that takes its columns
  function automatic void start_block(int u);
    for (int x = 0; x < ROW_W; x++) block_row[u%RING][x] = '0;
    for (int r = 0; r < CW_PER_SET; r++) begin
      expected[(u+1)%RING][r] = '0;
      pending[(u+1)%RING][r]  = '0;
    end
    expected_set[(u+1)%RING] = u + 1;
  endfunction

  // Store one received row pair and add its bits to both sets
  function automatic void take_pair(int u, int k, logic [LINE_W-1:0] data);
    for (int half = 0; half < 2; half++) begin
      int   x;
      row_t row;
      x = 2 * k + half;
      row = data[ROW_W*half+:ROW_W];
      block_row[u%RING][x] = row;
      for (int y = 0; y < ROW_W; y++) begin
        if (row[y]) begin
          if (u >= 1) expected[u%RING][x] = expected[u%RING][x] ^ position_term[ROW_W+y];
          expected[(u+1)%RING][y] = expected[(u+1)%RING][y] ^ position_term[x];
        end
      end
    end
  endfunction

  function automatic void clear_slot_sums();
    for (int direction = 0; direction < 2; direction++) begin
      for (int r = 0; r < CW_PER_SET; r++) begin
        cross_wanted[direction][r] = '0;
        cross_done[direction][r]   = '0;
      end
    end
    for (int queue = 0; queue < SYN_QUEUES; queue++) begin
      push_count[queue]   = 0;
      commit_count[queue] = 0;
    end
  endfunction

  function automatic void forget_sets();
    for (int mem = 0; mem < SET_MEMS; mem++) begin
      held_set[mem] = -1;
      freed[mem]    = 1'b1;
      checked_cycle[mem] = -1;
    end
    last_check_cycle = -1;
    own_pending = 1'b0;
    forming_set = 0;
    out_block = 0;
    clear_slot_sums();
  endfunction

  function automatic int pick(int limit);
    pick_state ^= pick_state << 13;
    pick_state ^= pick_state >> 7;
    pick_state ^= pick_state << 17;
    return int'(pick_state[63:32] % 32'(limit));
  endfunction

  function automatic void note(string text);
    if (reported < REPORT_LIMIT) $display("acf_syn_inv_chk: cycle %0d: %s", cycle, text);
    reported++;
  endfunction

  function automatic syn_t stored(int mem, int r);
    int bank;
    int word;
    bank = r % SET_BANKS;
    word = r / SET_BANKS;
    return set_word_valid[mem][bank][word] ? set_word[mem][bank][word] : '0;
  endfunction

  // Compare every stored set except the forming one with the own copy
  function automatic void check_sets();
    int checked_mem[$];
    stored_ok = 1'b1;
    for (int mem = 0; mem < SET_MEMS; mem++) begin
      int t;
      t = held_set[mem];
      if (t < 1 || t == forming_set) continue;
      checked_mem.push_back(mem);
      checked_cycle[mem] = cycle;
      if (expected_set[t%RING] != t) begin
        stored_ok = 1'b0;
        note($sformatf("set %0d in memory %0d has no own copy", t, mem));
        continue;
      end
      for (int r = 0; r < CW_PER_SET; r++) begin
        words_compared++;
        if (stored(mem, r) != expected[t%RING][r]) begin
          stored_ok = 1'b0;
          note($sformatf(
               "set %0d codeword %0d in memory %0d: expected %09h, got %09h",
               t,
               r,
               mem,
               expected[t%RING][r],
               stored(
                   mem, r
               )
               ));
        end
      end
    end

    // Recompute a few codewords from the bits
    recompute_ok = 1'b1;
    if (checked_mem.size() > 0) begin
      for (int n = 0; n < RECOMPUTES; n++) begin
        int   mem;
        int   t;
        int   r;
        syn_t value;
        mem = checked_mem[pick(checked_mem.size())];
        t = held_set[mem];
        r = pick(CW_PER_SET);
        value = codeword_syndrome(t, r) ^ pending[t%RING][r];
        recomputed++;
        if (value != expected[t%RING][r] || value != stored(mem, r)) begin
          recompute_ok = 1'b0;
          note($sformatf(
               "set %0d codeword %0d recomputed %09h, own copy %09h, stored %09h",
               t,
               r,
               value,
               expected[t%RING][r],
               stored(
                   mem, r
               )
               ));
        end
      end
    end

    // Commits of the slot against the crossing terms of its accepted flips
    cross_ok   = 1'b1;
    entries_ok = 1'b1;
    for (int direction = 0; direction < 2; direction++) begin
      for (int r = 0; r < CW_PER_SET; r++) begin
        if (cross_done[direction][r] != cross_wanted[direction][r]) begin
          cross_ok = 1'b0;
          note($sformatf(
               "%s codeword %0d committed %09h, accepted flips want %09h",
               (direction == 1) ? "forward" : "backward",
               r,
               cross_done[direction][r],
               cross_wanted[direction][r]
               ));
        end
      end
    end
    for (int queue = 0; queue < SYN_QUEUES; queue++) begin
      if (push_count[queue] != commit_count[queue]) begin
        entries_ok = 1'b0;
        note($sformatf(
             "syndrome queue %0d took %0d entries and committed %0d",
             queue,
             push_count[queue],
             commit_count[queue]
             ));
      end
    end
    clear_slot_sums();
    last_check_cycle = cycle;
    slot_checks++;
  endfunction

  // Apply the accepted and primer flips of one acceptance cycle
  function automatic void apply_flips();
    int s;
    s = held_set[sched_upd_slot.decoded];
    if (!sched_upd_slot.active || s < 1 || !result_valid_q[REQ_STAGES]
        || result_issue_q[REQ_STAGES] != accept_issue) begin
      flip_ok = 1'b0;
      note($sformatf(
           "acceptance of issue cycle %0d without a decoded set or lane results", accept_issue));
      return;
    end
    own_pending = 1'b1;
    own_pending_mem = int'(sched_upd_slot.decoded);
    own_pending_issue = int'(accept_issue);
    for (int lane = 0; lane < LANES; lane++) begin
      dec_result_t result;
      syn_t own_wanted;
      logic own_used;
      int r;
      result = result_q[REQ_STAGES][lane];
      own_wanted = '0;
      own_used = 1'b0;
      r = LANES * int'(accept_issue) + lane;
      for (int slot = 0; slot < MAX_FLIPS; slot++) begin
        int   index;
        int   p;
        logic primer;
        index  = lane * MAX_FLIPS + slot;
        p      = int'(result.pos[slot]);
        primer = rank_accept_flip_q2[index].primer;
        if (!(accept_flip[index] || primer || accept_stored[index])) continue;
        if (slot >= int'(result.count) || (primer && accept_flip[index])
            || (accept_stored[index] && (accept_flip[index] || primer))) begin
          flip_ok = 1'b0;
          note($sformatf("lane %0d flip %0d taken but not found by the lane", lane, slot));
          continue;
        end
        if (primer && (s != 1 || p >= ROW_W)) begin
          flip_ok = 1'b0;
          note($sformatf("primer flip at position %0d while decoding set %0d", p, s));
          continue;
        end
        own_used   = 1'b1;
        own_wanted = own_wanted ^ position_term[p];
        if (accept_stored[index] && p >= ROW_W) begin
          flip_ok = 1'b0;
          note($sformatf("lane %0d stored a forward flip at position %0d", lane, p));
          continue;
        end
        if (p < ROW_W) toggle(s - 1, p, r);
        else toggle(s, r, p - ROW_W);

        // A stored flip leaves its crossing codeword as it was
        if (accept_stored[index]) begin
          expected[(s-1)%RING][p] = expected[(s-1)%RING][p] ^ position_term[ROW_W+r];
          pending[(s-1)%RING][p] = pending[(s-1)%RING][p] ^ position_term[ROW_W+r];
          flips_stored++;
        end else if (primer) begin
          primer_applied++;
        end else begin
          flips_applied++;
          if (p < ROW_W) cross_wanted[0][p] = cross_wanted[0][p] ^ position_term[ROW_W+r];
          else cross_wanted[1][p-ROW_W] = cross_wanted[1][p-ROW_W] ^ position_term[r];
        end
      end
      own_pending_used[lane]  = own_used;
      own_pending_delta[lane] = own_wanted;
      if (accept_own[lane].valid != own_used || (own_used && accept_own[lane].delta != own_wanted))
      begin
        own_ok = 1'b0;
        note($sformatf(
             "lane %0d own write-back %0b %09h, expected %0b %09h",
             lane,
             accept_own[lane].valid,
             accept_own[lane].delta,
             own_used,
             own_wanted
             ));
      end
    end
  endfunction

  // Compare the decoded memory's writes with the own write-backs held since acceptance
  function automatic void check_own_landing();
    int quarters;
    quarters = SET_BANKS / LANES;
    for (int bank = 0; bank < SET_BANKS; bank++) begin
      int lane;
      bit wanted;
      bank_write_t write;
      lane = bank % LANES;
      wanted = own_pending_used[lane] && bank / LANES == own_pending_issue % quarters;
      write = mem_write[own_pending_mem][bank];
      if (write.valid != wanted || (wanted && (int'(write.word) != own_pending_issue / quarters
          || write.delta != own_pending_delta[lane]))) begin
        own_land_ok = 1'b0;
        note($sformatf(
             "memory %0d bank %0d write %0b %09h a cycle after issue cycle %0d, expected %0b %09h",
             own_pending_mem,
             bank,
             write.valid,
             write.delta,
             own_pending_issue,
             wanted,
             own_pending_delta[lane]
             ));
      end else if (wanted) begin
        own_landed++;
      end
    end
  endfunction

  // Compare an output row pair with the own corrected copy
  function automatic void check_output(rx_word_t word);
    logic [LINE_W-1:0] wanted;
    int k;
    if (!word.valid || out_block < 1 || out_block > stream_block || out_bypass) return;
    k = int'(word.word);
    wanted = {block_row[out_block%RING][2*k+1], block_row[out_block%RING][2*k]};
    pairs_compared++;
    if (word.data != wanted) begin
      output_ok = 1'b0;
      note($sformatf(
           "block %0d row pair %0d output differs from the corrected copy in %0d bits",
           out_block,
           k,
           $countones(
               word.data ^ wanted
           )
           ));
    end
  endfunction

  initial begin
    build_terms();
    cycle = 0;
    slot_checks = 0;
    words_compared = 0;
    recomputed = 0;
    flips_applied = 0;
    flips_stored = 0;
    own_landed = 0;
    primer_applied = 0;
    pairs_compared = 0;
    retired_checked = 0;
    reported = 0;
    pick_state = 64'h2545_F491_4F6C_DD1D;
    for (int i = 0; i < RING; i++) expected_set[i] = -1;
  end

  always @(posedge clk) begin
    cycle++;
    stored_ok = 1'b1;
    recompute_ok = 1'b1;
    cross_ok = 1'b1;
    entries_ok = 1'b1;
    own_ok = 1'b1;
    own_land_ok = 1'b1;
    flip_ok = 1'b1;
    freed_ok = 1'b1;
    reuse_ok = 1'b1;
    retire_ok = 1'b1;
    numbering_ok = 1'b1;
    output_ok = 1'b1;
    if (!rst_n) begin
      stream_locked  = 1'b0;
      locked_history = '0;
      stream_block   = 0;
      result_valid_q = '0;
      bypass_q       = '0;
      out_bypass     = 1'b0;
      forget_sets();
    end else begin

      // Check at the end of the commit window of every slot
      if (!sched_core_flush && sched_upd_slot.active
          && int'(sched_upd_slot.phase) == CHECK_PHASE) begin
        check_sets();
      end

      // Follow the output blocks
      if (window_deframer_word.valid && window_deframer_word.sof) begin
        out_block++;
        out_bypass = bypass_q[WIN_OUT_LAT];
      end
      check_output(window_deframer_word);
      check_output(window_deframer_next_word);

      // Take the received row pairs, numbered from the primer
      if (!align_window_pair.valid) begin
        stream_locked = 1'b0;
      end else begin
        if (align_window_pair.sof && align_window_primer) begin
          stream_locked = 1'b1;
          stream_block  = 0;
          start_block(0);
        end else if (align_window_pair.sof && stream_locked) begin
          stream_block++;
          start_block(stream_block);
        end
        if (stream_locked)
          take_pair(stream_block, int'(align_window_pair.word), align_window_pair.data);
      end

      // Name a set by the lock of its pair 0 at the aligner, GEN_LAT cycles before its
      // write, because a loss of frame in the next three pairs must not hide the write
      locked_history = {locked_history[GEN_LAT-1:0], stream_locked};

      if (sched_core_flush) begin
        forget_sets();
      end else begin

        // Name the set of each generator write of pair 0
        if (gen_upd_write.valid && gen_upd_write.pair == '0 && locked_history[GEN_LAT]) begin
          int mem;
          if (stream_block != forming_set + 1) begin
            numbering_ok = 1'b0;
            note($sformatf(
                 "generator starts a set during block %0d after set %0d", stream_block, forming_set
                 ));
          end
          forming_set = stream_block;
          mem = forming_set % SET_MEMS;
          if (!freed[mem]) begin
            reuse_ok = 1'b0;
            note($sformatf(
                 "set %0d starts in memory %0d, which still holds set %0d",
                 forming_set,
                 mem,
                 held_set[mem]
                 ));
          end
          held_set[mem] = forming_set;
        end

        // Land the own write-backs of the last acceptance cycle
        if (own_pending) check_own_landing();
        own_pending = 1'b0;

        // Apply the flips of this acceptance cycle
        if (accept_valid) apply_flips();

        // Count the syndrome queue entries in and out
        for (int queue = 0; queue < SYN_QUEUES; queue++) begin
          for (int port = 0; port < SYN_NEW_MAX; port++) begin
            if (accept_syn_port[queue][port].valid) push_count[queue]++;
          end
        end
        for (int direction = 0; direction < 2; direction++) begin
          for (int bank = 0; bank < SET_BANKS; bank++) begin
            if (queue_commit[direction][bank].valid) begin
              int r;
              r = SET_BANKS * int'(queue_commit[direction][bank].word) + bank;
              cross_done[direction][r] = cross_done[direction][r] ^ queue_commit[direction][bank].delta;
              commit_count[SET_BANKS*direction+bank]++;
            end
          end
        end

        // Only the generator of the next set writes a freed memory
        for (int mem = 0; mem < SET_MEMS; mem++) begin
          for (int bank = 0; bank < SET_BANKS; bank++) begin
            if (freed[mem] && mem_write[mem][bank].valid) begin
              if (gen_bank_write[bank].valid && int'(gen_bank_mem[bank]) == mem
                  && held_set[mem] >= 1) begin
                freed[mem] = 1'b0;
              end else begin
                freed_ok = 1'b0;
                note($sformatf("write into freed memory %0d, bank %0d", mem, bank));
              end
            end
          end
        end

        // A retiring set must have been compared at the last check before its free
        for (int mem = 0; mem < SET_MEMS; mem++) begin
          if (mem_clear[mem]) begin
            if (held_set[mem] >= 1) begin
              if (checked_cycle[mem] < 0 || checked_cycle[mem] != last_check_cycle) begin
                retire_ok = 1'b0;
                note($sformatf("set %0d freed unchecked", held_set[mem]));
              end else begin
                retired_checked++;
              end
            end
            held_set[mem] = -1;
            freed[mem]    = 1'b1;
          end
        end
      end

      // Carry the lane results to the acceptance cycle
      result_valid_q[1] <= &lane_out_valid && !sched_core_flush;
      result_issue_q[1] <= lane_out_tag[0];
      result_q[1]       <= lane_out_result;
      for (int stage = 2; stage <= REQ_STAGES; stage++) begin
        result_valid_q[stage] <= result_valid_q[stage-1] && !sched_core_flush;
        result_issue_q[stage] <= result_issue_q[stage-1];
        result_q[stage]       <= result_q[stage-1];
      end
      bypass_q <= {bypass_q[WIN_OUT_LAT-1:1], ctl_window_fec_bypass};
    end
  end

  a_stored_syndromes :
  assert property (@(posedge clk) disable iff (!rst_n) stored_ok);

  a_recomputed_syndromes :
  assert property (@(posedge clk) disable iff (!rst_n) recompute_ok);

  a_crossing_commits :
  assert property (@(posedge clk) disable iff (!rst_n) cross_ok);

  a_entries_once :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok);

  a_own_write :
  assert property (@(posedge clk) disable iff (!rst_n) own_ok);

  a_own_landing :
  assert property (@(posedge clk) disable iff (!rst_n) own_land_ok);

  a_flips_found :
  assert property (@(posedge clk) disable iff (!rst_n) flip_ok);

  a_freed_untouched :
  assert property (@(posedge clk) disable iff (!rst_n) freed_ok);

  a_reuse_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) reuse_ok);

  a_retiring_checked :
  assert property (@(posedge clk) disable iff (!rst_n) retire_ok);

  a_set_numbering :
  assert property (@(posedge clk) disable iff (!rst_n) numbering_ok);

  a_output_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) output_ok);

  final
    $display(
        "acf_syn_inv_chk: %0d slot checks, %0d stored words, %0d retiring sets and %0d recomputed codewords compared, %0d flips, %0d stored closing flips and %0d primer flips applied, %0d own write-backs landed, %0d output row pairs compared",
        slot_checks,
        words_compared,
        retired_checked,
        recomputed,
        flips_applied,
        flips_stored,
        primer_applied,
        own_landed,
        pairs_compared
    );

endmodule
