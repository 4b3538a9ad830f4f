// Syndrome queue checker

module acf_syn_queue_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   sched_core_flush,
    input syn_port_t   [  SYN_NEW_MAX-1:0]        accept_queue_port,
    input logic        [SYN_Q_COUNT_W-1:0]        queue_occ,
    input bank_write_t                            queue_commit
);

  localparam int unsigned AGE_W = $clog2(SYN_Q_DEPTH + 1);

  syn_entry_t [SYN_Q_DEPTH-1:0] model_q;
  logic [SYN_Q_DEPTH-1:0][AGE_W-1:0] age_q;
  logic [SYN_Q_COUNT_W-1:0] count_q;

  logic model_pop;
  logic [SYN_Q_COUNT_W-1:0] kept;
  logic [SYN_Q_COUNT_W-1:0] offered;
  logic fits;
  logic commit_ok;
  logic count_ok;
  logic ages_ok;
  syn_entry_t [SYN_Q_DEPTH-1:0] model_next;
  logic [SYN_Q_DEPTH-1:0][AGE_W-1:0] age_next;
  logic [SYN_Q_COUNT_W-1:0] count_next;

  // Count the offered groups and the room behind the kept entries
  assign model_pop = count_q != '0;
  assign kept = count_q - SYN_Q_COUNT_W'(model_pop);
  always_comb begin
    offered = '0;
    for (int port = 0; port < SYN_NEW_MAX; port++) begin
      offered = offered + SYN_Q_COUNT_W'(accept_queue_port[port].valid);
    end
  end
  assign fits = SYN_Q_COUNT_W'(kept + offered) <= SYN_Q_COUNT_W'(SYN_Q_DEPTH);

  // Shift the reference queue and append the offered groups in port order
  always_comb begin
    model_next = model_q;
    age_next = age_q;
    count_next = kept;
    if (model_pop) begin
      for (int position = 0; position < SYN_Q_DEPTH - 1; position++) begin
        model_next[position] = model_q[position+1];
        age_next[position] = age_q[position+1];
      end
    end
    for (int position = 0; position < SYN_Q_DEPTH; position++) begin
      age_next[position] = age_next[position] + 1'b1;
    end
    for (int port = 0; port < SYN_NEW_MAX; port++) begin
      if (accept_queue_port[port].valid && count_next < SYN_Q_COUNT_W'(SYN_Q_DEPTH)) begin
        model_next[count_next[$clog2(SYN_Q_DEPTH)-1:0]].word = accept_queue_port[port].word;
        model_next[count_next[$clog2(SYN_Q_DEPTH)-1:0]].delta = accept_queue_port[port].delta;
        age_next[count_next[$clog2(SYN_Q_DEPTH)-1:0]] = '0;
        count_next = count_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      model_q <= '0;
      age_q   <= '0;
    end else if (sched_core_flush) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
      model_q <= model_next;
      age_q   <= age_next;
    end
  end

  // Compare the head, the occupancy and the age of every entry
  assign commit_ok = sched_core_flush ? !queue_commit.valid :
      queue_commit.valid == model_pop &&
      (!model_pop || (queue_commit.word == model_q[0].word && queue_commit.delta == model_q[0].delta));
  assign count_ok = queue_occ == count_q;
  always_comb begin
    ages_ok = 1'b1;
    for (int position = 0; position < SYN_Q_DEPTH; position++) begin
      if (SYN_Q_COUNT_W'(position) < count_q && age_q[position] >= AGE_W'(SYN_Q_DEPTH)) begin
        ages_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic past_reset_q = 1'b0;
  always_ff @(posedge clk) past_reset_q <= 1'b1;
  always_comb if (!past_reset_q) assume (!rst_n);
  always_comb if (rst_n) assume (fits);
  always_comb if (rst_n && past_reset_q) assert (commit_ok);
  always_comb if (rst_n && past_reset_q) assert (count_ok);
  always_comb if (rst_n && past_reset_q) assert (ages_ok);
`else
  // Acceptance never offers more groups than fit
  a_fits: assert property (@(posedge clk) disable iff (!rst_n) fits);
  // Entries leave in order, once each, within the queue depth in cycles
  a_head: assert property (@(posedge clk) disable iff (!rst_n)
      !sched_core_flush && model_pop |-> queue_commit.valid &&
      queue_commit.word == model_q[0].word && queue_commit.delta == model_q[0].delta);
  a_idle: assert property (@(posedge clk) disable iff (!rst_n)
      sched_core_flush || !model_pop |-> !queue_commit.valid);
  a_count: assert property (@(posedge clk) disable iff (!rst_n) count_ok);
  a_age: assert property (@(posedge clk) disable iff (!rst_n) ages_ok);
`endif

endmodule
