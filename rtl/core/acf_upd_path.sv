// Syndrome update path

module acf_upd_path
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  gen_write_t                                     gen_upd_write,
    input  logic                                           sched_core_flush,
    input  logic           [ SET_SEL_W-1:0]                sched_upd_forming,
    // The slot number itself is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_state_t                                    sched_upd_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  set_event_t                                     sched_upd_retire,
    input  fm_queue_view_t [  FM_BANKS-1:0]                window_upd_fm_queue,
    output fm_push_t       [     LANES-1:0][MAX_FLIPS-1:0] upd_window_fm_push,
    output scan_result_t                                   upd_window_scan,
    output logic           [DEFERRED_W-1:0]                core_ctl_deferred
);

  localparam int unsigned PIPE_LAST = ACCEPT_DELAY;
  localparam int unsigned QUARTER_W = SET_BANK_IDX_W - LANE_IDX_W;

  flip_kind_e column_kind_q;
  logic [SET_SEL_W-1:0] decoded_q;
  logic [SET_SEL_W-1:0] backward_q;
  logic [SET_SEL_W-1:0] forward_q;

  logic issue_valid;
  logic [ISSUE_IDX_W-1:0] issue_index;

  syn_t [SET_MEMS-1:0][LANES-1:0] mem_read_data;
  bank_write_t [SET_MEMS-1:0][SET_BANKS-1:0] mem_write;
  logic [SET_MEMS-1:0][CW_PER_SET-1:0] mem_nonzero;
  logic [SET_MEMS-1:0] mem_clear;
  logic [SET_MEMS-1:0] retire_mem_free;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] bank_busy;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] own_hit;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] forward_hit;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] backward_hit;

  logic lane_in_valid_q1;
  logic [ISSUE_IDX_W-1:0] lane_in_issue_q1;
  syn_t [LANES-1:0] lane_in_syn_q1;

  logic [PIPE_LAST:2] pipe_valid_q;
  logic [ISSUE_IDX_W-1:0] pipe_issue_q[PIPE_LAST:2];
  syn_t [LANES-1:0] cross_backward_q8;
  syn_t [LANES-1:0] cross_forward_q8;

  logic [LANES-1:0] lane_out_valid;
  dec_result_t [LANES-1:0] lane_out_result;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0][ISSUE_IDX_W-1:0] lane_out_tag;
  syn_t [LANES-1:0] lane_out_syn;
  /* verilator lint_on UNUSEDSIGNAL */

  logic accept_valid;
  logic [ISSUE_IDX_W-1:0] accept_issue;
  logic [WINDOW_POS-1:0] syn_queue_held;
  logic [SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ;
  logic [LANES-1:0] accept_lane;
  logic [LANES-1:0] accept_deferred;
  syn_push_t [REQS-1:0] accept_syn_push;

  logic [LANES-1:0] own_valid;
  syn_t [LANES-1:0] own_delta;
  bank_write_t [SET_BANKS-1:0] own_bank_write;
  bank_write_t [1:0][SET_BANKS-1:0] queue_commit;
  bank_write_t [SET_BANKS-1:0] gen_bank_write;
  logic [SET_BANKS-1:0][SET_SEL_W-1:0] gen_bank_mem;
  // Fill levels are for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SET_BANKS-1:0][GEN_COUNT_W-1:0] gen_bank_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [DEFERRED_W-1:0] deferred_count;

  // Hold the slot state for acceptance and commits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_kind_q <= FLIP_DROP;
      decoded_q     <= '0;
      backward_q    <= '0;
      forward_q     <= '0;
    end else if (sched_upd_slot.active) begin
      column_kind_q <= sched_upd_slot.column_kind;
      decoded_q     <= sched_upd_slot.decoded;
      backward_q    <= sched_upd_slot.backward;
      forward_q     <= sched_upd_slot.forward;
    end
  end

  // Issue 16 codewords per cycle in the first 40 cycles of a slot
  assign issue_valid = sched_upd_slot.active
      && sched_upd_slot.phase < DEC_SLOT_PHASE_W'(ISSUE_CYCLES) && !sched_core_flush;
  assign issue_index = sched_upd_slot.phase[ISSUE_IDX_W-1:0];

  // Set memories
  for (genvar mem = 0; mem < SET_MEMS; mem++) begin : g_mem
    assign mem_clear[mem] = sched_core_flush | retire_mem_free[mem];

    acf_set_mem u_set_mem (
        .clk           (clk),
        .rst_n         (rst_n),
        .mem_clear     (mem_clear[mem]),
        .mem_read_issue(issue_index),
        .mem_read_data (mem_read_data[mem]),
        .mem_write     (mem_write[mem]),
        .mem_nonzero   (mem_nonzero[mem])
    );
  end

  acf_lane_read_mux u_lane_read_mux (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_core_flush(sched_core_flush),
      .issue_valid     (issue_valid),
      .issue_index     (issue_index),
      .issue_mem       (sched_upd_slot.decoded),
      .mem_read_data   (mem_read_data),
      .lane_in_valid_q1(lane_in_valid_q1),
      .lane_in_issue_q1(lane_in_issue_q1),
      .lane_in_syn_q1  (lane_in_syn_q1)
  );

  // Decoder lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    acf_dec_lane #(
        .TAG_W(ISSUE_IDX_W)
    ) u_dec_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .lane_in_valid  (lane_in_valid_q1),
        .lane_in_syn    (lane_in_syn_q1[lane]),
        .lane_in_tag    (lane_in_issue_q1),
        .lane_out_valid (lane_out_valid[lane]),
        .lane_out_result(lane_out_result[lane]),
        .lane_out_tag   (lane_out_tag[lane]),
        .lane_out_syn   (lane_out_syn[lane])
    );
  end

  // Track issue cycles in flight, a flush drops them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else if (sched_core_flush) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE_LAST-1:2], lane_in_valid_q1};
    end
  end

  always_ff @(posedge clk) begin
    if (lane_in_valid_q1) begin
      pipe_issue_q[2] <= lane_in_issue_q1;
    end
    for (int stage = 3; stage <= PIPE_LAST; stage++) begin
      if (pipe_valid_q[stage-1]) begin
        pipe_issue_q[stage] <= pipe_issue_q[stage-1];
      end
    end
  end

  // Look up the crossing terms a cycle ahead of acceptance
  always_ff @(posedge clk) begin
    if (pipe_valid_q[PIPE_LAST-1]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cross_forward_q8[lane] <= POS_SYN[{pipe_issue_q[PIPE_LAST-1], LANE_IDX_W'(lane)}];
        cross_backward_q8[lane] <= POS_SYN[CW_POS_W'(ROW_W)
            + CW_POS_W'({pipe_issue_q[PIPE_LAST-1], LANE_IDX_W'(lane)})];
      end
    end
  end

  assign accept_valid = pipe_valid_q[PIPE_LAST] && (&lane_out_valid) && !sched_core_flush;
  assign accept_issue = pipe_issue_q[PIPE_LAST];

  // Acceptance
  acf_accept u_accept (
      .accept_valid       (accept_valid),
      .lane_out_result    (lane_out_result),
      .accept_issue       (accept_issue),
      .accept_column_kind (column_kind_q),
      .accept_decoded     (decoded_q),
      .accept_backward    (backward_q),
      .syn_queue_held     (syn_queue_held),
      .syn_queue_occ      (syn_queue_occ),
      .window_upd_fm_queue(window_upd_fm_queue),
      .accept_lane        (accept_lane),
      .accept_deferred    (accept_deferred),
      .accept_syn_push    (accept_syn_push),
      .upd_window_fm_push (upd_window_fm_push)
  );

  // Own write-back of applied and primer flips
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      own_valid[lane] = accept_lane[lane] && !lane_out_result[lane].fail
          && lane_out_result[lane].count != '0;
      own_delta[lane] = '0;
      for (int flip = 0; flip < MAX_FLIPS; flip++) begin
        if (flip < int'(lane_out_result[lane].count)
            && (lane_out_result[lane].pos[flip] >= CW_POS_W'(ROW_W)
                || column_kind_q != FLIP_DROP)) begin
          own_delta[lane] = own_delta[lane] ^ flip_syndrome(lane_out_result[lane].pos[flip]);
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < SET_BANKS; bank++) begin
      own_bank_write[bank].valid = own_valid[bank%LANES]
          && QUARTER_W'(bank / LANES) == accept_issue[QUARTER_W-1:0];
      own_bank_write[bank].word = accept_issue[ISSUE_IDX_W-1:QUARTER_W];
      own_bank_write[bank].delta = own_delta[bank%LANES];
    end
  end

  // Backward and forward syndrome queues
  for (genvar direction = 0; direction < 2; direction++) begin : g_direction
    for (genvar bank = 0; bank < SET_BANKS; bank++) begin : g_queue
      logic [SET_BANK_WORDS-1:0] queue_held;

      acf_syn_queue #(
          .FORWARD(1'(direction)),
          .BANK   (SET_BANK_IDX_W'(bank))
      ) u_syn_queue (
          .clk             (clk),
          .rst_n           (rst_n),
          .sched_core_flush(sched_core_flush),
          .accept_syn_push (accept_syn_push),
          .lane_cross_term (direction == 1 ? cross_forward_q8 : cross_backward_q8),
          .queue_occ       (syn_queue_occ[direction*SET_BANKS+bank]),
          .queue_held      (queue_held),
          .queue_commit    (queue_commit[direction][bank])
      );

      for (genvar word = 0; word < SET_BANK_WORDS; word++) begin : g_held
        assign syn_queue_held[direction*CW_PER_SET+word*SET_BANKS+bank] = queue_held[word];
      end
    end
  end

  // Generator buffers
  acf_gen_buffer u_gen_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_core_flush (sched_core_flush),
      .gen_upd_write    (gen_upd_write),
      .sched_upd_forming(sched_upd_forming),
      .bank_busy        (bank_busy),
      .gen_bank_write   (gen_bank_write),
      .gen_bank_mem     (gen_bank_mem),
      .gen_bank_count   (gen_bank_count)
  );

  // Route each bank write by the role of its memory
  always_comb begin
    for (int mem = 0; mem < SET_MEMS; mem++) begin
      for (int bank = 0; bank < SET_BANKS; bank++) begin
        own_hit[mem][bank] = own_bank_write[bank].valid && decoded_q == SET_SEL_W'(mem);
        forward_hit[mem][bank] = queue_commit[1][bank].valid && forward_q == SET_SEL_W'(mem);
        backward_hit[mem][bank] = queue_commit[0][bank].valid && backward_q == SET_SEL_W'(mem);
      end
    end
  end

  assign bank_busy = own_hit | forward_hit | backward_hit;

  always_comb begin
    for (int mem = 0; mem < SET_MEMS; mem++) begin
      for (int bank = 0; bank < SET_BANKS; bank++) begin
        if (own_hit[mem][bank]) begin
          mem_write[mem][bank] = own_bank_write[bank];
        end else if (forward_hit[mem][bank]) begin
          mem_write[mem][bank] = queue_commit[1][bank];
        end else if (backward_hit[mem][bank]) begin
          mem_write[mem][bank] = queue_commit[0][bank];
        end else if (gen_bank_write[bank].valid && gen_bank_mem[bank] == SET_SEL_W'(mem)) begin
          mem_write[mem][bank] = gen_bank_write[bank];
        end else begin
          mem_write[mem][bank] = '0;
        end
      end
    end
  end

  // Retire scanner
  acf_retire_scan u_retire_scan (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_core_flush(sched_core_flush),
      .sched_upd_retire(sched_upd_retire),
      .mem_nonzero     (mem_nonzero),
      .retire_mem_free (retire_mem_free),
      .upd_window_scan (upd_window_scan)
  );

  // Count deferred lanes for the next cycle
  assign deferred_count = DEFERRED_W'(count_ones_64(64'(accept_deferred)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_ctl_deferred <= '0;
    end else begin
      core_ctl_deferred <= deferred_count;
    end
  end

endmodule
