// Syndrome update path definitions

package acf_upd_path_pkg;

  import acf_pkg::*;
  import acf_core_pkg::*;

  // Each update path module uses only some of the definitions
  /* verilator lint_off UNUSEDPARAM */

  // Flips, groups and queues
  localparam int unsigned REQS = LANES * MAX_FLIPS;
  localparam int unsigned FLIP_IDX_W = 6;
  localparam int unsigned LANE_IDX_W = 4;
  localparam int unsigned LANE_PAIRS = LANES / 2;
  localparam int unsigned SYN_QUEUES = 2 * SET_BANKS;
  localparam int unsigned SYN_QUEUE_W = SET_BANK_IDX_W + 1;
  localparam int unsigned RANK_W = 2;
  localparam logic [RANK_W-1:0] RANK_OVER = 2'd2;
  localparam int unsigned FM_CHUNKS = FM_SEG_W / LANES;
  localparam int unsigned FM_CHUNK_W = 4;
  localparam int unsigned FM_Q_SEL_W = FM_BANK_IDX_W;
  localparam int unsigned GEN_COUNT_W = 2;
  localparam int unsigned SCAN_COUNT_W = UNCORR_COUNT_W;

  // Position split for the factored syndrome tables
  localparam int unsigned POS_LO_W = 5;
  localparam int unsigned POS_HI_W = CW_POS_W - POS_LO_W;
  localparam int unsigned POS_LO_SIZE = 1 << POS_LO_W;
  localparam int unsigned POS_HI_SIZE = 1 << POS_HI_W;

  typedef logic [GF_M-1:0] gf_elem_t;
  typedef gf_elem_t [POS_HI_SIZE-1:0] pos_hi_table_t;
  typedef gf_elem_t [POS_LO_SIZE-1:0] pos_lo_table_t;
  typedef syn_t [CW_LEN-1:0] pos_syn_table_t;

  // Flip after the first request stage
  typedef struct packed {
    logic                       eligible;
    logic                       primer;
    logic                       backward;
    logic                       leader;
    logic [FLIP_IDX_W-1:0]      lead;
    logic [SYN_QUEUE_W-1:0]     syn_queue;
    logic [SET_BANK_WORD_W-1:0] syn_word;
    logic [FM_ROW_W-1:0]        fm_row;
    logic [FM_COL_W-1:0]        fm_col;
    logic [SET_SEL_W-1:0]       fm_slot;
    logic [FM_ADDR_W-1:0]       fm_addr;
    logic [FM_SEG_BIT_W-1:0]    fm_bit;
    logic                       odd_row;
    logic [LANES-1:0]           lanes;
    syn_t                       value;
    syn_t                       own_term;
  } flip_group_t;

  // Flip after the second request stage, ranks saturate at RANK_OVER
  typedef struct packed {
    logic                    eligible;
    logic                    primer;
    logic                    forward;
    logic [FLIP_IDX_W-1:0]   lead;
    logic [SYN_QUEUE_W-1:0]  syn_queue;
    logic [RANK_W-1:0]       syn_rank;
    logic [FM_Q_SEL_W-1:0]   fm_queue;
    logic [RANK_W-1:0]       fm_rank;
    logic [FM_COL_W-1:0]     fm_col;
    logic [FM_SEG_BIT_W-1:0] fm_bit;
    logic                    closing;
    logic [CS_COUNT_W-1:0]   crank;
    syn_t                    own_term;
  } flip_rank_t;

  // Closing flip of one closing rank, before acceptance
  typedef struct packed {
    logic                  valid;
    logic [FLIP_IDX_W-1:0] index;
    cs_port_t              entry;
  } cs_cand_t;

  // Syndrome group on a queue port, before acceptance
  typedef struct packed {
    logic                       valid;
    logic [FLIP_IDX_W-1:0]      lead;
    logic [SET_BANK_WORD_W-1:0] word;
  } syn_group_t;

  // Flip-map group on a queue port, before acceptance
  typedef struct packed {
    logic                  valid;
    logic                  forward;
    logic                  keep;
    logic [FLIP_IDX_W-1:0] lead;
    logic [FM_ADDR_W-1:0]  addr;
    logic                  odd_row;
    logic [LANES-1:0]      lanes;
  } fm_group_t;

  // Own write-back of one lane
  typedef struct packed {
    logic valid;
    syn_t delta;
  } own_write_t;

  // Word written into one set memory bank
  typedef struct packed {
    logic                       valid;
    logic [SET_BANK_WORD_W-1:0] word;
    syn_t                       delta;
  } bank_write_t;

  // Generator word waiting for its bank
  typedef struct packed {
    logic [SET_SEL_W-1:0]       mem;
    logic [SET_BANK_WORD_W-1:0] word;
    syn_t                       delta;
  } gen_entry_t;

  // Syndrome of a one at every codeword position, built by stepping alpha
  function automatic pos_syn_table_t pos_syn_table();
    pos_syn_table_t table_value;
    syn_t           contribution;
    gf_elem_t       alpha_cube;
    gf_elem_t       alpha_fifth;
    alpha_cube   = gf_alpha_pow(3);
    alpha_fifth  = gf_alpha_pow(5);
    contribution = '{par: 1'b1, s5: 11'd1, s3: 11'd1, s1: 11'd1};
    for (int pos = CW_LEN - 2; pos >= 0; pos--) begin
      table_value[pos] = contribution;
      contribution.s1  = gf_mul(contribution.s1, gf_alpha_pow(1));
      contribution.s3  = gf_mul(contribution.s3, alpha_cube);
      contribution.s5  = gf_mul(contribution.s5, alpha_fifth);
    end
    table_value[CW_LEN-1] = '{par: 1'b1, default: '0};
    return table_value;
  endfunction

  localparam pos_syn_table_t POS_SYN = pos_syn_table();

  // Power of alpha for the high position bits, alpha^(m (1278 - 32 h))
  function automatic pos_hi_table_t pos_hi_table(input int unsigned multiple);
    pos_hi_table_t table_value;
    for (int unsigned hi = 0; hi < POS_HI_SIZE; hi++) begin
      if (hi * POS_LO_SIZE < CW_LEN - 1) begin
        table_value[hi] = gf_alpha_pow(multiple * (CW_LEN - 2 - hi * POS_LO_SIZE));
      end else begin
        table_value[hi] = '0;
      end
    end
    return table_value;
  endfunction

  // Power of alpha for the low position bits, alpha^(-m lo)
  function automatic pos_lo_table_t pos_lo_table(input int unsigned multiple);
    pos_lo_table_t table_value;
    for (int unsigned lo = 0; lo < POS_LO_SIZE; lo++) begin
      table_value[lo] = gf_alpha_pow(multiple * (GF_ORDER - lo));
    end
    return table_value;
  endfunction

  localparam pos_hi_table_t S1_HI = pos_hi_table(1);
  localparam pos_hi_table_t S3_HI = pos_hi_table(3);
  localparam pos_hi_table_t S5_HI = pos_hi_table(5);
  localparam pos_lo_table_t S1_LO = pos_lo_table(1);
  localparam pos_lo_table_t S3_LO = pos_lo_table(3);
  localparam pos_lo_table_t S5_LO = pos_lo_table(5);

  // Syndrome of a flip as the product of two small tables per component.
  // Position 1,279 is the overall parity and contributes P alone.
  function automatic syn_t flip_syndrome(input logic [CW_POS_W-1:0] pos);
    logic [POS_HI_W-1:0] hi;
    logic [POS_LO_W-1:0] lo;
    syn_t                value;
    hi        = pos[CW_POS_W-1:POS_LO_W];
    lo        = pos[POS_LO_W-1:0];
    value.s1  = gf_mul(S1_HI[hi], S1_LO[lo]);
    value.s3  = gf_mul(S3_HI[hi], S3_LO[lo]);
    value.s5  = gf_mul(S5_HI[hi], S5_LO[lo]);
    value.par = 1'b1;
    if (pos == CW_POS_W'(CW_LEN - 1)) value = '{par: 1'b1, default: '0};
    return value;
  endfunction

  // Count the ones of 64 bits with a balanced adder tree
  function automatic logic [6:0] count_ones_64(input logic [63:0] bits);
    logic [31:0][1:0] level1;
    logic [15:0][2:0] level2;
    logic [ 7:0][3:0] level3;
    logic [ 3:0][4:0] level4;
    logic [ 1:0][5:0] level5;
    for (int i = 0; i < 32; i++) level1[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 16; i++) level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    for (int i = 0; i < 8; i++) level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    for (int i = 0; i < 4; i++) level4[i] = {1'b0, level3[2*i]} + {1'b0, level3[2*i+1]};
    for (int i = 0; i < 2; i++) level5[i] = {1'b0, level4[2*i]} + {1'b0, level4[2*i+1]};
    return {1'b0, level5[0]} + {1'b0, level5[1]};
  endfunction

  // Flip-map queue index of a bank
  function automatic logic [FM_Q_SEL_W-1:0] fm_queue_index(input logic [FM_ROW_W-1:0] row,
                                                           input logic [FM_COL_W-1:0] col);
    return FM_Q_SEL_W'(row) * FM_Q_SEL_W'(FM_COLS) + FM_Q_SEL_W'(col);
  endfunction

  // Lane of a flip index
  function automatic logic [LANE_IDX_W-1:0] flip_lane(input int unsigned flip);
    return LANE_IDX_W'(flip / MAX_FLIPS);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
