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
  logic [PAIR_SLOTS-1:0][FM_ROW_W-1:0] row_q1;
  logic [PAIR_SLOTS-1:0][FM_COL_W-1:0] rotate_q1;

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

  // Collect the tags and forwarded masks of each segment
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      row_q1[slot]    <= read_pair[slot].row;
      rotate_q1[slot] <= read_pair[slot].rotate;
      for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
        int bank;
        bank = int'(read_pair[slot].row) * FM_COLS +
            int'(fm_col(FM_COL_W'(segment), read_pair[slot].rotate));
        map_tag_q1[slot][segment]     <= bank_out_tag[bank];
        map_forward_q1[slot][segment] <= bank_out_forward[bank];
      end
    end
  end

  // Collect the RAM words one cycle later
  always_comb begin
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
        int bank;
        bank = int'(row_q1[slot]) * FM_COLS + int'(fm_col(FM_COL_W'(segment), rotate_q1[slot]));
        map_ram_word[slot][segment] = bank_ram_rdata[bank];
      end
    end
  end

endmodule
