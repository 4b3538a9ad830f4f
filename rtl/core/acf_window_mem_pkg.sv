// Window memory definitions

package acf_window_mem_pkg;

  import acf_pkg::*;
  import acf_core_pkg::*;

  // Each window memory module uses only some of the constants
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned DL_ENTRY_IDX_W = DL_PTR_W - 1;
  localparam int unsigned DL_BANKS = 2;
  localparam int unsigned BLOCK_PTR_STEP = WORDS_PER_FRAME;
  localparam int unsigned PAIR_SLOTS = 2;
  localparam int unsigned PAIR_IDX_W = 5;
  localparam int unsigned POP_CHUNK_W = 64;
  localparam int unsigned POP_CHUNK_COUNT_W = 7;
  localparam int unsigned POP_GROUP = 8;
  localparam int unsigned POP_GROUP_COUNT_W = 10;
  localparam int unsigned LAST_PAIR = WORDS_PER_FRAME - 1;

  // One row pair of an output read
  typedef struct packed {
    logic                  valid;
    logic [WORD_IDX_W-1:0] pair;
    logic [FM_ROW_W-1:0]   row;
    logic [FM_COL_W-1:0]   rotate;
    logic [FM_ADDR_W-1:0]  addr;
  } out_pair_t;

  // Output read of one cycle, both row pairs of a catch-up pair
  typedef struct packed {
    logic                      valid;
    logic [SET_SEL_W-1:0]      block_slot;
    logic                      adjusting;
    logic                      dl_read;
    logic [DL_ENTRY_IDX_W-1:0] dl_entry;
    out_pair_t                 first;
    out_pair_t                 second;
  } out_read_t;

  // First row pair of each catch-up pair, as a constant table
  typedef logic [CATCHUP_PAIRS:0][WORD_IDX_W-1:0] pair_first_table_t;

  // One pass over the row pairs keeps elaboration short
  function automatic pair_first_table_t pair_first_table();
    pair_first_table_t table_value;
    int unsigned found;
    int unsigned client;
    logic completes;
    table_value = '1;
    found = 0;
    client = 0;
    for (int unsigned k = 0; k < WORDS_PER_FRAME - 1; k++) begin
      while (client < SLOTS_PER_FRAME && client_last_pair(client) < k) client++;
      completes = (client < SLOTS_PER_FRAME) && (client_last_pair(client) == k);
      if (found < CATCHUP_PAIRS) begin
        if (k < OH_ROW_PAIRS) begin
          if (k % 2 == 0) begin
            table_value[found] = WORD_IDX_W'(k);
            found++;
          end
        end else if (!completes) begin
          table_value[found] = WORD_IDX_W'(k);
          found++;
        end
      end
    end
    return table_value;
  endfunction

  localparam pair_first_table_t PAIR_FIRST = pair_first_table();

  // Tags of each block slot, as a constant table
  typedef logic [BLOCK_SLOTS-1:0][FM_WORDS-1:0] slot_tag_table_t;

  function automatic slot_tag_table_t slot_tag_table();
    slot_tag_table_t table_value;
    table_value = '0;
    for (int unsigned slot = 0; slot < BLOCK_SLOTS; slot++) begin
      for (int unsigned word = 0; word < FM_WORDS_PER_BLOCK; word++) begin
        table_value[slot][slot*FM_WORDS_PER_BLOCK+word] = 1'b1;
      end
    end
    return table_value;
  endfunction

  localparam slot_tag_table_t SLOT_TAGS = slot_tag_table();

  // Step a block slot around the table
  function automatic logic [SET_SEL_W-1:0] slot_step(input logic [SET_SEL_W-1:0] slot,
                                                     input logic [SET_SEL_W-1:0] offset);
    logic [SET_SEL_W:0] sum;
    sum = {1'b0, slot} + {1'b0, offset};
    if (sum >= (SET_SEL_W + 1)'(BLOCK_SLOTS)) sum = sum - (SET_SEL_W + 1)'(BLOCK_SLOTS);
    return sum[SET_SEL_W-1:0];
  endfunction

  // Step the flip-map column rotation of a row pair
  function automatic logic [FM_COL_W-1:0] rotate_step(input logic [FM_COL_W-1:0] rotate,
                                                      input logic step_two);
    logic [FM_COL_W:0] sum;
    sum = {1'b0, rotate} + (step_two ? (FM_COL_W + 1)'(2) : (FM_COL_W + 1)'(1));
    if (sum >= (FM_COL_W + 1)'(FM_COLS)) sum = sum - (FM_COL_W + 1)'(FM_COLS);
    return sum[FM_COL_W-1:0];
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
