// Frame aligner definitions

package acf_frame_aligner_pkg;

  import acf_pkg::*;

  // Offsets and search window
  localparam int unsigned OFFSET_W = $clog2(LINE_W);
  localparam int unsigned WINDOW_W = LINE_W + OH_MARKER_W - 1;

  // Marker distance
  localparam int unsigned CHUNK_ERR_W = $clog2(MARKER_CHUNK_W + 1);
  localparam int unsigned DISTANCE_W = $clog2(OH_MARKER_W + 1);
  localparam int unsigned CHUNK_HITS_W = $clog2(MARKER_CHUNKS + 1);
  localparam int unsigned CANDIDATE_CHUNKS = MARKER_CHUNKS / 2;
  localparam int unsigned LIMIT_MAX = MARKER_CHUNKS - CANDIDATE_CHUNKS;

  // Lock and loss thresholds. N_LOCK below two is raised to two because the
  // output must start at word 0 of the locking frame, which a hunt hit has already passed.
  localparam int unsigned THRESHOLD_W = 4;
  localparam int unsigned N_LOCK_MIN = 2;
  localparam int unsigned N_LOSS_MIN = 1;

  // Cycles by which the search result trails the locked-offset check
  localparam int unsigned SEARCH_LAG = 2;

  // Marker nibbles
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned NIBBLE_VALUES = 1 << NIBBLE_W;
  localparam int unsigned MARKER_NIBBLES = OH_MARKER_W / NIBBLE_W;

  typedef logic [MARKER_CHUNKS-1:0][CHUNK_ERR_W-1:0] chunk_errors_t;

  // Read one nibble of the marker
  function automatic int unsigned marker_nibble(input int unsigned half);
    return int'(MARKER[NIBBLE_W*half+:NIBBLE_W]);
  endfunction

  // Find the first marker nibble with a value, or MARKER_NIBBLES if none
  function automatic int unsigned nibble_first(input logic [NIBBLE_W-1:0] value);
    for (int unsigned half = 0; half < MARKER_NIBBLES; half++) begin
      if (marker_nibble(half) == int'(value)) return half;
    end
    return MARKER_NIBBLES;
  endfunction

  // Find the last marker nibble with a value
  function automatic int unsigned nibble_last(input logic [NIBBLE_W-1:0] value);
    int unsigned last;
    last = 0;
    for (int unsigned half = 0; half < MARKER_NIBBLES; half++) begin
      if (marker_nibble(half) == int'(value)) last = half;
    end
    return last;
  endfunction

  // Count errors per 8-bit chunk against the marker
  function automatic chunk_errors_t chunk_errors(input logic [OH_MARKER_W-1:0] bits);
    logic [OH_MARKER_W-1:0] diff;
    logic [3:0][1:0] pair_sum;
    logic [1:0][2:0] quad_sum;
    chunk_errors_t errors;
    diff = bits ^ MARKER;
    for (int chunk = 0; chunk < MARKER_CHUNKS; chunk++) begin
      for (int pair = 0; pair < 4; pair++) begin
        pair_sum[pair] = {1'b0, diff[8*chunk+2*pair]} + {1'b0, diff[8*chunk+2*pair+1]};
      end
      for (int quad = 0; quad < 2; quad++) begin
        quad_sum[quad] = {1'b0, pair_sum[2*quad]} + {1'b0, pair_sum[2*quad+1]};
      end
      errors[chunk] = {1'b0, quad_sum[0]} + {1'b0, quad_sum[1]};
    end
    return errors;
  endfunction

  // Add the chunk errors as a balanced tree
  function automatic logic [DISTANCE_W-1:0] marker_distance(input chunk_errors_t errors);
    logic [7:0][  CHUNK_ERR_W:0] level1;
    logic [3:0][CHUNK_ERR_W+1:0] level2;
    logic [1:0][CHUNK_ERR_W+2:0] level3;
    for (int node = 0; node < 8; node++) begin
      level1[node] = {1'b0, errors[2*node]} + {1'b0, errors[2*node+1]};
    end
    for (int node = 0; node < 4; node++) begin
      level2[node] = {1'b0, level1[2*node]} + {1'b0, level1[2*node+1]};
    end
    for (int node = 0; node < 2; node++) begin
      level3[node] = {1'b0, level2[2*node]} + {1'b0, level2[2*node+1]};
    end
    return {1'b0, level3[0]} + {1'b0, level3[1]};
  endfunction

  // Count exact chunks on the tree of the marker distance
  function automatic logic [CHUNK_HITS_W-1:0] chunk_hit_count(input logic [MARKER_CHUNKS-1:0] hits);
    chunk_errors_t terms;
    for (int chunk = 0; chunk < MARKER_CHUNKS; chunk++) begin
      terms[chunk] = CHUNK_ERR_W'(hits[chunk]);
    end
    return CHUNK_HITS_W'(marker_distance(terms));
  endfunction

endpackage
