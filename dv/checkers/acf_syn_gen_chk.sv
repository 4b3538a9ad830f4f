// Syndrome generator checker

module acf_syn_gen_chk
  import acf_pkg::*;
  import acf_syn_gen_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       rx_srst,
    // The checker looks at the control fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input line_word_t align_gen_pair,
    input logic       align_gen_primer,
    input gen_write_t gen_upd_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       gen_sched_write_next,
    input logic       gen_sched_block_start
);

  localparam int unsigned LAST_WORD = WORDS_PER_FRAME - 1;

  logic run_open;
  logic block_seen;

  // Track whether a whole block has arrived since the last break
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_open   <= 1'b0;
      block_seen <= 1'b0;
    end else if (rx_srst || !align_gen_pair.valid) begin
      run_open   <= 1'b0;
      block_seen <= 1'b0;
    end else if (align_gen_pair.sof) begin
      run_open <= 1'b1;
    end else if (run_open && align_gen_pair.word == WORD_IDX_W'(LAST_WORD)) begin
      block_seen <= 1'b1;
    end
  end

  // Input stream
  a_primer_follows_break :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_gen_pair.valid && align_gen_pair.sof && !align_gen_primer && !rx_srst |-> block_seen)
  else $error("non-primer block without a complete previous block");

  a_word_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_gen_pair.valid |-> align_gen_pair.word <= WORD_IDX_W'(LAST_WORD))
  else $error("aligned word index out of range");

  // Writes
  a_no_write_in_primer :
  assert property (@(posedge clk) disable iff (!rst_n) gen_upd_write.valid |-> $past(
      align_gen_pair.valid && !align_gen_primer, GEN_LAT
  ))
  else $error("write for a primer or invalid row pair");

  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_upd_write.valid |-> gen_upd_write.pair == $past(
      align_gen_pair.word, GEN_LAT
  ))
  else $error("write pair does not match the row pair %0d cycles earlier", GEN_LAT);

  a_pair_increments :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_upd_write.valid && gen_upd_write.pair != '0 |->
      $past(
      gen_upd_write.valid
  ) && !$past(
      gen_upd_write.last
  ) && gen_upd_write.pair == $past(
      gen_upd_write.pair
  ) + 1'b1)
  else $error("write pair %0d does not follow the previous write", gen_upd_write.pair);

  a_set_starts_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_upd_write.valid && gen_upd_write.pair == '0 |->
      !$past(
      gen_upd_write.valid
  ) || $past(
      gen_upd_write.last
  ))
  else $error("set restarted before its last write");

  a_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_upd_write.valid |-> gen_upd_write.last == (gen_upd_write.pair == WORD_IDX_W'(LAST_WORD)))
  else $error("last flag on pair %0d", gen_upd_write.pair);

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) rx_srst |=> !gen_upd_write.valid)
  else $error("write while the receive path is in reset");

  a_write_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_upd_write.valid == $past(gen_sched_write_next && !rx_srst))
  else $error("write valid differs from the value shown a cycle ahead");

  // Block start pulse
  a_block_start :
  assert property (@(posedge clk) disable iff (!rst_n) gen_sched_block_start == $past(
      align_gen_pair.valid && align_gen_pair.sof && !rx_srst
  ))
  else $error("block start pulse misplaced");

endmodule
