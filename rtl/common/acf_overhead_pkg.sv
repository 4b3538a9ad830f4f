// Overhead layout and scrambler tables

package acf_overhead_pkg;

  import acf_pkg::*;

  // The framer and the deframer each use part of these
  /* verilator lint_off UNUSEDPARAM */

  // GCC region
  localparam int unsigned GCC_BYTE_W = 8;
  localparam int unsigned GCC_COUNT_W = $clog2(GCC_BYTES_PER_FRAME + 1);
  localparam int unsigned GCC_INDEX_W = $clog2(GCC_BYTES_PER_FRAME);
  localparam int unsigned GCC_W = GCC_BYTE_W * GCC_BYTES_PER_FRAME;
  localparam int unsigned GCC_WORD0_W = INFO_W - OH_GCC_LSB;
  localparam int unsigned GCC_WORD1_W = GCC_W - GCC_WORD0_W;

  // Overhead extent in line words
  localparam int unsigned OH_LAST_WORD = OH_BITS / INFO_W;
  localparam int unsigned OH_LAST_WORD_BITS = OH_BITS - OH_LAST_WORD * INFO_W;

  // Multiframe number, the low bits of the frame counter
  localparam int unsigned MULTIFRAME_W = 8;

  // Receive GCC buffering
  localparam int unsigned GCC_RX_FIFO_DEPTH = 2 * GCC_BYTES_PER_FRAME;

  // Loss of multiframe
  localparam int unsigned LOMF_MISMATCHES = 3;

  // Channelization tracking
  localparam int unsigned CHAN_RUN = 3;

  // Row pairs a keystream generator can cover in one cycle
  localparam int unsigned SCRAMBLER_MAX_WORDS = 2;
  localparam int unsigned SCRAMBLER_STREAM_W = SCRAMBLER_MAX_WORDS * INFO_W;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [GCC_BYTES_PER_FRAME-1:0][GCC_BYTE_W-1:0] gcc_bytes_t;
  typedef logic [LFSR_W-1:0] scrambler_state_t;
  typedef logic [SCRAMBLER_STREAM_W-1:0][LFSR_W-1:0] scrambler_masks_t;

  // Fields of frame word 0, the marker at information bit 0
  typedef struct packed {
    logic [GCC_WORD0_W-1:0]  gcc;
    logic [OH_GCC_CNT_W-1:0] gcc_count;
    logic [OH_BEI_W-1:0]     bei;
    logic [OH_BDI_W-1:0]     bdi;
    mode_id_t                mode_id;
    logic [OH_FC_W-1:0]      frame_counter;
    logic [OH_MARKER_W-1:0]  marker;
  } oh_word0_t;

  localparam int unsigned OH_WORD0_BITS = $bits(oh_word0_t);

  // Check that the fields of oh_word0_t sit at the OH_*_LSB positions
  localparam bit OH_WORD0_PLACED = OH_MARKER_LSB == 0
      && OH_FC_LSB == OH_MARKER_LSB + OH_MARKER_W
      && OH_MODE_LSB == OH_FC_LSB + OH_FC_W
      && OH_BDI_LSB == OH_MODE_LSB + OH_MODE_W
      && OH_BEI_LSB == OH_BDI_LSB + OH_BDI_W
      && OH_GCC_CNT_LSB == OH_BEI_LSB + OH_BEI_W
      && OH_GCC_LSB == OH_GCC_CNT_LSB + OH_GCC_CNT_W
      && OH_WORD0_BITS == INFO_W;

  // Scrambler state bit i holds sequence bit b(base - 1 - i), where base is
  // the sequence index of information bit 0 of the word. Word 0 has base -128.

  // Run the sequence backward from the all-ones state at information bit 128
  function automatic scrambler_state_t scrambler_start_state();
    logic [SCRAMBLE_LSB+LFSR_W-1:0] history;
    scrambler_state_t state;
    for (int k = 0; k < SCRAMBLE_LSB + LFSR_W; k++) begin
      if (k < LFSR_W) history[k] = 1'b1;
      else history[k] = history[k-LFSR_W] ^ history[k-(LFSR_W-LFSR_TAP)];
    end
    for (int i = 0; i < LFSR_W; i++) state[i] = history[SCRAMBLE_LSB+i];
    return state;
  endfunction

  // Express each keystream bit of consecutive words as a mask over the state
  function automatic scrambler_masks_t scrambler_masks();
    logic [LFSR_W+SCRAMBLER_STREAM_W-1:0][LFSR_W-1:0] stream;
    scrambler_masks_t masks;
    for (int i = 0; i < LFSR_W; i++) begin
      stream[LFSR_W-1-i] = '0;
      stream[LFSR_W-1-i][i] = 1'b1;
    end
    for (int t = 0; t < SCRAMBLER_STREAM_W; t++) begin
      stream[LFSR_W+t] = stream[LFSR_W+t-LFSR_TAP] ^ stream[t];
    end
    for (int j = 0; j < SCRAMBLER_STREAM_W; j++) masks[j] = stream[LFSR_W+j];
    return masks;
  endfunction

endpackage
