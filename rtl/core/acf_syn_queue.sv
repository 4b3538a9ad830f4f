// Syndrome queue of one target bank

module acf_syn_queue
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            sched_core_flush_early,
    input  syn_port_t   [  SYN_NEW_MAX-1:0] accept_queue_port,
    output logic        [SYN_Q_COUNT_W-1:0] queue_occ,
    output bank_write_t                     queue_commit
);

  localparam int unsigned FRESH_W = $clog2(SYN_NEW_MAX);

  syn_entry_t [SYN_Q_DEPTH-1:0] entry_q;
  logic [SYN_Q_COUNT_W-1:0] occ_q;

  logic pop;
  logic [SYN_Q_COUNT_W-1:0] base;
  logic [SYN_Q_COUNT_W-1:0] appended;
  syn_entry_t [SYN_NEW_MAX-1:0] fresh;
  syn_entry_t [SYN_Q_DEPTH-1:0] entry_next;
  logic flush_q;

  // Register the core flush next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

  // Commit the head in every cycle that starts non-empty
  assign pop  = occ_q != '0;
  assign base = occ_q - SYN_Q_COUNT_W'(pop);

  always_comb begin
    queue_commit = '0;
    if (pop && !flush_q) begin
      queue_commit.valid = 1'b1;
      queue_commit.word  = entry_q[0].word;
      queue_commit.delta = entry_q[0].delta;
    end
  end

  // Pack the valid ports in rank order
  always_comb begin
    fresh    = '0;
    appended = '0;
    for (int port = 0; port < SYN_NEW_MAX; port++) begin
      if (accept_queue_port[port].valid) begin
        fresh[appended[FRESH_W-1:0]].word  = accept_queue_port[port].word;
        fresh[appended[FRESH_W-1:0]].delta = accept_queue_port[port].delta;
        appended                           = appended + 1'b1;
      end
    end
  end

  // Shift out the head and append behind the kept entries
  always_comb begin
    for (int position = 0; position < SYN_Q_DEPTH; position++) begin
      logic [FRESH_W-1:0] offset;
      offset = FRESH_W'(SYN_Q_COUNT_W'(position) - base);
      if (SYN_Q_COUNT_W'(position) < base) begin
        entry_next[position] = pop ? entry_q[(position+1)%SYN_Q_DEPTH] : entry_q[position];
      end else begin
        entry_next[position] = fresh[offset];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q <= '0;
    end else if (flush_q) begin
      occ_q <= '0;
    end else begin
      occ_q <= base + appended;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || appended != '0) begin
      entry_q <= entry_next;
    end
  end

  assign queue_occ = occ_q;

endmodule
