// Flip-map read side

module acf_fm_read
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
#(
    parameter int unsigned SEG_W = FM_SEG_W
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              read_valid,
    input  logic [PAIR_SLOTS-1:0][   FM_ROW_W-1:0]            read_row,
    input  logic [PAIR_SLOTS-1:0][   FM_COL_W-1:0]            read_rotate,
    input  logic [  FM_BANKS-1:0]                             bank_out_tag,
    input  logic [  FM_BANKS-1:0][      SEG_W-1:0]            bank_out_forward,
    input  logic [  FM_BANKS-1:0][      SEG_W-1:0]            bank_ram_rdata,
    output logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0]            map_tag_q1,
    output logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][SEG_W-1:0] map_forward_q1,
    output logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][SEG_W-1:0] map_ram_word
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

  logic read_valid_q;
  logic [PAIR_SLOTS-1:0][FM_ROWS-1:0] row_select_next;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_COLS-1:0] column_select_next;
  logic [PAIR_SLOTS-1:0][FM_ROWS-1:0] row_select_q;
  logic [PAIR_SLOTS-1:0][FM_ROWS-1:0] row_select_q1;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_COLS-1:0] column_select_q;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_COLS-1:0] column_select_q1;
  logic [PAIR_SLOTS-1:0][FM_COLS-1:0] column_tag;
  logic [PAIR_SLOTS-1:0][FM_COLS-1:0][SEG_W-1:0] column_forward;
  logic [PAIR_SLOTS-1:0][FM_COLS-1:0][SEG_W-1:0] column_ram_word;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0] segment_tag;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][SEG_W-1:0] segment_forward;

  // Mark the cycle after a read, whose forward words are kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid;
    end
  end

  // Decode the row and the column of every segment of each slot of the next read
  always_comb begin
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      row_select_next[slot] = row_select_of(read_row[slot]);
      column_select_next[slot] = column_select_of(read_rotate[slot]);
    end
  end

  // Register the selects in every cycle, starting out as those of an idle read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_select_q    <= {PAIR_SLOTS{ROW_SELECT_IDLE}};
      column_select_q <= {PAIR_SLOTS{COLUMN_SELECT_IDLE}};
    end else begin
      row_select_q    <= row_select_next;
      column_select_q <= column_select_next;
    end
  end

  // Keep the selects for the RAM words of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_select_q1    <= '0;
      column_select_q1 <= '0;
    end else begin
      row_select_q1    <= row_select_q;
      column_select_q1 <= column_select_q;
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
              | (row_select_q[slot][row] & bank_out_tag[row*FM_COLS+col]);
          column_forward[slot][col] = column_forward[slot][col]
              | ({SEG_W{row_select_q[slot][row]}} & bank_out_forward[row*FM_COLS+col]);
          column_ram_word[slot][col] = column_ram_word[slot][col]
              | ({SEG_W{row_select_q1[slot][row]}} & bank_ram_rdata[row*FM_COLS+col]);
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
              | (column_select_q[slot][segment][col] & column_tag[slot][col]);
          segment_forward[slot][segment] = segment_forward[slot][segment]
              | ({SEG_W{column_select_q[slot][segment][col]}} & column_forward[slot][col]);
          map_ram_word[slot][segment] = map_ram_word[slot][segment]
              | ({SEG_W{column_select_q1[slot][segment][col]}} & column_ram_word[slot][col]);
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
