// Retire scanner

module acf_retire_scan
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          sched_core_flush_early,
    input  set_event_t                                    sched_upd_retire,
    input  logic         [  SET_MEMS-1:0][CW_PER_SET-1:0] mem_nonzero,
    input  logic         [CW_PER_SET-1:0]                 window_upd_cs_rows,
    input  set_event_t                                    window_upd_cs_set,
    output scan_result_t                                  upd_window_scan
);

  logic [CW_PER_SET-1:0] scanned;
  logic [CW_PER_SET-1:0] counted;
  logic [SCAN_COUNT_W-1:0] nonzero_count;
  scan_result_t scan_next;
  logic flush_q;

  // Register the core flush next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

  // Select the retiring set, which the update path clears at the end of the cycle
  always_comb begin
    scanned = '0;
    for (int mem = 0; mem < SET_MEMS; mem++) begin
      if (sched_upd_retire.valid && sched_upd_retire.index == SET_SEL_W'(mem)) begin
        scanned = mem_nonzero[mem];
      end
    end
  end

  // Count a row of the closing block with a stored flip as uncorrectable, since its crossing
  // codeword never took the flip's term
  always_comb begin
    counted = scanned;
    if (window_upd_cs_set.valid && window_upd_cs_set.index == sched_upd_retire.index) begin
      counted = scanned | window_upd_cs_rows;
    end
  end

  // Count the uncorrectable codewords, one bank row at a time
  always_comb begin
    logic [SET_BANK_WORDS-1:0][6:0] row_count;
    logic [SET_BANK_WORDS/2-1:0][SCAN_COUNT_W-1:0] pair_count;
    for (int word = 0; word < SET_BANK_WORDS; word++) begin
      row_count[word] = count_ones_64(counted[word*SET_BANKS+:SET_BANKS]);
    end
    for (int pair = 0; pair < SET_BANK_WORDS / 2; pair++) begin
      pair_count[pair] = SCAN_COUNT_W'(row_count[2*pair]) + SCAN_COUNT_W'(row_count[2*pair+1]);
    end
    nonzero_count = (pair_count[0] + pair_count[1]) + (pair_count[2] + pair_count[3])
        + pair_count[4];
  end

  always_comb begin
    scan_next       = '0;
    scan_next.valid = sched_upd_retire.valid && !flush_q;
    scan_next.entry = sched_upd_retire.index;
    scan_next.flag  = (counted != '0);
    scan_next.count = nonzero_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_window_scan <= '0;
    end else begin
      upd_window_scan <= scan_next;
    end
  end

endmodule
