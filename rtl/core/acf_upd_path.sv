// Syndrome update path

module acf_upd_path
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  gen_write_t                                        gen_upd_write,
    input  logic                                              sched_core_flush_early,
    input  logic            [  SET_SEL_W-1:0]                 sched_upd_forming_early,
    // The slot number itself is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_state_t                                       sched_upd_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              sched_upd_issue_valid_early,
    input  logic            [ISSUE_IDX_W-1:0]                 sched_upd_issue_index_early,
    input  set_event_t                                        sched_upd_retire,
    input  logic            [   SET_MEMS-1:0]                 sched_upd_clear_early,
    input  fm_queue_state_t [   FM_BANKS-1:0]                 window_upd_fm_state,
    output fm_port_t        [   FM_BANKS-1:0][FM_NEW_MAX-1:0] upd_window_fm_port,
    input  logic            [ CS_COUNT_W-1:0]                 window_upd_cs_free,
    output cs_port_t        [   CS_DEPTH-1:0]                 upd_window_cs_port,
    input  logic            [ CW_PER_SET-1:0]                 window_upd_cs_rows,
    input  set_event_t                                        window_upd_cs_set,
    output scan_result_t                                      upd_window_scan,
    output logic            [ DEFERRED_W-1:0]                 core_ctl_deferred
);

  localparam int unsigned PIPE_LAST = ACCEPT_DELAY;
  localparam int unsigned LANE_OUT = 1 + LANE_LAT;

  if (REQ_STAGES != 2) begin : g_stage_check
    $error("acf_upd_path has two request stages but REQ_STAGES is %0d", REQ_STAGES);
  end

  flip_kind_e column_kind_q;
  logic [SET_SEL_W-1:0] decoded_q;
  logic [SET_SEL_W-1:0] backward_q;
  logic [SET_SEL_W-1:0] forward_q;

  logic issue_valid;
  logic [ISSUE_IDX_W-1:0] issue_index;

  syn_t [SET_MEMS-1:0][LANES-1:0] mem_read_data;
  bank_write_t [SET_MEMS-1:0][SET_BANKS-1:0] mem_write;
  logic [SET_MEMS-1:0][CW_PER_SET-1:0] mem_nonzero;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] bank_busy;
  // Write sources by memory, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SET_MEMS-1:0][SET_BANKS-1:0] own_hit;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] forward_hit;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] backward_hit;
  /* verilator lint_on UNUSEDSIGNAL */

  logic lane_in_valid_q1;
  logic [ISSUE_IDX_W-1:0] lane_in_issue_q1;
  syn_t [LANES-1:0] lane_in_syn_q1;

  logic [PIPE_LAST:2] pipe_valid_q;
  logic [ISSUE_IDX_W-1:0] pipe_issue_q[PIPE_LAST:2];
  syn_t [LANES-1:0] cross_group_backward;
  syn_t [LANES-1:0] cross_group_forward;

  logic [LANES-1:0] lane_out_valid;
  dec_result_t [LANES-1:0] lane_out_result;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0][ISSUE_IDX_W-1:0] lane_out_tag;
  syn_t [LANES-1:0] lane_out_syn;
  /* verilator lint_on UNUSEDSIGNAL */

  logic rank_accept_valid_q2;
  logic [ISSUE_IDX_W-1:0] accept_issue;
  logic [SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ;
  // Acceptance results for the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic accept_valid;
  logic [REQS-1:0] accept_flip;
  logic [REQS-1:0] accept_stored;
  logic [LANES-1:0] accept_deferred;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DEFERRED_W-1:0] accept_deferred_count;
  own_write_t [LANES-1:0] accept_own;
  syn_port_t [SYN_QUEUES-1:0][SYN_NEW_MAX-1:0] accept_syn_port;

  bank_write_t [1:0][SET_BANKS-1:0] queue_commit;
  bank_write_t [SET_BANKS-1:0] gen_bank_write;
  logic [SET_BANKS-1:0][SET_SEL_W-1:0] gen_bank_mem;
  // Fill levels are for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SET_BANKS-1:0][GEN_COUNT_W-1:0] gen_bank_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic flush_q;

  // Register the core flush for the issue pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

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

  // Issue 16 codewords per cycle in the first 40 cycles of a slot, registered next to the set
  // memories and the lane read mux
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue_index <= '0;
    end else begin
      issue_valid <= sched_upd_issue_valid_early;
      issue_index <= sched_upd_issue_index_early;
    end
  end

  // Set memories, cleared a cycle after a flush or a retire event
  for (genvar mem = 0; mem < SET_MEMS; mem++) begin : g_mem
    acf_set_mem u_set_mem (
        .clk            (clk),
        .rst_n          (rst_n),
        .mem_clear_early(sched_upd_clear_early[mem]),
        .mem_read_issue (issue_index),
        .mem_read_data  (mem_read_data[mem]),
        .mem_write      (mem_write[mem]),
        .mem_nonzero    (mem_nonzero[mem])
    );
  end

  acf_lane_read_mux u_lane_read_mux (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_core_flush_early(sched_core_flush_early),
      .issue_valid           (issue_valid),
      .issue_index           (issue_index),
      .issue_mem             (sched_upd_slot.decoded),
      .mem_read_data         (mem_read_data),
      .lane_in_valid_q1      (lane_in_valid_q1),
      .lane_in_issue_q1      (lane_in_issue_q1),
      .lane_in_syn_q1        (lane_in_syn_q1)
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
    end else if (flush_q) begin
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

  // Look up the crossing terms a cycle ahead of their use
  always_ff @(posedge clk) begin
    if (pipe_valid_q[LANE_OUT-1]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cross_group_backward[lane] <= POS_SYN[CW_POS_W'(ROW_W)
            + CW_POS_W'({pipe_issue_q[LANE_OUT-1], LANE_IDX_W'(lane)})];
        cross_group_forward[lane] <= POS_SYN[{pipe_issue_q[LANE_OUT-1], LANE_IDX_W'(lane)}];
      end
    end
  end

  assign accept_issue = pipe_issue_q[PIPE_LAST];

  // Form, rank and accept the groups
  acf_accept_pipe u_accept_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_core_flush_early(sched_core_flush_early),
      .pipe_group_valid      (pipe_valid_q[LANE_OUT]),
      .lane_out_valid        (lane_out_valid),
      .lane_out_result       (lane_out_result),
      .lane_group_issue      (pipe_issue_q[LANE_OUT]),
      .accept_chunk          (accept_issue[FM_CHUNK_W-1:0]),
      .slot_column_kind      (column_kind_q),
      .slot_decoded          (decoded_q),
      .slot_backward         (backward_q),
      .cross_backward        (cross_group_backward),
      .cross_forward         (cross_group_forward),
      .syn_queue_occ         (syn_queue_occ),
      .window_upd_fm_state   (window_upd_fm_state),
      .window_upd_cs_free    (window_upd_cs_free),
      .rank_accept_valid_q2  (rank_accept_valid_q2),
      .accept_valid          (accept_valid),
      .accept_flip           (accept_flip),
      .accept_deferred       (accept_deferred),
      .accept_deferred_count (accept_deferred_count),
      .accept_own            (accept_own),
      .accept_syn_port       (accept_syn_port),
      .upd_window_fm_port    (upd_window_fm_port),
      .accept_stored         (accept_stored),
      .upd_window_cs_port    (upd_window_cs_port)
  );

  // Backward and forward syndrome queues
  for (genvar queue = 0; queue < SYN_QUEUES; queue++) begin : g_queue
    acf_syn_queue u_syn_queue (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .sched_core_flush_early(sched_core_flush_early),
        .accept_queue_port     (accept_syn_port[queue]),
        .queue_occ             (syn_queue_occ[queue]),
        .queue_commit          (queue_commit[queue/SET_BANKS][queue%SET_BANKS])
    );
  end

  // Generator buffers
  acf_gen_buffer u_gen_buffer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_core_flush_early (sched_core_flush_early),
      .gen_upd_write          (gen_upd_write),
      .sched_upd_forming_early(sched_upd_forming_early),
      .bank_busy              (bank_busy),
      .gen_bank_write         (gen_bank_write),
      .gen_bank_mem           (gen_bank_mem),
      .gen_bank_count         (gen_bank_count)
  );

  // Route own write-backs, commits and generator words to the banks
  acf_set_write u_set_write (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_core_flush_early(sched_core_flush_early),
      .rank_accept_valid_q2  (rank_accept_valid_q2),
      .accept_issue          (accept_issue),
      .accept_own            (accept_own),
      .slot_decoded          (decoded_q),
      .slot_forward          (forward_q),
      .slot_backward         (backward_q),
      .queue_commit          (queue_commit),
      .gen_bank_write        (gen_bank_write),
      .gen_bank_mem          (gen_bank_mem),
      .own_hit               (own_hit),
      .forward_hit           (forward_hit),
      .backward_hit          (backward_hit),
      .bank_busy             (bank_busy),
      .mem_write             (mem_write)
  );

  // Retire scanner
  acf_retire_scan u_retire_scan (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_core_flush_early(sched_core_flush_early),
      .sched_upd_retire      (sched_upd_retire),
      .mem_nonzero           (mem_nonzero),
      .window_upd_cs_rows    (window_upd_cs_rows),
      .window_upd_cs_set     (window_upd_cs_set),
      .upd_window_scan       (upd_window_scan)
  );

  // Register the deferred lane count for the controller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_ctl_deferred <= '0;
    end else begin
      core_ctl_deferred <= accept_deferred_count;
    end
  end

endmodule
