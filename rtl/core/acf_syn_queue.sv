// Syndrome queue of one target bank

module acf_syn_queue
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter logic                      FORWARD = 1'b0,
    parameter logic [SET_BANK_IDX_W-1:0] BANK    = '0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             sched_core_flush,
    input  syn_push_t   [          REQS-1:0] accept_syn_push,
    input  syn_t        [         LANES-1:0] lane_cross_term,
    output logic        [ SYN_Q_COUNT_W-1:0] queue_occ,
    output logic        [SET_BANK_WORDS-1:0] queue_held,
    output bank_write_t                      queue_commit
);

  syn_entry_t [SYN_Q_DEPTH-1:0] entry_q;
  logic [SYN_Q_COUNT_W-1:0] occ_q;

  logic pop;
  logic [SYN_Q_COUNT_W-1:0] base;
  logic [REQS-1:0] request_hit;
  logic [SYN_Q_DEPTH-1:0] fresh_present;
  syn_entry_t [SYN_Q_DEPTH-1:0] entry_next;
  logic [SYN_Q_COUNT_W-1:0] occ_next;

  // Commit the head in every cycle that starts non-empty
  assign pop  = (occ_q != '0);
  assign base = occ_q - SYN_Q_COUNT_W'(pop);

  always_comb begin
    queue_commit = '0;
    if (pop && !sched_core_flush) begin
      queue_commit.valid = 1'b1;
      queue_commit.word  = entry_q[0].word;
      queue_commit.delta = entry_q[0].delta;
    end
  end

  // Report targets held past this cycle, the head leaves now
  always_comb begin
    queue_held = '0;
    for (int entry = 1; entry < SYN_Q_DEPTH; entry++) begin
      if (SYN_Q_COUNT_W'(entry) < occ_q) queue_held[entry_q[entry].word] = 1'b1;
    end
  end

  // Find the requests aimed at this queue
  always_comb begin
    fresh_present = '0;
    for (int req = 0; req < REQS; req++) begin
      request_hit[req] = accept_syn_push[req].valid && accept_syn_push[req].forward == FORWARD
          && accept_syn_push[req].bank == BANK;
      if (request_hit[req] && accept_syn_push[req].fresh) begin
        fresh_present[accept_syn_push[req].rank] = 1'b1;
      end
    end
  end

  // Shift by the pop, merge into held entries and append fresh ones
  always_comb begin
    entry_next = entry_q;
    occ_next   = base;
    for (int position = 0; position < SYN_Q_DEPTH; position++) begin
      logic kept;
      logic [SYN_Q_COUNT_W-1:0] source;
      logic [SYN_Q_COUNT_W-1:0] rank;
      logic [LANES-1:0] lane_hit;
      logic [SET_BANK_WORD_W-1:0] fresh_word;

      source = SYN_Q_COUNT_W'(position) + SYN_Q_COUNT_W'(pop);
      kept = (source < occ_q);
      rank = SYN_Q_COUNT_W'(position) - base;
      lane_hit = '0;
      fresh_word = '0;

      if (kept) begin
        entry_next[position] = entry_q[source[SYN_RANK_W-1:0]];
      end
      for (int req = 0; req < REQS; req++) begin
        if (request_hit[req]) begin
          if (kept && !accept_syn_push[req].fresh
              && accept_syn_push[req].word == entry_next[position].word) begin
            lane_hit[req/MAX_FLIPS] = 1'b1;
          end
          if (!kept && accept_syn_push[req].fresh
              && SYN_Q_COUNT_W'(accept_syn_push[req].rank) == rank) begin
            lane_hit[req/MAX_FLIPS] = 1'b1;
            fresh_word = fresh_word | accept_syn_push[req].word;
          end
        end
      end
      // Requests for one fresh target all carry its word, so an OR selects it
      if (!kept && rank < SYN_Q_COUNT_W'(SYN_Q_DEPTH) && fresh_present[rank[SYN_RANK_W-1:0]]) begin
        entry_next[position].word  = fresh_word;
        entry_next[position].delta = '0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_hit[lane])
          entry_next[position].delta = entry_next[position].delta ^ lane_cross_term[lane];
      end
    end
    for (int rank = 0; rank < SYN_Q_DEPTH; rank++) begin
      if (fresh_present[rank]) occ_next = base + SYN_Q_COUNT_W'(rank + 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q <= '0;
    end else if (sched_core_flush) begin
      occ_q <= '0;
    end else begin
      occ_q <= occ_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || request_hit != '0) begin
      entry_q <= entry_next;
    end
  end

  assign queue_occ = occ_q;

endmodule
