// Syndrome queue proof harness

module acf_syn_queue_formal
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  sched_core_flush_early,
    input  syn_port_t [  SYN_NEW_MAX-1:0]         accept_queue_port,
    output logic      [SYN_Q_COUNT_W-1:0]         queue_occ
);

  bank_write_t queue_commit;

  acf_syn_queue dut (
      .clk(clk),
      .rst_n(rst_n),
      .sched_core_flush_early(sched_core_flush_early),
      .accept_queue_port(accept_queue_port),
      .queue_occ(queue_occ),
      .queue_commit(queue_commit)
  );

  acf_syn_queue_chk checker_inst (
      .clk(clk),
      .rst_n(rst_n),
      .sched_core_flush(dut.flush_q),
      .accept_queue_port(accept_queue_port),
      .queue_occ(queue_occ),
      .queue_commit(queue_commit)
  );

endmodule
