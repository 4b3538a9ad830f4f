// Syndrome queue slot drain proof harness

module acf_syn_queue_drain_formal
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          sched_core_flush_early,
    input syn_port_t [SYN_NEW_MAX-1:0]   accept_queue_port
);

  localparam int unsigned FIRST_ACCEPT = ACCEPT_DELAY;
  localparam int unsigned LAST_ACCEPT = ACCEPT_DELAY + ISSUE_CYCLES - 1;
  localparam int unsigned DRAINED_PHASE = SLOT_CYCLES - 1;

  logic [DEC_SLOT_PHASE_W-1:0] phase_q;
  logic                        offered;
  logic [   SYN_Q_COUNT_W-1:0] queue_occ;

  // Count the slot phase from any start, one slot after another
  always_ff @(posedge clk) begin
    if (phase_q == DEC_SLOT_PHASE_W'(SLOT_CYCLES - 1)) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Offer groups only in the acceptance cycles of the slot
  always_comb begin
    offered = 1'b0;
    for (int port = 0; port < SYN_NEW_MAX; port++) begin
      if (accept_queue_port[port].valid) offered = 1'b1;
    end
  end

  always_comb assume (phase_q < DEC_SLOT_PHASE_W'(SLOT_CYCLES));
  always_comb if (offered) assume (phase_q >= DEC_SLOT_PHASE_W'(FIRST_ACCEPT)
                                   && phase_q <= DEC_SLOT_PHASE_W'(LAST_ACCEPT));

  acf_syn_queue_formal harness (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_core_flush_early(sched_core_flush_early),
      .accept_queue_port     (accept_queue_port),
      .queue_occ             (queue_occ)
  );

  // Empty by the last gap cycle of every slot
  always_comb if (rst_n && phase_q == DEC_SLOT_PHASE_W'(DRAINED_PHASE)) assert (queue_occ == '0);

endmodule
