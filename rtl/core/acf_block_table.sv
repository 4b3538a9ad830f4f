// Output block table

module acf_block_table
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       table_flush_early,
    input  close_event_t                               sched_window_close,
    input  scan_result_t                               upd_window_scan,
    input  logic                                       table_start,
    input  logic         [  SET_SEL_W-1:0]             table_start_slot,
    input  logic         [  SET_SEL_W-1:0]             table_read_slot,
    output logic         [BLOCK_SLOTS-1:0]             table_due,
    output logic         [BLOCK_SLOTS-1:0][GAIN_W-1:0] table_waited,
    output block_info_t                                table_read_info
);

  localparam logic [GAIN_W-1:0] WAIT_LIMIT = GAIN_W'(CATCHUP_PAIRS);

  block_info_t [BLOCK_SLOTS-1:0] info_q;
  logic [BLOCK_SLOTS-1:0] closing;
  logic flush_q;

  // Register the core flush next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= table_flush_early;
    end
  end

  // Mark the blocks that close in this cycle
  always_comb begin
    closing = '0;
    for (int offset = 0; offset < MAX_RETIRE; offset++) begin
      if (sched_window_close.valid && RETIRE_CNT_W'(offset) < sched_window_close.count) begin
        closing[slot_step(sched_window_close.first, SET_SEL_W'(offset))] = 1'b1;
      end
    end
  end

  // Count the cycles each block has been due, up to the catch-up limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_due    <= '0;
      table_waited <= '0;
    end else if (flush_q) begin
      table_due    <= '0;
      table_waited <= '0;
    end else begin
      for (int slot = 0; slot < BLOCK_SLOTS; slot++) begin
        if (table_start && table_start_slot == SET_SEL_W'(slot)) begin
          table_due[slot] <= 1'b0;
        end else if (closing[slot]) begin
          table_due[slot]    <= 1'b1;
          table_waited[slot] <= '0;
        end else if (table_due[slot] && table_waited[slot] != WAIT_LIMIT) begin
          table_waited[slot] <= table_waited[slot] + 1'b1;
        end
      end
    end
  end

  // Store scan results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= '0;
    end else if (flush_q) begin
      info_q <= '0;
    end else if (upd_window_scan.valid) begin
      info_q[upd_window_scan.entry].flag  <= upd_window_scan.flag;
      info_q[upd_window_scan.entry].count <= upd_window_scan.count;
    end
  end

  // Read with the scan of this cycle forwarded
  always_comb begin
    table_read_info = info_q[table_read_slot];
    if (upd_window_scan.valid && upd_window_scan.entry == table_read_slot) begin
      table_read_info.flag  = upd_window_scan.flag;
      table_read_info.count = upd_window_scan.count;
    end
  end

endmodule
