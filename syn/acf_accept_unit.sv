// Acceptance and syndrome queues for unit synthesis

module acf_accept_unit
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               sched_core_flush_early,
    input  logic                                               pipe_group_valid,
    input  logic            [      LANES-1:0]                  lane_out_valid,
    input  dec_result_t     [      LANES-1:0]                  lane_out_result,
    input  logic            [ISSUE_IDX_W-1:0]                  lane_group_issue,
    input  logic            [ FM_CHUNK_W-1:0]                  accept_chunk,
    input  flip_kind_e                                         slot_column_kind,
    input  logic            [  SET_SEL_W-1:0]                  slot_decoded,
    input  logic            [  SET_SEL_W-1:0]                  slot_backward,
    input  syn_t            [      LANES-1:0]                  cross_backward,
    input  syn_t            [      LANES-1:0]                  cross_forward,
    input  fm_queue_state_t [   FM_BANKS-1:0]                  window_upd_fm_state,
    input  logic            [ CS_COUNT_W-1:0]                  window_upd_cs_free,
    output cs_port_t        [   CS_DEPTH-1:0]                  upd_window_cs_port,
    output logic            [       REQS-1:0]                  accept_stored,
    output fm_port_t        [   FM_BANKS-1:0][FM_NEW_MAX-1:0]  upd_window_fm_port,
    output bank_write_t     [ SYN_QUEUES-1:0]                  queue_commit,
    output own_write_t      [      LANES-1:0]                  accept_own,
    output logic            [$clog2(LANES+1)-1:0]              accept_deferred_count
);

  logic [SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ;
  /* verilator lint_off UNUSEDSIGNAL */
  logic rank_accept_valid_q2;
  logic accept_valid;
  logic [REQS-1:0] accept_flip;
  logic [LANES-1:0] accept_deferred;
  /* verilator lint_on UNUSEDSIGNAL */
  syn_port_t [SYN_QUEUES-1:0][SYN_NEW_MAX-1:0] accept_syn_port;

  acf_accept_pipe u_accept_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_core_flush_early(sched_core_flush_early),
      .pipe_group_valid      (pipe_group_valid),
      .lane_out_valid        (lane_out_valid),
      .lane_out_result       (lane_out_result),
      .lane_group_issue      (lane_group_issue),
      .accept_chunk          (accept_chunk),
      .slot_column_kind      (slot_column_kind),
      .slot_decoded          (slot_decoded),
      .slot_backward         (slot_backward),
      .cross_backward        (cross_backward),
      .cross_forward         (cross_forward),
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

  for (genvar queue = 0; queue < SYN_QUEUES; queue++) begin : g_queue
    acf_syn_queue u_syn_queue (
        .clk              (clk),
        .rst_n            (rst_n),
        .sched_core_flush_early(sched_core_flush_early),
        .accept_queue_port(accept_syn_port[queue]),
        .queue_occ        (syn_queue_occ[queue]),
        .queue_commit     (queue_commit[queue])
    );
  end

endmodule
