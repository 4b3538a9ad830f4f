// Marker search over every offset

module acf_marker_search
  import acf_pkg::*;
  import acf_frame_aligner_pkg::*;
#(
    parameter int unsigned OFFSETS = LINE_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            rx_srst,
    input  logic                            fsm_search_enable,
    input  logic                            line_search_valid_q1,
    input  logic          [OH_MARKER_W-2:0] line_search_newer_q1,
    input  logic          [     LINE_W-1:0] line_search_older_q1,
    output logic                            search_fsm_found_q4,
    output logic          [   OFFSET_W-1:0] search_fsm_offset_q4,
    output chunk_errors_t                   search_fsm_errors_q4
);

  localparam int unsigned INDEX_W = $clog2(OFFSETS);
  localparam int unsigned LEAVES = 1 << INDEX_W;

  if (MARKER_CHUNKS != 16 || MARKER_CHUNK_W != 2 * NIBBLE_W) begin : g_shape_check
    $error("acf_marker_search expects a marker of sixteen 8-bit chunks");
  end

  // Fewer offsets are only for a layout at reduced size
  if (OFFSETS < 2 || OFFSETS > LINE_W) begin : g_offsets_check
    $error("acf_marker_search searches 2 to %0d offsets", LINE_W);
  end

  logic [WINDOW_W-1:0] window_q1;

  assign window_q1 = {line_search_newer_q1, line_search_older_q1};

  // Decode each marker nibble value at every bit position that can need it
  for (genvar value = 0; value < NIBBLE_VALUES; value++) begin : g_value
    localparam int unsigned FIRST = nibble_first(NIBBLE_W'(value));
    if (FIRST < MARKER_NIBBLES) begin : g_used
      localparam int unsigned LOW = NIBBLE_W * FIRST;
      localparam int unsigned HIGH = NIBBLE_W * nibble_last(NIBBLE_W'(value)) + OFFSETS - 1;
      logic [HIGH:LOW] hit;
      for (genvar position = LOW; position <= HIGH; position++) begin : g_position
        assign hit[position] = window_q1[position+:NIBBLE_W] == NIBBLE_W'(value);
      end
    end
  end

  // Mark offsets with at least half the chunks exact
  logic [OFFSETS-1:0] candidate;

  for (genvar offset = 0; offset < OFFSETS; offset++) begin : g_offset
    logic [MARKER_CHUNKS-1:0] chunk_hit;
    for (genvar chunk = 0; chunk < MARKER_CHUNKS; chunk++) begin : g_chunk
      localparam int unsigned LOW_VALUE = marker_nibble(2 * chunk);
      localparam int unsigned HIGH_VALUE = marker_nibble(2 * chunk + 1);
      localparam int unsigned POSITION = offset + MARKER_CHUNK_W * chunk;
      assign chunk_hit[chunk] = g_value[LOW_VALUE].g_used.hit[POSITION]
          & g_value[HIGH_VALUE].g_used.hit[POSITION+NIBBLE_W];
    end
    assign candidate[offset] = chunk_hit_count(chunk_hit) >= CHUNK_HITS_W'(CANDIDATE_CHUNKS);
  end

  // Advance stage valids, which restart whenever the search is switched on
  // Clear them on RX_SRST as well, because a candidate from a word received before or during
  // the reset must not reach the state machine after the release.
  logic stage_enable;
  logic valid_q1;
  logic valid_q2;
  logic valid_q3;
  logic found_q3;

  assign stage_enable = fsm_search_enable & ~rx_srst;
  assign valid_q1 = stage_enable & line_search_valid_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      search_fsm_found_q4 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
      valid_q3 <= stage_enable & valid_q2;
      search_fsm_found_q4 <= stage_enable & valid_q3 & found_q3;
    end
  end

  // Register candidates and delay the older word, which is also the newer word one stage on
  // Stage 3 is valid only if stage 2 took the next word, so the newer word is never stale.
  logic [OFFSETS-1:0] candidate_q2;
  logic [ LINE_W-1:0] older_q2;

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      candidate_q2 <= candidate;
      older_q2     <= line_search_older_q1;
    end
  end

  // Find the lowest candidate with a binary tree
  for (genvar level = 0; level <= INDEX_W; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    logic [NODES-1:0] found;
    if (level == 0) begin : g_leaf
      assign found = {{(LEAVES - OFFSETS) {1'b0}}, candidate_q2};
    end else begin : g_node
      logic [NODES-1:0][INDEX_W-1:0] index;
      for (genvar node = 0; node < NODES; node++) begin : g_pair
        logic low_found;
        assign low_found   = g_level[level-1].found[2*node];
        assign found[node] = low_found | g_level[level-1].found[2*node+1];
        if (level == 1) begin : g_first
          assign index[node] = low_found ? INDEX_W'(0) : INDEX_W'(1);
        end else begin : g_upper
          assign index[node] = low_found ? g_level[level-1].g_node.index[2*node]
              : g_level[level-1].g_node.index[2*node+1] | INDEX_W'(1 << (level - 1));
        end
      end
    end
  end

  logic [INDEX_W-1:0] offset_q3;
  logic [ LINE_W-1:0] older_q3;

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      found_q3  <= g_level[INDEX_W].found[0];
      offset_q3 <= g_level[INDEX_W].g_node.index[0];
      older_q3  <= older_q2;
    end
  end

  // Select the marker at the candidate and count its errors per chunk
  logic [   WINDOW_W-1:0] window_q3;
  logic [OH_MARKER_W-1:0] marker_bits_q3;

  assign window_q3      = {older_q2[OH_MARKER_W-2:0], older_q3};
  assign marker_bits_q3 = window_q3[offset_q3+:OH_MARKER_W];

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      search_fsm_offset_q4 <= offset_q3;
      search_fsm_errors_q4 <= chunk_errors(marker_bits_q3);
    end
  end

endmodule
