// Flip map

module acf_flip_map
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic map_flush_early,
    input fm_port_t [FM_BANKS-1:0][FM_NEW_MAX-1:0] upd_window_fm_port,
    input set_event_t sched_window_clear_early,
    // The flip map needs only the banks and addresses of the read
    /* verilator lint_off UNUSEDSIGNAL */
    input out_read_t map_read_early,
    /* verilator lint_on UNUSEDSIGNAL */
    output fm_queue_state_t [FM_BANKS-1:0] window_upd_fm_state,
    output logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0] map_tag_q1,
    output logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_forward_q1,
    output logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_ram_word,
    output logic [FM_BANKS-1:0] map_inflight,
    output logic [FM_BANKS-1:0] map_ram_en,
    output logic [FM_BANKS-1:0] map_ram_we,
    output logic [FM_BANKS-1:0][FM_ADDR_W-1:0] map_ram_addr
);

  // Row and column selects of one slot of a read
  function automatic logic [FM_ROWS-1:0] row_select_of(input logic [FM_ROW_W-1:0] pair_row);
    logic [FM_ROWS-1:0] select;
    for (int row = 0; row < FM_ROWS; row++) select[row] = pair_row == FM_ROW_W'(row);
    return select;
  endfunction

  function automatic logic [FM_SEGMENTS-1:0][FM_COLS-1:0] column_select_of(
      input logic [FM_COL_W-1:0] rotate);
    logic [FM_SEGMENTS-1:0][FM_COLS-1:0] select;
    for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
      for (int col = 0; col < FM_COLS; col++) begin
        select[segment][col] = fm_col(FM_COL_W'(segment), rotate) == FM_COL_W'(col);
      end
    end
    return select;
  endfunction

  localparam logic [FM_ROWS-1:0] ROW_SELECT_IDLE = row_select_of('0);
  localparam logic [FM_SEGMENTS-1:0][FM_COLS-1:0] COLUMN_SELECT_IDLE = column_select_of('0);

  out_pair_t [PAIR_SLOTS-1:0] read_pair;
  logic [FM_ROWS-1:0] row_read;
  logic [FM_ROWS-1:0][FM_ADDR_W-1:0] row_addr;
  logic read_valid_q;
  logic [FM_ROWS-1:0] row_read_q;
  logic [FM_ROWS-1:0][FM_ADDR_W-1:0] row_addr_q;
  logic [PAIR_SLOTS-1:0][FM_ROWS-1:0] row_select_next;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_COLS-1:0] column_select_next;
  logic [PAIR_SLOTS-1:0][FM_ROWS-1:0] row_select;
  logic [PAIR_SLOTS-1:0][FM_ROWS-1:0] row_select_q1;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_COLS-1:0] column_select;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_COLS-1:0] column_select_q1;
  logic [PAIR_SLOTS-1:0][FM_COLS-1:0] column_tag;
  logic [PAIR_SLOTS-1:0][FM_COLS-1:0][FM_SEG_W-1:0] column_forward;
  logic [PAIR_SLOTS-1:0][FM_COLS-1:0][FM_SEG_W-1:0] column_ram_word;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0] segment_tag;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] segment_forward;

  logic [FM_BANKS-1:0] bank_out_read;
  logic [FM_BANKS-1:0][FM_ADDR_W-1:0] bank_out_addr;
  logic [FM_BANKS-1:0] bank_out_tag;
  logic [FM_BANKS-1:0][FM_SEG_W-1:0] bank_out_forward;
  logic [FM_BANKS-1:0][FM_SEG_W-1:0] bank_ram_rdata;

  assign read_pair[0] = map_read_early.first;
  assign read_pair[1] = map_read_early.second;

  // Give the output read of the next cycle its rows
  always_comb begin
    for (int row = 0; row < FM_ROWS; row++) begin
      row_read[row] = 1'b0;
      row_addr[row] = read_pair[0].addr;
      if (map_read_early.valid && read_pair[0].valid && read_pair[0].row == FM_ROW_W'(row)) begin
        row_read[row] = 1'b1;
      end else if (map_read_early.valid && read_pair[1].valid
                   && read_pair[1].row == FM_ROW_W'(row)) begin
        row_read[row] = 1'b1;
        row_addr[row] = read_pair[1].addr;
      end
    end
  end

  // Register the read of each row in every cycle, since the banks look up their tags at the
  // address even without a read. A row register reaches the five banks of its row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      row_read_q   <= '0;
      row_addr_q   <= '0;
    end else begin
      read_valid_q <= map_read_early.valid;
      row_read_q   <= row_read;
      row_addr_q   <= row_addr;
    end
  end

  always_comb begin
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      bank_out_read[bank] = row_read_q[bank/FM_COLS];
      bank_out_addr[bank] = row_addr_q[bank/FM_COLS];
    end
  end

  for (genvar row = 0; row < FM_ROWS; row++) begin : g_row
    for (genvar col = 0; col < FM_COLS; col++) begin : g_col
      localparam int unsigned BANK = row * FM_COLS + col;

      acf_fm_bank u_bank (
          .clk                  (clk),
          .rst_n                (rst_n),
          .bank_flush_early     (map_flush_early),
          .bank_port            (upd_window_fm_port[BANK]),
          .bank_clear_early     (sched_window_clear_early.valid),
          .bank_clear_slot_early(sched_window_clear_early.index),
          .bank_out_read        (bank_out_read[BANK]),
          .bank_out_addr        (bank_out_addr[BANK]),
          .bank_state           (window_upd_fm_state[BANK]),
          .bank_out_tag         (bank_out_tag[BANK]),
          .bank_out_forward     (bank_out_forward[BANK]),
          .bank_ram_rdata       (bank_ram_rdata[BANK]),
          .bank_inflight        (map_inflight[BANK]),
          .bank_ram_en          (map_ram_en[BANK]),
          .bank_ram_we          (map_ram_we[BANK]),
          .bank_ram_addr        (map_ram_addr[BANK])
      );
    end
  end

  // Decode the row and the column of every segment of each slot of the next read
  always_comb begin
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      row_select_next[slot] = row_select_of(read_pair[slot].row);
      column_select_next[slot] = column_select_of(read_pair[slot].rotate);
    end
  end

  // Register the selects in every cycle, starting out as those of an idle read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_select    <= {PAIR_SLOTS{ROW_SELECT_IDLE}};
      column_select <= {PAIR_SLOTS{COLUMN_SELECT_IDLE}};
    end else begin
      row_select    <= row_select_next;
      column_select <= column_select_next;
    end
  end

  // Keep the selects for the RAM words of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_select_q1    <= '0;
      column_select_q1 <= '0;
    end else begin
      row_select_q1    <= row_select;
      column_select_q1 <= column_select;
    end
  end

  // Take each column from the rows read
  always_comb begin
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      for (int col = 0; col < FM_COLS; col++) begin
        column_tag[slot][col]      = 1'b0;
        column_forward[slot][col]  = '0;
        column_ram_word[slot][col] = '0;
        for (int row = 0; row < FM_ROWS; row++) begin
          column_tag[slot][col] = column_tag[slot][col]
              | (row_select[slot][row] & bank_out_tag[row*FM_COLS+col]);
          column_forward[slot][col] = column_forward[slot][col]
              | ({FM_SEG_W{row_select[slot][row]}} & bank_out_forward[row*FM_COLS+col]);
          column_ram_word[slot][col] = column_ram_word[slot][col]
              | ({FM_SEG_W{row_select_q1[slot][row]}} & bank_ram_rdata[row*FM_COLS+col]);
        end
      end
    end
  end

  // Rotate the columns into segments
  always_comb begin
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
        segment_tag[slot][segment]     = 1'b0;
        segment_forward[slot][segment] = '0;
        map_ram_word[slot][segment]    = '0;
        for (int col = 0; col < FM_COLS; col++) begin
          segment_tag[slot][segment] = segment_tag[slot][segment]
              | (column_select[slot][segment][col] & column_tag[slot][col]);
          segment_forward[slot][segment] = segment_forward[slot][segment]
              | ({FM_SEG_W{column_select[slot][segment][col]}} & column_forward[slot][col]);
          map_ram_word[slot][segment] = map_ram_word[slot][segment]
              | ({FM_SEG_W{column_select_q1[slot][segment][col]}} & column_ram_word[slot][col]);
        end
      end
    end
  end

  // Register the segments, the forward words only for a read
  always_ff @(posedge clk) begin
    map_tag_q1 <= segment_tag;
    if (read_valid_q) begin
      map_forward_q1 <= segment_forward;
    end
  end

endmodule
