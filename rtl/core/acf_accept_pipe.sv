// Acceptance pipeline

module acf_accept_pipe
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    localparam int unsigned DEFERRED_COUNT_W = $clog2(LANES + 1)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      sched_core_flush_early,
    input  logic                                                      pipe_group_valid,
    input  logic            [           LANES-1:0]                    lane_out_valid,
    input  dec_result_t     [           LANES-1:0]                    lane_out_result,
    input  logic            [     ISSUE_IDX_W-1:0]                    lane_group_issue,
    input  logic            [      FM_CHUNK_W-1:0]                    accept_chunk,
    input  flip_kind_e                                                slot_column_kind,
    input  logic            [       SET_SEL_W-1:0]                    slot_decoded,
    input  logic            [       SET_SEL_W-1:0]                    slot_backward,
    input  syn_t            [           LANES-1:0]                    cross_backward,
    input  syn_t            [           LANES-1:0]                    cross_forward,
    input  logic            [      SYN_QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ,
    input  fm_queue_state_t [        FM_BANKS-1:0]                    window_upd_fm_state,
    input  logic            [      CS_COUNT_W-1:0]                    window_upd_cs_free,
    output logic                                                      rank_accept_valid_q2,
    output logic                                                      accept_valid,
    output logic            [            REQS-1:0]                    accept_flip,
    output logic            [           LANES-1:0]                    accept_deferred,
    output logic            [DEFERRED_COUNT_W-1:0]                    accept_deferred_count,
    output own_write_t      [           LANES-1:0]                    accept_own,
    output syn_port_t       [      SYN_QUEUES-1:0][  SYN_NEW_MAX-1:0] accept_syn_port,
    output fm_port_t        [        FM_BANKS-1:0][   FM_NEW_MAX-1:0] upd_window_fm_port,
    output logic            [            REQS-1:0]                    accept_stored,
    output cs_port_t        [        CS_DEPTH-1:0]                    upd_window_cs_port
);

  logic group_rank_valid_q1;
  logic group_rank_parity_q1;
  logic group_rank_closing_q1;
  logic [FM_ADDR_W-1:0] group_rank_forward_addr_q1;
  logic [LANES-1:0][MAX_FLIPS-1:0][MAX_FLIPS-1:0] group_rank_order_q1;
  flip_group_t [REQS-1:0] group_rank_flip_q1;
  flip_rank_t [REQS-1:0] rank_accept_flip_q2;
  syn_group_t [SYN_QUEUES-1:0][SYN_NEW_MAX-1:0] rank_accept_syn_q2;
  syn_t [SYN_QUEUES-1:0][SYN_NEW_MAX-1:0] rank_accept_value_q2;
  fm_group_t [FM_BANKS-1:0][FM_NEW_MAX-1:0] rank_accept_fm_q2;
  cs_cand_t [CS_DEPTH-1:0] rank_accept_cs_q2;
  logic flush_q;

  // Register the core flush for the acceptance cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

  // Form groups from the lane results
  acf_accept_group u_accept_group (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sched_core_flush_early    (sched_core_flush_early),
      .pipe_group_valid          (pipe_group_valid),
      .lane_out_valid            (lane_out_valid),
      .lane_out_result           (lane_out_result),
      .lane_group_issue          (lane_group_issue),
      .slot_column_kind          (slot_column_kind),
      .slot_decoded              (slot_decoded),
      .slot_backward             (slot_backward),
      .cross_backward            (cross_backward),
      .cross_forward             (cross_forward),
      .group_rank_valid_q1       (group_rank_valid_q1),
      .group_rank_parity_q1      (group_rank_parity_q1),
      .group_rank_closing_q1     (group_rank_closing_q1),
      .group_rank_forward_addr_q1(group_rank_forward_addr_q1),
      .group_rank_order_q1       (group_rank_order_q1),
      .group_rank_flip_q1        (group_rank_flip_q1)
  );

  // Rank the groups and route them to queue ports
  acf_accept_rank u_accept_rank (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sched_core_flush_early    (sched_core_flush_early),
      .group_rank_valid_q1       (group_rank_valid_q1),
      .group_rank_parity_q1      (group_rank_parity_q1),
      .group_rank_closing_q1     (group_rank_closing_q1),
      .group_rank_forward_addr_q1(group_rank_forward_addr_q1),
      .group_rank_order_q1       (group_rank_order_q1),
      .group_rank_flip_q1        (group_rank_flip_q1),
      .rank_accept_valid_q2      (rank_accept_valid_q2),
      .rank_accept_flip_q2       (rank_accept_flip_q2),
      .rank_accept_syn_q2        (rank_accept_syn_q2),
      .rank_accept_value_q2      (rank_accept_value_q2),
      .rank_accept_fm_q2         (rank_accept_fm_q2),
      .rank_accept_cs_q2         (rank_accept_cs_q2)
  );

  // Compare ranks with the queue room and select
  acf_accept u_accept (
      .rank_accept_valid_q2 (rank_accept_valid_q2),
      .sched_core_flush     (flush_q),
      .accept_chunk         (accept_chunk),
      .rank_accept_flip_q2  (rank_accept_flip_q2),
      .rank_accept_syn_q2   (rank_accept_syn_q2),
      .rank_accept_value_q2 (rank_accept_value_q2),
      .rank_accept_fm_q2    (rank_accept_fm_q2),
      .syn_queue_occ        (syn_queue_occ),
      .window_upd_fm_state  (window_upd_fm_state),
      .rank_accept_cs_q2    (rank_accept_cs_q2),
      .window_upd_cs_free   (window_upd_cs_free),
      .accept_valid         (accept_valid),
      .accept_flip          (accept_flip),
      .accept_deferred      (accept_deferred),
      .accept_deferred_count(accept_deferred_count),
      .accept_own           (accept_own),
      .accept_syn_port      (accept_syn_port),
      .upd_window_fm_port   (upd_window_fm_port),
      .accept_stored        (accept_stored),
      .upd_window_cs_port   (upd_window_cs_port)
  );

endmodule
