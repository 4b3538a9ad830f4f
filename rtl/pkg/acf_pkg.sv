// Arcata-FEC shared definitions

package acf_pkg;

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  // Line and frame geometry
  localparam int unsigned LINE_W = 1280;
  localparam int unsigned ROW_W = 640;
  localparam int unsigned ROW_INFO_W = 606;
  localparam int unsigned ROW_PAR_W = 34;
  localparam int unsigned INFO_W = 2 * ROW_INFO_W;
  localparam int unsigned WORDS_PER_FRAME = 320;
  localparam int unsigned WORD_IDX_W = 9;
  localparam int unsigned CLIENT_W = 1280;
  localparam int unsigned SLOTS_PER_FRAME = 300;
  localparam int unsigned SLOT_IDX_W = 9;
  localparam int unsigned OH_BITS = 3840;
  localparam int unsigned FRAME_INFO_BITS = WORDS_PER_FRAME * INFO_W;
  localparam int unsigned LINE_CNT_W = 12;

  // Component code
  localparam int unsigned GF_M = 11;
  localparam int unsigned GF_POLY = 32'h805;
  localparam int unsigned GF_ORDER = 2047;
  localparam int unsigned CW_LEN = 1280;
  localparam int unsigned CW_POS_W = 11;
  localparam int unsigned CW_INFO = 1246;
  localparam int unsigned BCH_PAR_W = 33;
  localparam int unsigned SYN_W = 34;
  localparam int unsigned CW_PER_SET = 640;
  localparam int unsigned CW_IDX_W = 10;

  // Overhead field positions, in information bits of the frame
  localparam int unsigned OH_MARKER_LSB = 0;
  localparam int unsigned OH_MARKER_W = 128;
  localparam int unsigned OH_FC_LSB = 128;
  localparam int unsigned OH_FC_W = 32;
  localparam int unsigned OH_MODE_LSB = 160;
  localparam int unsigned OH_MODE_W = 16;
  localparam int unsigned OH_BDI_LSB = 176;
  localparam int unsigned OH_BDI_W = 8;
  localparam int unsigned OH_BEI_LSB = 184;
  localparam int unsigned OH_BEI_W = 16;
  localparam int unsigned OH_GCC_CNT_LSB = 200;
  localparam int unsigned OH_GCC_CNT_W = 16;
  localparam int unsigned OH_GCC_LSB = 216;
  localparam int unsigned GCC_BYTES_PER_FRAME = 256;
  localparam int unsigned SCRAMBLE_LSB = 128;

  // Alignment marker, bit i is information bit i of the frame
  localparam logic [OH_MARKER_W-1:0] MARKER = 128'h1A3C_89F6_BA46_2A65_6A5F_8139_184F_DAF4;
  localparam int unsigned MARKER_CHUNK_W = 8;
  localparam int unsigned MARKER_CHUNKS = OH_MARKER_W / MARKER_CHUNK_W;

  // Scrambler and line PRBS, x^31 + x^28 + 1
  localparam int unsigned LFSR_W = 31;
  localparam int unsigned LFSR_TAP = 28;

  // Decoding window
  localparam int unsigned W_MIN = 2;
  localparam int unsigned W_MAX = 6;
  localparam int unsigned W_W = 3;
  localparam int unsigned SET_MEMS = W_MAX + 1;
  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_LAT = 5;
  localparam int unsigned GEN_LAT = 3;
  localparam int unsigned ISSUE_CYCLES = CW_PER_SET / LANES;
  localparam int unsigned SLOT_CYCLES = 53;
  localparam int unsigned SLOTS_PER_EPOCH = 6;
  localparam int unsigned MAX_FLIPS = 3;

  // Channelization
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned CHAN_W = 2;

  typedef enum logic [CHAN_W-1:0] {
    CHAN_1X400 = 2'd0,
    CHAN_2X200 = 2'd1,
    CHAN_4X100 = 2'd2,
    CHAN_RSVD  = 2'd3
  } chan_mode_e;

  // Mode ID field, information bits 160..175
  typedef struct packed {
    logic [7:0]        ann_fc;
    logic [1:0]        rsvd;
    logic [CHAN_W-1:0] ann_chan;
    logic              ann_valid;
    logic              fec_bypass;
    logic [CHAN_W-1:0] cur_chan;
  } mode_id_t;

  // Component syndrome, S1 in the low bits
  typedef struct packed {
    logic            par;
    logic [GF_M-1:0] s5;
    logic [GF_M-1:0] s3;
    logic [GF_M-1:0] s1;
  } syn_t;

  // Transmit mode, sampled by the client adapter at word 0
  typedef struct packed {
    logic              fec_bypass;
    logic [CHAN_W-1:0] cur_chan;
    logic              ann_valid;
    logic [CHAN_W-1:0] ann_chan;
    logic [1:0]        ann_left;
  } tx_mode_t;

  // Transmit information word, one every cycle, mode held for the frame
  typedef struct packed {
    logic                  valid;
    logic                  sof;
    logic [WORD_IDX_W-1:0] word;
    tx_mode_t              mode;
    logic [INFO_W-1:0]     info;
  } tx_info_t;

  // Line word with its frame position
  typedef struct packed {
    logic                  valid;
    logic                  sof;
    logic [WORD_IDX_W-1:0] word;
    logic [LINE_W-1:0]     data;
  } line_word_t;

  // Receive information word after parity deletion
  typedef struct packed {
    logic                  valid;
    logic                  sof;
    logic [WORD_IDX_W-1:0] word;
    logic                  uncorr;
    logic [INFO_W-1:0]     info;
  } rx_info_t;

  // Receive row pair after correction, with its frame's uncorrectable flag
  typedef struct packed {
    logic                  valid;
    logic                  sof;
    logic [WORD_IDX_W-1:0] word;
    logic                  uncorr;
    logic [LINE_W-1:0]     data;
  } rx_word_t;

  // Syndrome generator write of words 2k and 2k+1 of the forming set
  typedef struct packed {
    logic                  valid;
    logic                  last;
    logic [WORD_IDX_W-1:0] pair;
    syn_t                  syn_odd;
    syn_t                  syn_even;
  } gen_write_t;

  // Decoder lane result
  typedef struct packed {
    logic                               fail;
    logic [1:0]                         count;
    logic [MAX_FLIPS-1:0][CW_POS_W-1:0] pos;
  } dec_result_t;

  // Transmit slot stream, for client loopback
  typedef struct packed {
    logic                valid;
    logic [CHAN_W-1:0]   dest;
    logic [CLIENT_W-1:0] data;
  } slot_word_t;

  // Aligner states
  typedef enum logic [1:0] {
    ALIGN_HUNT    = 2'd0,
    ALIGN_PRESYNC = 2'd1,
    ALIGN_SYNC    = 2'd2,
    ALIGN_LOSS    = 2'd3
  } align_state_e;

  // Interrupt bits
  localparam int unsigned IRQ_UNCORR = 0;
  localparam int unsigned IRQ_DEFER = 1;
  localparam int unsigned IRQ_UNDERRUN = 2;
  localparam int unsigned IRQ_TX_DROP = 3;
  localparam int unsigned IRQ_GCC_DROP = 4;
  localparam int unsigned IRQ_LOF = 5;
  localparam int unsigned IRQ_LOMF = 6;
  localparam int unsigned IRQ_BDI = 7;
  localparam int unsigned IRQ_BEI = 8;
  localparam int unsigned IRQ_MODE_MISMATCH = 9;
  localparam int unsigned IRQ_PRBS_ERR = 10;
  localparam int unsigned IRQ_W = 11;

  // Number of channels carried by a channelization
  function automatic logic [2:0] chan_count(input logic [CHAN_W-1:0] chan);
    case (chan)
      CHAN_2X200: chan_count = 3'd2;
      CHAN_4X100: chan_count = 3'd4;
      default:    chan_count = 3'd1;
    endcase
  endfunction

  // Multiply in GF(2^11)
  function automatic logic [GF_M-1:0] gf_mul(input logic [GF_M-1:0] a, input logic [GF_M-1:0] b);
    logic [GF_M-1:0] acc;
    logic [GF_M-1:0] shifted;
    acc = '0;
    shifted = a;
    for (int i = 0; i < GF_M; i++) begin
      if (b[i]) acc = acc ^ shifted;
      shifted = {shifted[GF_M-2:0], 1'b0} ^ (shifted[GF_M-1] ? GF_POLY[GF_M-1:0] : '0);
    end
    return acc;
  endfunction

  // Raise alpha to a constant power
  function automatic logic [GF_M-1:0] gf_alpha_pow(input int unsigned e);
    logic [GF_M-1:0] value;
    value = GF_M'(1);
    for (int unsigned i = 0; i < (e % GF_ORDER); i++) begin
      value = {value[GF_M-2:0], 1'b0} ^ (value[GF_M-1] ? GF_POLY[GF_M-1:0] : '0);
    end
    return value;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
