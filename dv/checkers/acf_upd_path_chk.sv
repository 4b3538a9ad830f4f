// Update path checker

module acf_upd_path_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                sched_core_flush,
    input slot_state_t                                         sched_upd_slot,
    input fm_queue_view_t [   FM_BANKS-1:0]                    window_upd_fm_queue,
    input fm_push_t       [      LANES-1:0][    MAX_FLIPS-1:0] upd_window_fm_push,
    input logic           [ DEFERRED_W-1:0]                    core_ctl_deferred,
    input logic           [ SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ,
    input logic           [ WINDOW_POS-1:0]                    syn_queue_held,
    input bank_write_t    [            1:0][    SET_BANKS-1:0] queue_commit,
    input logic           [  SET_SEL_W-1:0]                    decoded_q,
    input logic           [  SET_SEL_W-1:0]                    backward_q,
    input logic           [  SET_SEL_W-1:0]                    forward_q,
    input logic           [   SET_MEMS-1:0][    SET_BANKS-1:0] own_hit,
    input logic           [   SET_MEMS-1:0][    SET_BANKS-1:0] forward_hit,
    input logic           [   SET_MEMS-1:0][    SET_BANKS-1:0] backward_hit,
    input bank_write_t    [  SET_BANKS-1:0]                    gen_bank_write,
    input logic           [  SET_BANKS-1:0][    SET_SEL_W-1:0] gen_bank_mem,
    input logic           [  SET_BANKS-1:0][  GEN_COUNT_W-1:0] gen_bank_count,
    input logic           [   SET_MEMS-1:0][    SET_BANKS-1:0] bank_busy,
    input logic           [      LANES-1:0]                    accept_deferred,
    input logic           [      LANES-1:0]                    own_valid,
    input syn_push_t      [       REQS-1:0]                    accept_syn_push,
    input logic                                                accept_valid,
    input logic           [ISSUE_IDX_W-1:0]                    accept_issue,
    input logic           [      LANES-1:0][  ISSUE_IDX_W-1:0] lane_out_tag
);

  localparam int unsigned COMMIT_FIRST = ACCEPT_DELAY + 1;
  localparam int unsigned COMMIT_LAST = SLOT_CYCLES - 2;
  localparam int unsigned DRAINED_PHASE = SLOT_CYCLES - 1;

  logic syn_occ_ok;
  logic syn_held_distinct;
  logic syn_queues_empty;
  logic commit_any;
  logic fm_room_ok;
  logic fm_entry_consistent;
  logic deferred_silent;
  logic bank_single_writer;
  logic gen_yields;
  logic gen_fill_ok;
  logic lane_tags_match;
  logic commit_phase;

  // Syndrome queue state
  always_comb begin
    syn_occ_ok = 1'b1;
    syn_held_distinct = 1'b1;
    syn_queues_empty = 1'b1;
    commit_any = 1'b0;
    for (int queue = 0; queue < SYN_QUEUES; queue++) begin
      int held_count;
      held_count = 0;
      for (int word = 0; word < SET_BANK_WORDS; word++) begin
        held_count += int'(syn_queue_held[(queue/SET_BANKS)*CW_PER_SET+word*SET_BANKS+queue%SET_BANKS]);
      end
      if (syn_queue_occ[queue] > SYN_Q_COUNT_W'(SYN_Q_DEPTH)) syn_occ_ok = 1'b0;
      if (syn_queue_occ[queue] != '0 && held_count != int'(syn_queue_occ[queue]) - 1) begin
        syn_held_distinct = 1'b0;
      end
      if (syn_queue_occ[queue] != '0) syn_queues_empty = 1'b0;
    end
    for (int direction = 0; direction < 2; direction++) begin
      for (int bank = 0; bank < SET_BANKS; bank++) begin
        if (queue_commit[direction][bank].valid) commit_any = 1'b1;
      end
    end
  end

  assign commit_phase = sched_upd_slot.active
      && sched_upd_slot.phase >= DEC_SLOT_PHASE_W'(COMMIT_FIRST)
      && sched_upd_slot.phase <= DEC_SLOT_PHASE_W'(COMMIT_LAST);

  // Flip-map pushes against the queue view
  always_comb begin
    fm_room_ok = 1'b1;
    fm_entry_consistent = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int flip = 0; flip < MAX_FLIPS; flip++) begin
        fm_push_t push;
        int queue;
        push  = upd_window_fm_push[lane][flip];
        queue = int'(fm_queue_index(push.row, push.col));
        if (push.valid) begin
          if (push.merge) begin
            if (FM_Q_COUNT_W'(push.entry) >= window_upd_fm_queue[queue].occ
                || (window_upd_fm_queue[queue].pop && push.entry == '0)
                || window_upd_fm_queue[queue].addr[push.entry] != push.addr) begin
              fm_entry_consistent = 1'b0;
            end
          end else if (int'(window_upd_fm_queue[queue].occ) - int'(window_upd_fm_queue[queue].pop)
                       + int'(push.entry) >= FM_Q_DEPTH) begin
            fm_room_ok = 1'b0;
          end
          for (int other = 0; other < LANES * MAX_FLIPS; other++) begin
            if (upd_window_fm_push[other/MAX_FLIPS][other%MAX_FLIPS].valid
                && upd_window_fm_push[other/MAX_FLIPS][other%MAX_FLIPS].row == push.row
                && upd_window_fm_push[other/MAX_FLIPS][other%MAX_FLIPS].col == push.col
                && (upd_window_fm_push[other/MAX_FLIPS][other%MAX_FLIPS].addr == push.addr)
                != (upd_window_fm_push[other/MAX_FLIPS][other%MAX_FLIPS].merge == push.merge
                    && upd_window_fm_push[other/MAX_FLIPS][other%MAX_FLIPS].entry == push.entry)) begin
              fm_entry_consistent = 1'b0;
            end
          end
        end
      end
    end
  end

  // Deferred lanes leave every queue and memory alone
  always_comb begin
    deferred_silent = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (accept_deferred[lane]) begin
        if (own_valid[lane]) deferred_silent = 1'b0;
        for (int flip = 0; flip < MAX_FLIPS; flip++) begin
          if (upd_window_fm_push[lane][flip].valid) deferred_silent = 1'b0;
          if (accept_syn_push[lane*MAX_FLIPS+flip].valid) deferred_silent = 1'b0;
        end
      end
    end
  end

  // One writer per bank, the generator yields
  always_comb begin
    bank_single_writer = 1'b1;
    gen_yields = 1'b1;
    gen_fill_ok = 1'b1;
    for (int mem = 0; mem < SET_MEMS; mem++) begin
      for (int bank = 0; bank < SET_BANKS; bank++) begin
        if (int'(own_hit[mem][bank]) + int'(forward_hit[mem][bank])
            + int'(backward_hit[mem][bank]) > 1) begin
          bank_single_writer = 1'b0;
        end
      end
    end
    for (int bank = 0; bank < SET_BANKS; bank++) begin
      if (gen_bank_write[bank].valid && bank_busy[gen_bank_mem[bank]][bank]) gen_yields = 1'b0;
      if (gen_bank_count[bank] > GEN_COUNT_W'(GEN_FIFO_DEPTH)) gen_fill_ok = 1'b0;
    end
  end

  always_comb begin
    lane_tags_match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_out_tag[lane] != accept_issue) lane_tags_match = 1'b0;
    end
  end

  a_syn_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) syn_occ_ok);

  a_syn_target_once :
  assert property (@(posedge clk) disable iff (!rst_n) syn_held_distinct);

  a_fm_room :
  assert property (@(posedge clk) disable iff (!rst_n) fm_room_ok);

  a_fm_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fm_entry_consistent);

  a_deferred_silent :
  assert property (@(posedge clk) disable iff (!rst_n) deferred_silent);

  a_deferred_range :
  assert property (@(posedge clk) disable iff (!rst_n) core_ctl_deferred <= DEFERRED_W'(LANES));

  a_deferred_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) sched_core_flush |=> core_ctl_deferred == '0);

  a_commit_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) commit_any |-> commit_phase);

  a_commit_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_any |-> forward_q == sched_upd_slot.forward && decoded_q == sched_upd_slot.decoded
        && (backward_q == sched_upd_slot.backward || sched_upd_slot.column_kind == FLIP_OWN)
        && forward_q != decoded_q && backward_q != decoded_q && forward_q != backward_q);

  a_commit_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) sched_core_flush |-> !commit_any);

  a_queues_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sched_upd_slot.active || sched_upd_slot.phase == DEC_SLOT_PHASE_W'(DRAINED_PHASE)
        |-> syn_queues_empty);

  a_bank_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n) bank_single_writer);

  a_gen_yields :
  assert property (@(posedge clk) disable iff (!rst_n) gen_yields);

  a_gen_fill :
  assert property (@(posedge clk) disable iff (!rst_n) gen_fill_ok);

  a_lane_tags :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid |-> lane_tags_match);

endmodule
