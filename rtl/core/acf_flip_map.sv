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
    // The flip map needs only the valid, rows and rotations of the read
    /* verilator lint_off UNUSEDSIGNAL */
    input out_read_t map_read_early,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [FM_ROWS-1:0] map_row_read,
    input logic [FM_ROWS-1:0][FM_ADDR_W-1:0] map_row_addr,
    output fm_queue_state_t [FM_BANKS-1:0] window_upd_fm_state,
    output logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0] map_tag_q1,
    output logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_forward_q1,
    output logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] map_ram_word,
    output logic [FM_BANKS-1:0] map_inflight,
    output logic [FM_BANKS-1:0] map_ram_en,
    output logic [FM_BANKS-1:0] map_ram_we,
    output logic [FM_BANKS-1:0][FM_ADDR_W-1:0] map_ram_addr
);

  out_pair_t [PAIR_SLOTS-1:0] read_pair;

  logic [FM_BANKS-1:0] bank_out_read;
  logic [FM_BANKS-1:0][FM_ADDR_W-1:0] bank_out_addr;
  logic [FM_BANKS-1:0] bank_out_tag;
  logic [FM_BANKS-1:0][FM_SEG_W-1:0] bank_out_forward;
  logic [FM_BANKS-1:0][FM_SEG_W-1:0] bank_ram_rdata;

  assign read_pair[0] = map_read_early.first;
  assign read_pair[1] = map_read_early.second;

  // Fan each registered row read out to the banks of its row
  always_comb begin
    for (int bank = 0; bank < FM_BANKS; bank++) begin
      bank_out_read[bank] = map_row_read[bank/FM_COLS];
      bank_out_addr[bank] = map_row_addr[bank/FM_COLS];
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

  // Select the segments of the read from the banks
  acf_fm_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_valid      (map_read_early.valid),
      .read_row        ({read_pair[1].row, read_pair[0].row}),
      .read_rotate     ({read_pair[1].rotate, read_pair[0].rotate}),
      .bank_out_tag    (bank_out_tag),
      .bank_out_forward(bank_out_forward),
      .bank_ram_rdata  (bank_ram_rdata),
      .map_tag_q1      (map_tag_q1),
      .map_forward_q1  (map_forward_q1),
      .map_ram_word    (map_ram_word)
  );

endmodule
