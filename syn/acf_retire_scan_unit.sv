// Retire scanner with its driving registers for unit synthesis

module acf_retire_scan_unit
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        sched_core_flush_early,
    input  set_event_t                                  retire_event,
    input  logic         [SET_MEMS-1:0][CW_PER_SET-1:0] nonzero,
    input  logic         [CW_PER_SET-1:0]               cs_rows,
    input  set_event_t                                  cs_set,
    output scan_result_t                                upd_window_scan
);

  set_event_t sched_upd_retire;
  logic [SET_MEMS-1:0][CW_PER_SET-1:0] mem_nonzero;
  logic [CW_PER_SET-1:0] window_upd_cs_rows;
  set_event_t window_upd_cs_set;

  // Register the inputs that the scheduler and the set memories drive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_upd_retire   <= '0;
      mem_nonzero        <= '0;
      window_upd_cs_rows <= '0;
      window_upd_cs_set  <= '0;
    end else begin
      sched_upd_retire   <= retire_event;
      mem_nonzero        <= nonzero;
      window_upd_cs_rows <= cs_rows;
      window_upd_cs_set  <= cs_set;
    end
  end

  acf_retire_scan u_retire_scan (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_core_flush_early(sched_core_flush_early),
      .sched_upd_retire(sched_upd_retire),
      .mem_nonzero     (mem_nonzero),
      .window_upd_cs_rows(window_upd_cs_rows),
      .window_upd_cs_set(window_upd_cs_set),
      .upd_window_scan (upd_window_scan)
  );

endmodule
