// Set memory write side for unit synthesis

module acf_set_write_unit
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            rx_srst,
    input  logic                                            running,
    input  gen_write_t                                      gen_upd_write,
    input  logic        [     SET_SEL_W-1:0]                sched_upd_forming,
    input  logic        [     SET_SEL_W-1:0]                slot_decoded,
    input  logic        [     SET_SEL_W-1:0]                slot_forward,
    input  logic        [     SET_SEL_W-1:0]                slot_backward,
    input  bank_write_t [               1:0][SET_BANKS-1:0] queue_head,
    input  logic                                            mem_clear,
    input  logic                                            rank_accept_valid_q2,
    input  logic        [   ISSUE_IDX_W-1:0]                accept_issue,
    input  own_write_t  [         LANES-1:0]                accept_own,
    output bank_write_t [      SET_MEMS-1:1][SET_BANKS-1:0] other_write,
    output syn_t        [         LANES-1:0]                mem_read_data,
    output logic        [SET_BANK_WORDS-1:0][SET_BANKS-1:0] mem_nonzero
);

  logic rx_srst_q;
  logic running_q;
  gen_write_t gen_upd_write_q;
  logic [SET_SEL_W-1:0] forming_q;
  logic [SET_SEL_W-1:0] decoded_q;
  logic [SET_SEL_W-1:0] forward_q;
  logic [SET_SEL_W-1:0] backward_q;
  bank_write_t [1:0][SET_BANKS-1:0] queue_head_q;
  logic mem_clear_q;
  logic [ISSUE_IDX_W-1:0] read_issue_q;

  logic sched_core_flush;
  bank_write_t [1:0][SET_BANKS-1:0] queue_commit;
  bank_write_t [SET_BANKS-1:0] gen_bank_write;
  logic [SET_BANKS-1:0][SET_SEL_W-1:0] gen_bank_mem;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SET_BANKS-1:0][GEN_COUNT_W-1:0] gen_bank_count;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] own_hit;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] forward_hit;
  logic [SET_MEMS-1:0][SET_BANKS-1:0] backward_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SET_MEMS-1:0][SET_BANKS-1:0] bank_busy;
  bank_write_t [SET_MEMS-1:0][SET_BANKS-1:0] mem_write;

  // Register the inputs that flops drive in the design
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_srst_q       <= 1'b0;
      running_q       <= 1'b0;
      gen_upd_write_q <= '0;
      forming_q       <= '0;
      decoded_q       <= '0;
      forward_q       <= '0;
      backward_q      <= '0;
      queue_head_q    <= '0;
      mem_clear_q     <= 1'b0;
      read_issue_q    <= '0;
    end else begin
      rx_srst_q       <= rx_srst;
      running_q       <= running;
      gen_upd_write_q <= gen_upd_write;
      forming_q       <= sched_upd_forming;
      decoded_q       <= slot_decoded;
      forward_q       <= slot_forward;
      backward_q      <= slot_backward;
      queue_head_q    <= queue_head;
      mem_clear_q     <= mem_clear;
      read_issue_q    <= accept_issue;
    end
  end

  // Flush and queue heads as the scheduler and the queues form them
  assign sched_core_flush = rx_srst_q | (running_q & ~gen_upd_write_q.valid);

  always_comb begin
    for (int direction = 0; direction < 2; direction++) begin
      for (int bank = 0; bank < SET_BANKS; bank++) begin
        queue_commit[direction][bank] = '0;
        if (queue_head_q[direction][bank].valid && !sched_core_flush) begin
          queue_commit[direction][bank] = queue_head_q[direction][bank];
        end
      end
    end
  end

  acf_gen_buffer u_gen_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_core_flush_early(sched_core_flush),
      .gen_upd_write    (gen_upd_write_q),
      .sched_upd_forming_early(sched_upd_forming),
      .bank_busy        (bank_busy),
      .gen_bank_write   (gen_bank_write),
      .gen_bank_mem     (gen_bank_mem),
      .gen_bank_count   (gen_bank_count)
  );

  acf_set_write u_set_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_core_flush_early(sched_core_flush),
      .rank_accept_valid_q2(rank_accept_valid_q2),
      .accept_issue    (accept_issue),
      .accept_own      (accept_own),
      .slot_decoded    (decoded_q),
      .slot_forward    (forward_q),
      .slot_backward   (backward_q),
      .queue_commit    (queue_commit),
      .gen_bank_write  (gen_bank_write),
      .gen_bank_mem    (gen_bank_mem),
      .own_hit         (own_hit),
      .forward_hit     (forward_hit),
      .backward_hit    (backward_hit),
      .bank_busy       (bank_busy),
      .mem_write       (mem_write)
  );

  // Keep one set memory, the others' writes leave at the ports
  acf_set_mem u_set_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .mem_clear_early(mem_clear_q | sched_core_flush),
      .mem_read_issue(read_issue_q),
      .mem_read_data (mem_read_data),
      .mem_write     (mem_write[0]),
      .mem_nonzero   (mem_nonzero)
  );

  assign other_write = mem_write[SET_MEMS-1:1];

endmodule
