// Flip map

module acf_flip_map
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            map_flush,
    input  fm_port_t        [  FM_BANKS-1:0][ FM_NEW_MAX-1:0]               upd_window_fm_port,
    input  set_event_t                                                      sched_window_clear,
    // The flip map needs only the banks and addresses of the read
    /* verilator lint_off UNUSEDSIGNAL */
    input  out_read_t                                                       map_read,
    /* verilator lint_on UNUSEDSIGNAL */
    output fm_queue_state_t [  FM_BANKS-1:0]                                window_upd_fm_state,
    output logic            [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0]               map_tag_q1,
    output logic            [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_forward_q1,
    output logic            [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_ram_word,
    output logic            [  FM_BANKS-1:0]                                map_inflight,
    output logic            [  FM_BANKS-1:0]                                map_ram_en,
    output logic            [  FM_BANKS-1:0]                                map_ram_we,
    output logic            [  FM_BANKS-1:0][  FM_ADDR_W-1:0]               map_ram_addr
);

  out_pair_t [PAIR_SLOTS-1:0] read_pair;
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

  assign read_pair[0] = map_read.first;
  assign read_pair[1] = map_read.second;

  // Give the output read its banks
  always_comb begin
    for (int row = 0; row < FM_ROWS; row++) begin
      for (int col = 0; col < FM_COLS; col++) begin
        int bank;
        bank = row * FM_COLS + col;
        bank_out_read[bank] = 1'b0;
        bank_out_addr[bank] = read_pair[0].addr;
        if (map_read.valid && read_pair[0].valid && read_pair[0].row == FM_ROW_W'(row)) begin
          bank_out_read[bank] = 1'b1;
        end else if (map_read.valid && read_pair[1].valid
                     && read_pair[1].row == FM_ROW_W'(row)) begin
          bank_out_read[bank] = 1'b1;
          bank_out_addr[bank] = read_pair[1].addr;
        end
      end
    end
  end

  for (genvar row = 0; row < FM_ROWS; row++) begin : g_row
    for (genvar col = 0; col < FM_COLS; col++) begin : g_col
      localparam int unsigned BANK = row * FM_COLS + col;

      acf_fm_bank u_bank (
          .clk             (clk),
          .rst_n           (rst_n),
          .bank_flush      (map_flush),
          .bank_port       (upd_window_fm_port[BANK]),
          .bank_clear      (sched_window_clear.valid),
          .bank_clear_slot (sched_window_clear.index),
          .bank_out_read   (bank_out_read[BANK]),
          .bank_out_addr   (bank_out_addr[BANK]),
          .bank_state      (window_upd_fm_state[BANK]),
          .bank_out_tag    (bank_out_tag[BANK]),
          .bank_out_forward(bank_out_forward[BANK]),
          .bank_ram_rdata  (bank_ram_rdata[BANK]),
          .bank_inflight   (map_inflight[BANK]),
          .bank_ram_en     (map_ram_en[BANK]),
          .bank_ram_we     (map_ram_we[BANK]),
          .bank_ram_addr   (map_ram_addr[BANK])
      );
    end
  end

  // Decode the row and the column of every segment of each slot
  always_comb begin
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      for (int row = 0; row < FM_ROWS; row++) begin
        row_select[slot][row] = read_pair[slot].row == FM_ROW_W'(row);
      end
      for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
        for (int col = 0; col < FM_COLS; col++) begin
          column_select[slot][segment][col] = fm_col(FM_COL_W'(segment), read_pair[slot].rotate) ==
              FM_COL_W'(col);
        end
      end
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

  // Register the segments
  always_ff @(posedge clk) begin
    map_tag_q1     <= segment_tag;
    map_forward_q1 <= segment_forward;
  end

endmodule
