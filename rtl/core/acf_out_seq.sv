// Output sequencer

module acf_out_seq
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          seq_flush_early,
    input  close_event_t                                  sched_window_close,
    input  logic         [BLOCK_SLOTS-1:0]                table_due,
    input  logic         [BLOCK_SLOTS-1:0][   GAIN_W-1:0] table_waited,
    output logic                                          seq_start,
    output logic         [  SET_SEL_W-1:0]                seq_start_slot,
    output out_read_t                                     seq_read_early,
    output logic         [    FM_ROWS-1:0]                seq_row_read,
    output logic         [    FM_ROWS-1:0][FM_ADDR_W-1:0] seq_row_addr
);

  localparam logic [GAIN_W-1:0] GAIN_LIMIT = GAIN_W'(CATCHUP_PAIRS);
  localparam logic [DL_PTR_W-1:0] FIRST_BASE = DL_PTR_W'(BLOCK_PTR_STEP);

  typedef logic [WORD_IDX_W-1:0] pair_t;

  logic active_q;
  logic [SET_SEL_W-1:0] slot_q;
  logic [DL_PTR_W-1:0] base_q;
  pair_t pair_q;
  logic [FM_COL_W-1:0] rotate_q;
  logic [GAIN_W-1:0] pairs_left_q;
  logic [PAIR_IDX_W-1:0] pair_index_q;
  pair_t pair_first_q;
  logic adjusting_q;
  logic [SET_SEL_W-1:0] next_slot_q;
  logic [DL_PTR_W-1:0] next_base_q;

  logic closing_next;
  logic [GAIN_W-1:0] gain;
  logic double;
  logic frame_done;
  logic [SET_SEL_W-1:0] read_slot;
  logic [DL_PTR_W-1:0] read_base;
  pair_t read_pair;
  logic [FM_COL_W-1:0] read_rotate;
  logic read_adjusting;
  pair_t even_pair;
  logic [DL_PTR_W-1:0] even_index;
  out_read_t read_next;
  logic flush_q;
  logic [FM_ROWS-1:0] row_read;
  logic [FM_ROWS-1:0][FM_ADDR_W-1:0] row_addr;
  logic [FM_ROWS-1:0] row_read_q;
  logic [FM_ROWS-1:0][FM_ADDR_W-1:0] row_addr_q;

  // Register the core flush next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= seq_flush_early;
    end
  end

  // Find whether the next block closes in this cycle
  always_comb begin
    closing_next = 1'b0;
    for (int offset = 0; offset < MAX_RETIRE; offset++) begin
      if (sched_window_close.valid && RETIRE_CNT_W'(offset) < sched_window_close.count && slot_step(
              sched_window_close.first, SET_SEL_W'(offset)
          ) == next_slot_q) begin
        closing_next = 1'b1;
      end
    end
  end

  // Start the next block once it is due, gaining up to 18 cycles
  always_comb begin
    seq_start = !active_q && (table_due[next_slot_q] || closing_next);
    seq_start_slot = next_slot_q;
    gain = '0;
    if (table_due[next_slot_q]) begin
      gain = (table_waited[next_slot_q] == GAIN_LIMIT) ? GAIN_LIMIT
          : table_waited[next_slot_q] + 1'b1;
    end
  end

  // Choose the row pairs read in the next cycle
  always_comb begin
    if (active_q) begin
      read_slot = slot_q;
      read_base = base_q;
      read_pair = pair_q;
      read_rotate = rotate_q;
      read_adjusting = adjusting_q;
      double = (pairs_left_q != '0) && (pair_q == pair_first_q);
    end else begin
      read_slot = next_slot_q;
      read_base = next_base_q;
      read_pair = '0;
      read_rotate = '0;
      read_adjusting = (gain != '0);
      double = (gain != '0);
    end
    frame_done = (read_pair == pair_t'(LAST_PAIR));

    even_pair = (read_pair[0] && double) ? read_pair + 1'b1 : read_pair;
    even_index = read_base + DL_PTR_W'(even_pair);

    read_next = '0;
    read_next.valid = active_q || seq_start;
    read_next.block_slot = read_slot;
    read_next.adjusting = read_adjusting;
    read_next.dl_read = read_next.valid && !even_pair[0];
    read_next.dl_entry = DL_ENTRY_IDX_W'(even_index >> 1);
    read_next.first.valid = 1'b1;
    read_next.first.pair = read_pair;
    read_next.first.row = read_pair[FM_ROW_W-1:0];
    read_next.first.rotate = read_rotate;
    read_next.first.addr = fm_addr(read_slot, read_pair[WORD_IDX_W-1:FM_ROW_W]);
    read_next.second.valid = double;
    read_next.second.pair = read_pair + 1'b1;
    read_next.second.row = read_next.second.pair[FM_ROW_W-1:0];
    read_next.second.rotate = rotate_step(read_rotate, 1'b0);
    read_next.second.addr = fm_addr(read_slot, read_next.second.pair[WORD_IDX_W-1:FM_ROW_W]);
  end

  // Frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      slot_q       <= '0;
      base_q       <= '0;
      pair_q       <= '0;
      rotate_q     <= '0;
      pairs_left_q <= '0;
      pair_index_q <= '0;
      pair_first_q <= '0;
      adjusting_q  <= 1'b0;
      next_slot_q  <= SET_SEL_W'(1);
      next_base_q  <= FIRST_BASE;
    end else if (flush_q) begin
      active_q     <= 1'b0;
      slot_q       <= '0;
      base_q       <= '0;
      pair_q       <= '0;
      rotate_q     <= '0;
      pairs_left_q <= '0;
      pair_index_q <= '0;
      pair_first_q <= '0;
      adjusting_q  <= 1'b0;
      next_slot_q  <= SET_SEL_W'(1);
      next_base_q  <= FIRST_BASE;
    end else if (read_next.valid) begin
      active_q <= !frame_done;
      pair_q   <= read_pair + (double ? pair_t'(2) : pair_t'(1));
      rotate_q <= rotate_step(read_rotate, double);
      if (seq_start) begin
        slot_q       <= next_slot_q;
        base_q       <= next_base_q;
        adjusting_q  <= read_adjusting;
        next_slot_q  <= slot_step(next_slot_q, SET_SEL_W'(1));
        next_base_q  <= next_base_q + FIRST_BASE;
        pairs_left_q <= gain - GAIN_W'(double);
        pair_index_q <= PAIR_IDX_W'(double);
        pair_first_q <= PAIR_FIRST[double];
      end else if (double) begin
        pairs_left_q <= pairs_left_q - 1'b1;
        pair_index_q <= pair_index_q + 1'b1;
        pair_first_q <= PAIR_FIRST[pair_index_q+1'b1];
      end
    end
  end

  // Give the read of the next cycle to the units, which each register it next to their loads
  assign seq_read_early = flush_q ? '0 : read_next;

  // Give the output read of the next cycle its flip-map rows
  always_comb begin
    for (int row = 0; row < FM_ROWS; row++) begin
      row_read[row] = 1'b0;
      row_addr[row] = seq_read_early.first.addr;
      if (seq_read_early.valid && seq_read_early.first.valid
          && seq_read_early.first.row == FM_ROW_W'(row)) begin
        row_read[row] = 1'b1;
      end else if (seq_read_early.valid && seq_read_early.second.valid
                   && seq_read_early.second.row == FM_ROW_W'(row)) begin
        row_read[row] = 1'b1;
        row_addr[row] = seq_read_early.second.addr;
      end
    end
  end

  // Register the read of each row in every cycle, since the banks look up their tags at the
  // address even without a read. A row register reaches the five banks of its row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_read_q <= '0;
      row_addr_q <= '0;
    end else begin
      row_read_q <= row_read;
      row_addr_q <= row_addr;
    end
  end

  assign seq_row_read = row_read_q;
  assign seq_row_addr = row_addr_q;

endmodule
