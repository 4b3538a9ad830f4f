// Iteration scheduler

module acf_iter_sched
  import acf_pkg::*;
  import acf_core_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           rx_srst,
    input  logic                           rx_srst_next,
    // Only the valid bit and the pair index are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  gen_write_t                     gen_upd_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           gen_sched_write_next,
    input  logic         [        W_W-1:0] ctl_core_w,
    input  logic         [        W_W-1:0] ctl_core_w_loaded,
    input  logic                           deframer_core_frame_start,
    input  logic                           align_core_in_frame,
    output logic                           sched_core_flush_early,
    output logic         [  SET_SEL_W-1:0] sched_upd_forming_early,
    output slot_state_t                    sched_upd_slot,
    output logic                           sched_upd_issue_valid_early,
    output logic         [ISSUE_IDX_W-1:0] sched_upd_issue_index_early,
    output set_event_t                     sched_upd_retire,
    output logic         [   SET_MEMS-1:0] sched_upd_clear_early,
    output close_event_t                   sched_window_close,
    output set_event_t                     sched_window_clear_early,
    output logic         [        W_W-1:0] core_ctl_w_in_use
);

  localparam int unsigned EPOCH_LAST = EPOCH_CYCLES - 1;
  localparam int unsigned START_PHASE = EPOCH_CYCLES - START_TO_EPOCH;
  localparam int unsigned FORMING_SWITCH = EPOCH_LEAD + 1;
  localparam int unsigned SLOT_LAST = SLOT_CYCLES - 1;
  localparam int unsigned CLOSE_PHASE = DUE_OFFSET - 1;
  localparam int unsigned EPOCH_COUNT_W = 3;
  localparam int unsigned EPOCH_COUNT_MAX = (1 << EPOCH_COUNT_W) - 1;

  typedef logic [EPOCH_PHASE_W-1:0] phase_t;
  typedef logic [SET_SEL_W-1:0] set_sel_t;
  typedef logic [W_W-1:0] window_t;

  // Step a set index around the memories, offsets below SET_MEMS
  function automatic set_sel_t set_add(input set_sel_t base, input set_sel_t offset);
    logic [SET_SEL_W:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    if (sum >= (SET_SEL_W + 1)'(SET_MEMS)) sum = sum - (SET_SEL_W + 1)'(SET_MEMS);
    return sum[SET_SEL_W-1:0];
  endfunction

  function automatic set_sel_t set_sub(input set_sel_t base, input set_sel_t offset);
    logic [SET_SEL_W:0] sum;
    sum = {1'b0, base} + (SET_SEL_W + 1)'(SET_MEMS) - {1'b0, offset};
    if (sum >= (SET_SEL_W + 1)'(SET_MEMS)) sum = sum - (SET_SEL_W + 1)'(SET_MEMS);
    return sum[SET_SEL_W-1:0];
  endfunction

  // Slots of an epoch, as a constant table
  typedef logic [W_MAX:0][DEC_SLOT_W:0] slot_count_table_t;

  function automatic slot_count_table_t slot_count_table();
    slot_count_table_t table_value;
    for (int unsigned w = 0; w <= W_MAX; w++) begin
      table_value[w] = (DEC_SLOT_W + 1)'(slots_in_epoch(w));
    end
    return table_value;
  endfunction

  localparam slot_count_table_t SLOT_COUNT = slot_count_table();

  // Take W within its limits, growing the window by at most one set
  function automatic window_t window_adopted(input window_t requested, input window_t current);
    window_t limit;
    limit = requested;
    if (requested < window_t'(W_MIN)) limit = window_t'(W_MIN);
    if (requested > window_t'(W_MAX)) limit = window_t'(W_MAX);
    return (limit > current) ? current + 1'b1 : limit;
  endfunction

  logic running_q;
  logic flush_q;
  phase_t phase_q;
  logic [EPOCH_COUNT_W-1:0] epoch_count_q;
  set_sel_t epoch_set_q;
  set_sel_t forming_q;
  window_t window_q;
  set_sel_t oldest_q;
  logic oldest_first_q;
  set_sel_t retire_first_q;
  logic [RETIRE_CNT_W-1:0] retire_count_q;

  slot_state_t slot_q;
  set_sel_t slot_offset_q;

  logic start;
  logic running_next;
  set_sel_t forming_next;
  phase_t phase_ahead;
  logic issue_active_ahead;
  logic [DEC_SLOT_PHASE_W-1:0] issue_phase_ahead;
  logic epoch_start;
  logic phase_last;
  phase_t phase_next;
  window_t window_new;
  set_sel_t oldest_new;
  logic oldest_first_new;
  logic [RETIRE_CNT_W-1:0] retire_count_new;
  logic [EPOCH_COUNT_W-1:0] epoch_count_ahead;
  set_sel_t epoch_set_ahead;
  window_t window_ahead;
  logic epoch_start_ahead;
  window_t w_next;
  window_t window_new_ahead;
  set_sel_t oldest_new_ahead;
  slot_state_t slot_first_ahead;
  slot_state_t slot_next;
  slot_state_t slot_ahead;
  set_sel_t slot_offset_next;
  set_sel_t set_next;
  logic slot_final;
  logic [DEC_SLOT_W:0] slot_following;
  phase_t retire_offset;
  logic retire_next;
  set_event_t retire_event_next;
  set_event_t retire_event_early;
  close_event_t close_event_next;
  set_event_t clear_event_next;

  // Start on pair 0 of a generator write
  assign start = ~running_q & ~rx_srst & gen_upd_write.valid & (gen_upd_write.pair == '0);

  // Decide the flush a cycle ahead from the next RX_SRST, write valid and running state. The
  // generator's write register needs no RX_SRST mask here, because the flush flop is set in
  // every cycle of RX_SRST and so clears the running flag of the next cycle.
  assign running_next = ~flush_q & (start | running_q);
  assign sched_core_flush_early = rx_srst_next | (running_next & ~gen_sched_write_next);

  // Reset to no flush, because RX_SRST is still low in the first cycle after the release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

  // Step the epoch phase
  assign epoch_start = running_q & (phase_q == '0);
  assign phase_last  = (phase_q == phase_t'(EPOCH_LAST));
  assign phase_next  = phase_last ? '0 : phase_q + 1'b1;

  // Adopt W at the epoch start
  always_comb begin
    window_new = window_adopted(ctl_core_w, window_q);
    oldest_new = set_sub(epoch_set_q, set_sel_t'(window_new - 1'b1));
    oldest_first_new = (epoch_count_q == EPOCH_COUNT_W'(window_new));
    retire_count_new = RETIRE_CNT_W'(window_q + 1'b1 - window_new);
  end

  // Step the epoch count, epoch set and window
  always_comb begin
    epoch_count_ahead = epoch_count_q;
    epoch_set_ahead   = epoch_set_q;
    window_ahead      = window_q;
    if (flush_q) begin
      epoch_count_ahead = '0;
      epoch_set_ahead   = '0;
      window_ahead      = '0;
    end else if (start) begin
      epoch_count_ahead = EPOCH_COUNT_W'(1);
      epoch_set_ahead   = set_sel_t'(1);
      window_ahead      = window_t'(1);
    end else if (running_q) begin
      if (phase_last) begin
        epoch_set_ahead = set_add(epoch_set_q, set_sel_t'(1));
        if (epoch_count_q != EPOCH_COUNT_W'(EPOCH_COUNT_MAX)) begin
          epoch_count_ahead = epoch_count_q + 1'b1;
        end
      end
      if (epoch_start) window_ahead = window_new;
    end
  end

  // Epoch registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_count_q <= '0;
      epoch_set_q   <= '0;
      window_q      <= '0;
    end else begin
      epoch_count_q <= epoch_count_ahead;
      epoch_set_q   <= epoch_set_ahead;
      window_q      <= window_ahead;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      phase_q        <= '0;
      oldest_q       <= '0;
      oldest_first_q <= 1'b0;
      retire_first_q <= '0;
      retire_count_q <= '0;
    end else if (flush_q) begin
      running_q      <= 1'b0;
      phase_q        <= '0;
      oldest_q       <= '0;
      oldest_first_q <= 1'b0;
      retire_first_q <= '0;
      retire_count_q <= '0;
    end else if (start) begin
      running_q      <= 1'b1;
      phase_q        <= phase_t'(START_PHASE + 1);
      oldest_q       <= set_sel_t'(1);
      oldest_first_q <= 1'b1;
      retire_first_q <= '0;
      retire_count_q <= '0;
    end else if (running_q) begin
      phase_q <= phase_next;
      if (epoch_start) begin
        oldest_q       <= oldest_new;
        oldest_first_q <= oldest_first_new;
        retire_first_q <= oldest_q;
        retire_count_q <= retire_count_new;
      end
    end
  end

  // Switch the forming memory after the last write of the previous set
  always_comb begin
    forming_next = forming_q;
    if (flush_q) begin
      forming_next = set_sel_t'(1);
    end else if (running_q && phase_next == phase_t'(FORMING_SWITCH)) begin
      forming_next = set_add(forming_q, set_sel_t'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forming_q <= set_sel_t'(1);
    end else begin
      forming_q <= forming_next;
    end
  end

  // The generator buffer keeps its own copy of the forming memory
  assign sched_upd_forming_early = forming_next;

  // Find the next epoch phase
  always_comb begin
    phase_ahead = phase_q;
    if (flush_q) phase_ahead = '0;
    else if (start) phase_ahead = phase_t'(START_PHASE + 1);
    else if (running_q) phase_ahead = phase_next;
  end

  assign epoch_start_ahead = running_next & (phase_ahead == '0);

  // Take the W of the next cycle by the load rule of the receive shadow
  assign w_next = (deframer_core_frame_start | ~align_core_in_frame | rx_srst) ?
      ctl_core_w_loaded : ctl_core_w;

  // Form slot 0 a cycle ahead, from the epoch state and the W of the next cycle
  always_comb begin
    window_new_ahead = window_adopted(w_next, window_ahead);
    oldest_new_ahead = set_sub(epoch_set_ahead, set_sel_t'(window_new_ahead - 1'b1));

    slot_first_ahead = '0;
    slot_first_ahead.active = 1'b1;
    slot_first_ahead.decoded = oldest_new_ahead;
    slot_first_ahead.backward = set_sub(oldest_new_ahead, set_sel_t'(1));
    slot_first_ahead.forward = set_add(oldest_new_ahead, set_sel_t'(1));
    if (epoch_count_ahead == EPOCH_COUNT_W'(window_new_ahead)) begin
      slot_first_ahead.column_kind = FLIP_OWN;
    end else if (window_new_ahead > window_ahead) begin
      slot_first_ahead.column_kind = FLIP_DROP;
    end else begin
      slot_first_ahead.column_kind = FLIP_CLOSE;
    end
  end

  // Advance to the next slot
  always_comb begin
    slot_following = {1'b0, slot_q.slot} + 1'b1;
    slot_final = (slot_following == SLOT_COUNT[window_q]);
    slot_offset_next = (slot_offset_q == set_sel_t'(window_q - 2'd2)) ? '0 : slot_offset_q + 1'b1;
    set_next = set_add(oldest_q, slot_offset_next);

    slot_next = slot_q;
    if (slot_q.active && slot_q.phase == DEC_SLOT_PHASE_W'(SLOT_LAST)) begin
      if (slot_final) begin
        slot_next = '0;
      end else begin
        slot_next.slot = slot_following[DEC_SLOT_W-1:0];
        slot_next.phase = '0;
        slot_next.decoded = set_next;
        slot_next.backward = set_sub(set_next, set_sel_t'(1));
        slot_next.forward = set_add(set_next, set_sel_t'(1));
        if (slot_offset_next != '0) slot_next.column_kind = FLIP_APPLY;
        else if (oldest_first_q) slot_next.column_kind = FLIP_OWN;
        else slot_next.column_kind = FLIP_DROP;
      end
    end else if (slot_q.active) begin
      slot_next.phase = slot_q.phase + 1'b1;
    end
  end

  // Take the slot of the next cycle
  always_comb begin
    slot_ahead = slot_q;
    if (flush_q) slot_ahead = '0;
    else if (epoch_start_ahead) slot_ahead = slot_first_ahead;
    else if (running_q) slot_ahead = slot_next;
  end

  // Slot registers, which hold slot 0 from the first cycle of the epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q        <= '0;
      slot_offset_q <= '0;
    end else begin
      slot_q <= slot_ahead;
      if (flush_q) begin
        slot_offset_q <= '0;
      end else if (running_q) begin
        if (epoch_start) begin
          slot_offset_q <= '0;
        end else if (slot_q.active && slot_q.phase == DEC_SLOT_PHASE_W'(SLOT_LAST)) begin
          slot_offset_q <= slot_offset_next;
        end
      end
    end
  end

  assign sched_upd_slot = slot_q;

  // Issue cycle of the next cycle
  assign issue_active_ahead = slot_ahead.active;
  assign issue_phase_ahead = slot_ahead.phase;

  assign sched_upd_issue_valid_early = issue_active_ahead && !sched_core_flush_early
      && issue_phase_ahead < DEC_SLOT_PHASE_W'(ISSUE_CYCLES);
  assign sched_upd_issue_index_early = issue_phase_ahead[ISSUE_IDX_W-1:0];

  // Retire, close and clear events for the next cycle
  always_comb begin
    retire_offset = phase_next - phase_t'(SCAN_OFFSET);
    retire_next = (phase_next >= phase_t'(SCAN_OFFSET))
        && (retire_offset < phase_t'(retire_count_q));

    retire_event_next = '0;
    retire_event_next.valid = retire_next;
    retire_event_next.index = set_add(retire_first_q, retire_offset[SET_SEL_W-1:0]);

    close_event_next = '0;
    close_event_next.valid = (phase_next == phase_t'(CLOSE_PHASE)) && (retire_count_q != '0);
    close_event_next.first = retire_first_q;
    close_event_next.count = retire_count_q;

    clear_event_next = '0;
    clear_event_next.valid = phase_last;
    clear_event_next.index = epoch_set_q;
  end

  // Event registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_upd_retire   <= '0;
      sched_window_close <= '0;
    end else if (flush_q || !running_q) begin
      sched_upd_retire   <= '0;
      sched_window_close <= '0;
    end else begin
      sched_upd_retire   <= retire_event_next;
      sched_window_close <= close_event_next;
    end
  end

  // Give the retire and clear events a cycle ahead, for the set memories and the flip-map banks
  // to register next to their loads
  assign retire_event_early = (flush_q || !running_q) ? '0 : retire_event_next;
  assign sched_window_clear_early = (flush_q || !running_q) ? '0 : clear_event_next;

  // Clear each set memory a cycle after a flush or its retire event
  always_comb begin
    for (int mem = 0; mem < SET_MEMS; mem++) begin
      sched_upd_clear_early[mem] = sched_core_flush_early
          | (retire_event_early.valid && retire_event_early.index == set_sel_t'(mem));
    end
  end

  assign core_ctl_w_in_use = window_q;

endmodule
