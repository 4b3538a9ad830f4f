// Iteration scheduler checker

module acf_iter_sched_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
(
    input logic                         clk,
    // Reset both clears the trackers and disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                         rx_srst,
    input logic                         rx_srst_next,
    // Only the valid bit and the pair index are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input gen_write_t                   gen_upd_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         gen_sched_write_next,
    input logic         [      W_W-1:0] ctl_core_w,
    input logic         [      W_W-1:0] w_next,
    input logic                         sched_core_flush,
    input logic         [SET_SEL_W-1:0] sched_upd_forming,
    input slot_state_t                  sched_upd_slot,
    input set_event_t                   sched_upd_retire,
    input close_event_t                 sched_window_close,
    input set_event_t                   sched_window_clear_early,
    input logic         [      W_W-1:0] core_ctl_w_in_use
);

  localparam int unsigned SINCE_W = 10;
  localparam int unsigned EPOCH_PAIR = WORDS_PER_FRAME - 1 - EPOCH_LEAD;
  localparam int unsigned CLOSE_PHASE = DUE_OFFSET - 1;
  localparam int unsigned SLOT_LAST = SLOT_CYCLES - 1;
  localparam int unsigned LAST_ACCEPT = ISSUE_CYCLES - 1 + ACCEPT_DELAY;

  typedef logic [SET_SEL_W-1:0] set_sel_t;

  // Step a set index around the memories
  function automatic set_sel_t set_step(input set_sel_t base, input int offset);
    return set_sel_t'((int'(base) + offset + SET_MEMS) % SET_MEMS);
  endfunction

  function automatic logic [BLOCK_SLOTS-1:0] range_mask(input set_sel_t first,
                                                        input int unsigned count);
    logic [BLOCK_SLOTS-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < count; i++) mask[set_step(first, int'(i))] = 1'b1;
    return mask;
  endfunction

  logic                           slot_start;
  logic                           epoch_start;
  logic                           epoch_seen_q;
  logic        [     SINCE_W-1:0] since_epoch_q;
  set_sel_t                       oldest_q;
  logic        [RETIRE_CNT_W-1:0] close_count_q;
  set_sel_t                       next_close_q;
  logic        [ BLOCK_SLOTS-1:0] open_q;
  logic        [ BLOCK_SLOTS-1:0] open_now;
  logic        [ BLOCK_SLOTS-1:0] close_mask;
  logic        [ BLOCK_SLOTS-1:0] retire_pending_q;
  logic        [     SINCE_W-1:0] retire_offset;
  int unsigned                    pass_length;
  logic        [         W_W-1:0] window_limit;
  logic        [         W_W-1:0] window_expected;
  logic        [         W_W-1:0] window_adopted_q;

  // Take the slot clear as the flip-map banks register it
  set_event_t sched_window_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sched_window_clear <= '0;
    else sched_window_clear <= sched_window_clear_early;
  end

  assign slot_start = sched_upd_slot.active && sched_upd_slot.phase == '0;
  assign epoch_start = slot_start && sched_upd_slot.slot == '0;
  assign open_now = open_q | (sched_window_clear.valid ? range_mask(
      sched_window_clear.index, 1
  ) : '0);
  assign close_mask = range_mask(sched_window_close.first, int'(sched_window_close.count));
  assign retire_offset = since_epoch_q + 1'b1 - SINCE_W'(SCAN_OFFSET);
  assign pass_length = (core_ctl_w_in_use > W_W'(1)) ? int'(core_ctl_w_in_use) - 1 : 1;

  // Expected window from the W sampled at the epoch start
  always_comb begin
    window_limit = ctl_core_w;
    if (ctl_core_w < W_W'(W_MIN)) window_limit = W_W'(W_MIN);
    if (ctl_core_w > W_W'(W_MAX)) window_limit = W_W'(W_MAX);
  end

  assign window_expected = (window_limit > core_ctl_w_in_use) ? core_ctl_w_in_use + 1'b1 :
      window_limit;

  always_ff @(posedge clk) begin
    window_adopted_q <= window_expected;
  end

  // Track epochs, open blocks and pending retirements
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_seen_q     <= 1'b0;
      since_epoch_q    <= '0;
      oldest_q         <= '0;
      close_count_q    <= '0;
      next_close_q     <= set_sel_t'(1);
      open_q           <= '0;
      retire_pending_q <= '0;
    end else if (sched_core_flush) begin
      epoch_seen_q     <= 1'b0;
      since_epoch_q    <= '0;
      close_count_q    <= '0;
      next_close_q     <= set_sel_t'(1);
      open_q           <= '0;
      retire_pending_q <= '0;
    end else begin
      if (epoch_start) begin
        epoch_seen_q  <= 1'b1;
        since_epoch_q <= '0;
        oldest_q      <= sched_upd_slot.decoded;
      end else if (epoch_seen_q && since_epoch_q != '1) begin
        since_epoch_q <= since_epoch_q + 1'b1;
      end
      if (sched_window_close.valid) begin
        close_count_q    <= sched_window_close.count;
        next_close_q     <= set_step(sched_window_close.first, int'(sched_window_close.count));
        retire_pending_q <= close_mask;
      end else if (sched_upd_retire.valid) begin
        retire_pending_q[sched_upd_retire.index] <= 1'b0;
      end
      open_q <= open_now & ~(sched_window_close.valid ? close_mask : '0);
    end
  end

  // Epoch starts with pair 312 of the last set and recurs every 320 cycles
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      epoch_start |-> gen_upd_write.valid && gen_upd_write.pair == WORD_IDX_W'(EPOCH_PAIR));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      epoch_start && epoch_seen_q |-> since_epoch_q == SINCE_W'(EPOCH_CYCLES - 1));

  // Slots start every 53 cycles from the epoch start
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      slot_start && !epoch_start |-> epoch_seen_q
      && since_epoch_q + 1'b1 == SINCE_W'(SLOT_CYCLES * int'(sched_upd_slot.slot)));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_slot.active && sched_upd_slot.phase != DEC_SLOT_PHASE_W'(SLOT_LAST)
      |=> sched_upd_slot.active && sched_upd_slot.phase == $past(
      sched_upd_slot.phase
  ) + 1'b1 && $stable(
      sched_upd_slot.slot
  ) && $stable(
      sched_upd_slot.decoded
  ) && $stable(
      sched_upd_slot.backward
  ) && $stable(
      sched_upd_slot.forward
  ) && $stable(
      sched_upd_slot.column_kind
  ));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_slot.active |-> sched_upd_slot.phase <= DEC_SLOT_PHASE_W'(SLOT_LAST));

  // At most the slots of the passes table
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_slot.active |-> int'(sched_upd_slot.slot) < SLOTS_PER_EPOCH);

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      slot_start && !epoch_start |->
      int'(sched_upd_slot.slot) < acf_rx_model_pkg::epoch_slots(int'(core_ctl_w_in_use)));

  // Sets in the order of the passes table
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      slot_start && !epoch_start |->
      sched_upd_slot.decoded == set_step(
      oldest_q, int'(sched_upd_slot.slot) % pass_length
  ));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_slot.active |-> sched_upd_slot.forward == set_step(
      sched_upd_slot.decoded, 1
  ));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_slot.active && sched_upd_slot.column_kind != FLIP_OWN
      |-> sched_upd_slot.backward == set_step(
      sched_upd_slot.decoded, -1
  ));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_slot.active |-> sched_upd_slot.column_kind inside {FLIP_DROP, FLIP_OWN, FLIP_APPLY, FLIP_CLOSE});

  // Only slot 0 closes a block, and it applies its backward flips only then
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_slot.active |-> (sched_upd_slot.column_kind == FLIP_CLOSE)
      == (sched_upd_slot.slot == '0 && sched_upd_slot.column_kind != FLIP_DROP
          && sched_upd_slot.column_kind != FLIP_OWN));

  // Effective window grows by at most one per epoch
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush) $changed(
      core_ctl_w_in_use
  ) && $past(
      core_ctl_w_in_use
  ) != '0 && core_ctl_w_in_use != '0 |-> core_ctl_w_in_use <= $past(
      core_ctl_w_in_use
  ) + 1'b1 && $past(
      epoch_start
  ));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush) core_ctl_w_in_use <= W_W'(W_MAX));

  // W is taken in the epoch start cycle and clamped to the supported range
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush) $past(
      epoch_start
  ) && !$past(
      sched_core_flush
  ) |-> core_ctl_w_in_use == window_adopted_q);

  // Slot 0 decodes the oldest set of the window adopted in its own first cycle, and closes a
  // block unless the window grows. The forming memory still holds the set before the epoch.
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      epoch_start |-> sched_upd_slot.decoded == set_step(
      sched_upd_forming, 2 - int'(window_expected)
  ));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      epoch_start |-> (sched_upd_slot.column_kind == FLIP_CLOSE)
      == (window_expected <= core_ctl_w_in_use));

  // Blocks close once, in order, and stay closed
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_window_clear.valid |-> !open_q[sched_window_clear.index] && epoch_start);

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_window_close.valid |-> (close_mask & ~open_q) == '0
      && sched_window_close.first == next_close_q
      && since_epoch_q + 1'b1 == SINCE_W'(CLOSE_PHASE)
      && sched_window_close.count != '0
      && int'(sched_window_close.count) <= MAX_RETIRE);

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_slot.active |-> open_now[sched_upd_slot.decoded]);

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_slot.active && sched_upd_slot.column_kind inside {FLIP_APPLY, FLIP_CLOSE}
      && sched_upd_slot.phase <= DEC_SLOT_PHASE_W'(LAST_ACCEPT) |-> open_now[sched_upd_slot.backward]);

  // Retire exactly the closed blocks, in order, from the scan offset on
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_upd_retire.valid |-> retire_pending_q[sched_upd_retire.index]
      && retire_offset < SINCE_W'(close_count_q)
      && sched_upd_retire.index == set_step(
      next_close_q, int'(retire_offset) - int'(close_count_q)
  ));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      sched_window_close.valid |-> retire_pending_q == '0);

  // Next-cycle RX_SRST, write valid and W hold their promise, so the flush and slot 0 can be
  // decided early
  assert property (@(posedge clk) disable iff (!rst_n) rx_srst == $past(rx_srst_next));

  assert property (@(posedge clk) disable iff (!rst_n) ctl_core_w == $past(w_next));

  assert property (@(posedge clk) disable iff (!rst_n)
      gen_upd_write.valid == $past(gen_sched_write_next && !rx_srst));

  // Flush empties the schedule
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_core_flush == (rx_srst || (core_ctl_w_in_use != '0 && !gen_upd_write.valid)));

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_core_flush |=> !sched_upd_slot.active && !sched_upd_retire.valid
      && !sched_window_close.valid && !sched_window_clear.valid && core_ctl_w_in_use == '0);

  // Forming memory steps with pair 0 of each set
  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      gen_upd_write.valid && $past(
      gen_upd_write.valid
  ) && !$past(
      sched_core_flush
  ) && $past(
      core_ctl_w_in_use
  ) != '0 |-> sched_upd_forming == (gen_upd_write.pair == '0 ? set_step(
      $past(sched_upd_forming), 1
  ) : $past(
      sched_upd_forming
  )));

  assert property (@(posedge clk) disable iff (!rst_n || sched_core_flush)
      core_ctl_w_in_use == '0 |-> sched_upd_forming == set_sel_t'(1));

  // Outputs are defined out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sched_core_flush, sched_upd_slot, sched_upd_retire, sched_window_close}
  ));

endmodule
