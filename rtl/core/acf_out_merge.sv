// Output merge and correction counts

module acf_out_merge
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
#(
    parameter int unsigned SEGMENTS = FM_SEGMENTS
) (
    input logic clk,
    input logic rst_n,
    input logic merge_flush,
    // Bank addresses of the read belong to the flip map and the delay line
    /* verilator lint_off UNUSEDSIGNAL */
    input out_read_t merge_read,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ctl_window_fec_bypass,
    input logic [2*SEGMENTS*FM_SEG_W-1:0] delay_read_data,
    input logic [PAIR_SLOTS-1:0][SEGMENTS-1:0] map_tag_q1,
    input logic [PAIR_SLOTS-1:0][SEGMENTS-1:0][FM_SEG_W-1:0] map_forward_q1,
    input logic [PAIR_SLOTS-1:0][SEGMENTS-1:0][FM_SEG_W-1:0] map_ram_word,
    input logic [PAIR_SLOTS-1:0][SEGMENTS-1:0][FM_SEG_W-1:0] store_flips_q1,
    output logic [SET_SEL_W-1:0] merge_table_slot,
    input block_info_t table_read_info,
    output rx_word_t window_deframer_word,
    output rx_word_t window_deframer_next_word,
    output logic [CORR_COUNT_W-1:0] window_ctl_corr_ones,
    output logic [CORR_COUNT_W-1:0] window_ctl_corr_zeros,
    output logic window_ctl_adjusting,
    output logic core_ctl_uncorr_valid,
    output logic [UNCORR_COUNT_W-1:0] core_ctl_uncorr_count
);

  localparam int unsigned STAGES = WIN_OUT_LAT - 1;
  localparam int unsigned WIDTH = SEGMENTS * FM_SEG_W;
  localparam int unsigned CHUNKS_PER_PAIR = WIDTH / POP_CHUNK_W;
  localparam int unsigned CHUNKS = PAIR_SLOTS * CHUNKS_PER_PAIR;
  localparam int unsigned GROUPS = CHUNKS / POP_GROUP;

  // Fewer segments are only for a layout at reduced size
  if (SEGMENTS < 1 || SEGMENTS > FM_SEGMENTS) begin : g_segments_check
    $error("acf_out_merge corrects 1 to %0d segments of a row pair", FM_SEGMENTS);
  end

  typedef struct packed {
    logic                  valid;
    logic [SET_SEL_W-1:0]  block_slot;
    logic                  adjusting;
    logic                  bypass;
    logic                  dl_read;
    logic                  second;
    logic [WORD_IDX_W-1:0] pair;
  } meta_t;

  typedef logic [PAIR_SLOTS-1:0][WIDTH-1:0] pair_data_t;
  typedef logic [CHUNKS-1:0][POP_CHUNK_COUNT_W-1:0] chunk_count_t;
  typedef logic [GROUPS-1:0][POP_GROUP_COUNT_W-1:0] group_count_t;

  // Count the ones of a popcount chunk
  function automatic logic [POP_CHUNK_COUNT_W-1:0] chunk_ones(input logic [POP_CHUNK_W-1:0] bits);
    logic [POP_CHUNK_COUNT_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < POP_CHUNK_W; i++) sum = sum + POP_CHUNK_COUNT_W'(bits[i]);
    return sum;
  endfunction

  meta_t [STAGES:1] meta_q;
  logic bypass_frame_q;
  logic started_q;
  logic [WIDTH-1:0] odd_hold_q;
  pair_data_t raw;
  pair_data_t flips;
  pair_data_t raw_q2;
  pair_data_t flips_q2;
  pair_data_t ones_bits;
  pair_data_t zeros_bits;
  pair_data_t data_q3;
  pair_data_t data_q4;
  pair_data_t data_q5;
  chunk_count_t ones_chunk_q3;
  chunk_count_t zeros_chunk_q3;
  group_count_t ones_group_q4;
  group_count_t zeros_group_q4;
  logic [CORR_COUNT_W-1:0] ones_total_q5;
  logic [CORR_COUNT_W-1:0] zeros_total_q5;
  meta_t meta_read;

  // Sample FEC bypass at row pair 0 and hold it for the frame
  always_comb begin
    meta_read            = '0;
    meta_read.valid      = merge_read.valid;
    meta_read.block_slot = merge_read.block_slot;
    meta_read.adjusting  = merge_read.adjusting;
    meta_read.bypass     = (merge_read.first.pair == '0) ? ctl_window_fec_bypass : bypass_frame_q;
    meta_read.dl_read    = merge_read.dl_read;
    meta_read.second     = merge_read.second.valid;
    meta_read.pair       = merge_read.first.pair;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_frame_q <= 1'b0;
    end else if (merge_read.valid && merge_read.first.pair == '0) begin
      bypass_frame_q <= ctl_window_fec_bypass;
    end
  end

  // Pipeline control, loaded every cycle because it carries the stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else if (merge_flush) begin
      meta_q <= '0;
    end else begin
      meta_q[1] <= meta_read;
      for (int stage = 2; stage <= STAGES; stage++) meta_q[stage] <= meta_q[stage-1];
    end
  end

  // Take raw row pairs from the entry just read or from the odd half kept
  always_comb begin
    raw[0] = meta_q[1].pair[0] ? odd_hold_q : delay_read_data[0+:WIDTH];
    raw[1] = meta_q[1].pair[0] ? delay_read_data[0+:WIDTH] : delay_read_data[WIDTH+:WIDTH];
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        flips[slot][segment*FM_SEG_W+:FM_SEG_W] =
            (map_tag_q1[slot][segment] ? map_ram_word[slot][segment] : '0)
            ^ (map_forward_q1[slot][segment] ^ store_flips_q1[slot][segment]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (meta_q[1].valid && meta_q[1].dl_read) begin
      odd_hold_q <= delay_read_data[WIDTH+:WIDTH];
    end
    if (meta_q[1].valid) begin
      raw_q2   <= raw;
      flips_q2 <= flips;
    end
  end

  // Correct the data and count the corrected bits per chunk
  always_comb begin
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      ones_bits[slot]  = raw_q2[slot] & flips_q2[slot];
      zeros_bits[slot] = ~raw_q2[slot] & flips_q2[slot];
    end
    if (!meta_q[2].second) begin
      ones_bits[1]  = '0;
      zeros_bits[1] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_q[2].valid) begin
      for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
        data_q3[slot] <= meta_q[2].bypass ? raw_q2[slot] : raw_q2[slot] ^ flips_q2[slot];
        for (int chunk = 0; chunk < CHUNKS_PER_PAIR; chunk++) begin
          ones_chunk_q3[slot*CHUNKS_PER_PAIR+chunk] <= chunk_ones(
              ones_bits[slot][chunk*POP_CHUNK_W+:POP_CHUNK_W]
          );
          zeros_chunk_q3[slot*CHUNKS_PER_PAIR+chunk] <= chunk_ones(
              zeros_bits[slot][chunk*POP_CHUNK_W+:POP_CHUNK_W]
          );
        end
      end
    end
  end

  // Add the chunk counts in two steps
  always_ff @(posedge clk) begin
    if (meta_q[3].valid) begin
      data_q4 <= data_q3;
      for (int group = 0; group < GROUPS; group++) begin
        logic [POP_GROUP_COUNT_W-1:0] ones_sum;
        logic [POP_GROUP_COUNT_W-1:0] zeros_sum;
        ones_sum  = '0;
        zeros_sum = '0;
        for (int chunk = 0; chunk < POP_GROUP; chunk++) begin
          ones_sum  = ones_sum + POP_GROUP_COUNT_W'(ones_chunk_q3[group*POP_GROUP+chunk]);
          zeros_sum = zeros_sum + POP_GROUP_COUNT_W'(zeros_chunk_q3[group*POP_GROUP+chunk]);
        end
        ones_group_q4[group]  <= ones_sum;
        zeros_group_q4[group] <= zeros_sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [CORR_COUNT_W-1:0] ones_sum;
    logic [CORR_COUNT_W-1:0] zeros_sum;
    ones_sum  = '0;
    zeros_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      ones_sum  = ones_sum + CORR_COUNT_W'(ones_group_q4[group]);
      zeros_sum = zeros_sum + CORR_COUNT_W'(zeros_group_q4[group]);
    end
    if (meta_q[4].valid) begin
      data_q5        <= data_q4;
      ones_total_q5  <= ones_sum;
      zeros_total_q5 <= zeros_sum;
    end
  end

  // Look up the block's flag and count with the last row pairs
  assign merge_table_slot = meta_q[STAGES].block_slot;

  // Drive the outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_deframer_word      <= '0;
      window_deframer_next_word <= '0;
      window_ctl_corr_ones      <= '0;
      window_ctl_corr_zeros     <= '0;
      window_ctl_adjusting      <= 1'b0;
      core_ctl_uncorr_valid     <= 1'b0;
      core_ctl_uncorr_count     <= '0;
      started_q                 <= 1'b0;
    end else if (merge_flush) begin
      window_deframer_word      <= '0;
      window_deframer_next_word <= '0;
      window_ctl_corr_ones      <= '0;
      window_ctl_corr_zeros     <= '0;
      window_ctl_adjusting      <= 1'b0;
      core_ctl_uncorr_valid     <= 1'b0;
      core_ctl_uncorr_count     <= '0;
      started_q                 <= 1'b0;
    end else begin
      window_deframer_word.valid <= meta_q[STAGES].valid;
      window_deframer_word.sof <= meta_q[STAGES].valid && meta_q[STAGES].pair == '0;
      window_deframer_word.word <= meta_q[STAGES].pair;
      window_deframer_word.uncorr <= table_read_info.flag;
      window_deframer_next_word.valid <= meta_q[STAGES].valid && meta_q[STAGES].second;
      window_deframer_next_word.sof <= 1'b0;
      window_deframer_next_word.word <= meta_q[STAGES].pair + 1'b1;
      window_deframer_next_word.uncorr <= table_read_info.flag;
      window_ctl_corr_ones <= meta_q[STAGES].valid ? ones_total_q5 : '0;
      window_ctl_corr_zeros <= meta_q[STAGES].valid ? zeros_total_q5 : '0;
      window_ctl_adjusting <= meta_q[STAGES].valid ? meta_q[STAGES].adjusting : started_q;
      core_ctl_uncorr_valid <= meta_q[STAGES].valid && meta_q[STAGES].pair == WORD_IDX_W'(LAST_PAIR);
      core_ctl_uncorr_count <= table_read_info.count;
      if (meta_q[STAGES].valid) begin
        window_deframer_word.data      <= data_q5[0];
        window_deframer_next_word.data <= data_q5[1];
        started_q                      <= 1'b1;
      end
    end
  end

endmodule
