// Decoding core definitions

package acf_core_pkg;

  import acf_pkg::*;

  // Each core unit uses only some of the constants
  /* verilator lint_off UNUSEDPARAM */

  // Epoch and slot timing
  localparam int unsigned EPOCH_CYCLES = WORDS_PER_FRAME;
  localparam int unsigned EPOCH_PHASE_W = 9;
  localparam int unsigned EPOCH_LEAD = 7;
  localparam int unsigned START_TO_EPOCH = WORDS_PER_FRAME - 1 - EPOCH_LEAD;
  localparam int unsigned REQ_STAGES = 2;
  localparam int unsigned ACCEPT_DELAY = 1 + LANE_LAT + REQ_STAGES;
  localparam int unsigned DEC_SLOT_W = 3;
  localparam int unsigned DEC_SLOT_PHASE_W = 6;
  localparam int unsigned ISSUE_IDX_W = 6;
  localparam int unsigned SCAN_OFFSET = 52;
  localparam int unsigned DUE_OFFSET = 48;
  localparam int unsigned MAX_RETIRE = W_MAX - W_MIN + 1;
  localparam int unsigned RETIRE_CNT_W = 3;
  localparam int unsigned DEFERRED_W = 5;

  // Set memories
  localparam int unsigned SET_SEL_W = 3;
  localparam int unsigned SET_BANKS = 64;
  localparam int unsigned SET_BANK_IDX_W = 6;
  localparam int unsigned SET_BANK_WORDS = CW_PER_SET / SET_BANKS;
  localparam int unsigned SET_BANK_WORD_W = 4;
  localparam int unsigned GEN_FIFO_DEPTH = 2;
  localparam int unsigned UNCORR_COUNT_W = CW_IDX_W + 1;

  // Syndrome and flip-map queues
  localparam int unsigned SYN_Q_DEPTH = 4;
  localparam int unsigned SYN_Q_COUNT_W = 3;
  localparam int unsigned FM_Q_DEPTH = 4;
  localparam int unsigned FM_Q_COUNT_W = 3;
  localparam int unsigned FM_Q_IDX_W = 2;
  localparam int unsigned SYN_NEW_MAX = 2;
  localparam int unsigned FM_NEW_MAX = 2;
  localparam int unsigned FM_KEEP = 1;

  // Closing store
  localparam int unsigned CS_DEPTH = 16;
  localparam int unsigned CS_COUNT_W = 5;

  // Flip map
  localparam int unsigned BLOCK_SLOTS = SET_MEMS;
  localparam int unsigned FM_SEG_W = 256;
  localparam int unsigned FM_SEG_BIT_W = 8;
  localparam int unsigned FM_SEGMENTS = LINE_W / FM_SEG_W;
  localparam int unsigned FM_ROWS = 16;
  localparam int unsigned FM_ROW_W = 4;
  localparam int unsigned FM_COLS = FM_SEGMENTS;
  localparam int unsigned FM_COL_W = 3;
  localparam int unsigned FM_BANKS = FM_ROWS * FM_COLS;
  localparam int unsigned FM_BANK_IDX_W = 7;
  localparam int unsigned FM_WORDS_PER_BLOCK = WORDS_PER_FRAME / FM_ROWS;
  localparam int unsigned FM_WORDS = BLOCK_SLOTS * FM_WORDS_PER_BLOCK;
  localparam int unsigned FM_ADDR_W = 8;

  // Delay line
  localparam int unsigned DL_ROW_PAIRS = 2048;
  localparam int unsigned DL_PTR_W = 11;
  localparam int unsigned DL_ENTRY_W = 2 * LINE_W;
  localparam int unsigned DL_BANK_DEPTH = DL_ROW_PAIRS / 4;
  localparam int unsigned DL_ADDR_W = 9;

  // Output
  localparam int unsigned WIN_OUT_LAT = 6;
  localparam int unsigned CATCHUP_PAIRS = 18;
  localparam int unsigned GAIN_W = 5;
  localparam int unsigned CORR_COUNT_W = 12;
  localparam int unsigned OH_ROW_PAIRS = 4;
  localparam int unsigned CLIENT_LAST_BIAS = OH_BITS + CLIENT_W - 1;

  // Flip handling by the state of its block, FLIP_CLOSE in a closing slot
  typedef enum logic [1:0] {
    FLIP_DROP  = 2'd0,
    FLIP_OWN   = 2'd1,
    FLIP_APPLY = 2'd2,
    FLIP_CLOSE = 2'd3
  } flip_kind_e;

  // Syndrome queue entry, the bank gives the low bits of the codeword
  typedef struct packed {
    logic [SET_BANK_WORD_W-1:0] word;
    syn_t                       delta;
  } syn_entry_t;

  // Slot state, held from S_j to S_j + 52
  typedef struct packed {
    logic                        active;
    logic [DEC_SLOT_W-1:0]       slot;
    logic [DEC_SLOT_PHASE_W-1:0] phase;
    logic [SET_SEL_W-1:0]        decoded;
    logic [SET_SEL_W-1:0]        backward;
    logic [SET_SEL_W-1:0]        forward;
    flip_kind_e                  column_kind;
  } slot_state_t;

  // Set memory or block slot named in one cycle
  typedef struct packed {
    logic                 valid;
    logic [SET_SEL_W-1:0] index;
  } set_event_t;

  // Blocks closed by slot 0 of an epoch
  typedef struct packed {
    logic                    valid;
    logic [SET_SEL_W-1:0]    first;
    logic [RETIRE_CNT_W-1:0] count;
  } close_event_t;

  // Accepted syndrome group for one queue port, in rank order
  typedef struct packed {
    logic                       valid;
    logic [SET_BANK_WORD_W-1:0] word;
    syn_t                       delta;
  } syn_port_t;

  // Accepted flip-map group for one queue port, in rank order
  typedef struct packed {
    logic                 valid;
    logic                 merge;
    logic [FM_ADDR_W-1:0] addr;
    logic [FM_SEG_W-1:0]  mask;
  } fm_port_t;

  // Closing flip written into the closing store
  typedef struct packed {
    logic                    valid;
    logic [SET_SEL_W-1:0]    block_slot;
    logic [FM_ADDR_W-1:0]    addr;
    logic [FM_ROW_W-1:0]     row;
    logic [FM_COL_W-1:0]     col;
    logic [FM_SEG_BIT_W-1:0] bit_index;
    logic [CW_IDX_W-1:0]     block_row;
  } cs_port_t;

  // Flip-map queue state seen by the acceptance cycle
  typedef struct packed {
    logic [FM_Q_COUNT_W-1:0] occ;
    logic                    pop;
    logic [FM_ADDR_W-1:0]    tail_addr;
  } fm_queue_state_t;

  // Block table entry
  typedef struct packed {
    logic                      flag;
    logic [UNCORR_COUNT_W-1:0] count;
  } block_info_t;

  // Retire scan result for the block table
  typedef struct packed {
    logic                      valid;
    logic [SET_SEL_W-1:0]      entry;
    logic                      flag;
    logic [UNCORR_COUNT_W-1:0] count;
  } scan_result_t;

  // Passes of an epoch by effective window
  function automatic int unsigned passes(input int unsigned w);
    case (w)
      2: passes = 6;
      3: passes = 3;
      4: passes = 2;
      5: passes = 1;
      6: passes = 1;
      default: passes = 0;
    endcase
  endfunction

  // Slots of an epoch by effective window
  function automatic int unsigned slots_in_epoch(input int unsigned w);
    return (w > 1) ? passes(w) * (w - 1) : 0;
  endfunction

  // Row pair that holds the last bit of client word j
  function automatic int unsigned client_last_pair(input int unsigned j);
    return (CLIENT_LAST_BIAS + CLIENT_W * j) / INFO_W;
  endfunction

  // Row pair that completes no client word
  function automatic logic pair_completes_none(input int unsigned k);
    logic found;
    found = 1'b0;
    for (int unsigned j = 0; j < SLOTS_PER_FRAME; j++) begin
      if (client_last_pair(j) == k) found = 1'b1;
    end
    return !found;
  endfunction

  // First row pair of catch-up pair i, in frame order
  function automatic int unsigned catchup_pair_first(input int unsigned i);
    int unsigned seen;
    int unsigned first;
    seen  = 0;
    first = 0;
    for (int unsigned k = 0; k < WORDS_PER_FRAME - 1; k++) begin
      if (k < OH_ROW_PAIRS) begin
        if (k % 2 == 0) begin
          if (seen == i) first = k;
          seen++;
        end
      end else if (pair_completes_none(k)) begin
        if (seen == i) first = k;
        seen++;
      end
    end
    return first;
  endfunction

  // Row pair index modulo the flip-map columns, as a constant table
  typedef logic [WORDS_PER_FRAME-1:0][FM_COL_W-1:0] pair_col_table_t;

  function automatic pair_col_table_t pair_col_table();
    pair_col_table_t table_value;
    for (int unsigned k = 0; k < WORDS_PER_FRAME; k++) begin
      table_value[k] = FM_COL_W'(k % FM_COLS);
    end
    return table_value;
  endfunction

  localparam pair_col_table_t PAIR_COL = pair_col_table();

  // Flip-map bank column of a segment, from the row pair's column offset
  function automatic logic [FM_COL_W-1:0] fm_col(input logic [FM_COL_W-1:0] segment,
                                                 input logic [FM_COL_W-1:0] pair_col);
    logic [FM_COL_W:0] sum;
    sum = {1'b0, segment} + {1'b0, pair_col};
    if (sum >= (FM_COL_W + 1)'(FM_COLS)) sum = sum - (FM_COL_W + 1)'(FM_COLS);
    return sum[FM_COL_W-1:0];
  endfunction

  // Flip-map address of a group of 16 row pairs of a block slot
  function automatic logic [FM_ADDR_W-1:0] fm_addr(
      input logic [SET_SEL_W-1:0] block_slot, input logic [WORD_IDX_W-FM_ROW_W-1:0] pair_group);
    logic [FM_ADDR_W-1:0] slot_base;
    slot_base = FM_ADDR_W'(block_slot) * FM_ADDR_W'(FM_WORDS_PER_BLOCK);
    return slot_base + FM_ADDR_W'(pair_group);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
