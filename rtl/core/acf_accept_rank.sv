// Acceptance request stage two

module acf_accept_rank
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter  int unsigned LANE_COUNT = LANES,
    parameter  int unsigned QUEUES     = SYN_QUEUES,
    localparam int unsigned FLIPS      = LANE_COUNT * MAX_FLIPS,
    localparam int unsigned ROWS       = LANE_COUNT,
    localparam int unsigned BANKS      = ROWS * FM_COLS
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         sched_core_flush_early,
    input  logic                                                         group_rank_valid_q1,
    input  logic                                                         group_rank_parity_q1,
    input  logic                                                         group_rank_closing_q1,
    input  logic        [ FM_ADDR_W-1:0]                                 group_rank_forward_addr_q1,
    input  logic        [LANE_COUNT-1:0][  MAX_FLIPS-1:0][MAX_FLIPS-1:0] group_rank_order_q1,
    input  flip_group_t [     FLIPS-1:0]                                 group_rank_flip_q1,
    output logic                                                         rank_accept_valid_q2,
    output flip_rank_t  [     FLIPS-1:0]                                 rank_accept_flip_q2,
    output syn_group_t  [    QUEUES-1:0][SYN_NEW_MAX-1:0]                rank_accept_syn_q2,
    output syn_t        [    QUEUES-1:0][SYN_NEW_MAX-1:0]                rank_accept_value_q2,
    output fm_group_t   [     BANKS-1:0][ FM_NEW_MAX-1:0]                rank_accept_fm_q2,
    output cs_cand_t    [  CS_DEPTH-1:0]                                 rank_accept_cs_q2
);

  localparam int unsigned PAIRS = LANE_COUNT / 2;

  typedef logic [FLIPS:0] hit_t;

  // The lanes come in pairs, and two issue cycles of them fill the flip-map rows
  if (LANE_COUNT < 2 || LANE_COUNT % 2 != 0 || LANE_COUNT > LANES || FM_ROWS != LANES
      || QUEUES > SYN_QUEUES) begin : g_shape_check
    $error("acf_accept_rank expects an even LANE_COUNT up to LANES and at most SYN_QUEUES queues");
  end

  flip_group_t [FLIPS-1:0] flip;
  logic [FLIPS-1:0][FLIPS-1:0] ahead;
  logic parity;

  logic [FLIPS-1:0][RANK_W-1:0] leader_syn_rank;
  logic [FLIPS-1:0][RANK_W-1:0] leader_fm_rank;
  logic [FLIPS-1:0][RANK_W-1:0] syn_rank;
  logic [FLIPS-1:0][RANK_W-1:0] fm_rank;

  logic [PAIRS-1:0][FM_COLS-1:0] word_valid;
  logic [PAIRS-1:0][FM_COLS-1:0][RANK_W-1:0] word_rank;

  flip_rank_t [FLIPS-1:0] flip_rank;
  syn_group_t [QUEUES-1:0][SYN_NEW_MAX-1:0] syn_group;
  syn_t [QUEUES-1:0][SYN_NEW_MAX-1:0] syn_value;
  fm_group_t [BANKS-1:0][FM_NEW_MAX-1:0] fm_group;
  fm_group_t [BANKS-1:0][FM_NEW_MAX-1:0] fm_group_kept;
  logic [QUEUES-1:0][SYN_NEW_MAX-1:0][FLIPS-1:0] syn_pick;
  logic [BANKS-1:0][FM_NEW_MAX-1:0][FLIPS-1:0] fm_pick;
  logic [BANKS-1:0][FM_NEW_MAX-1:0] word_pick;
  logic [FLIPS-1:0] flip_leader;
  logic [FLIPS-1:0][SET_BANK_WORD_W-1:0] flip_syn_word;
  syn_t [FLIPS-1:0] flip_value;
  logic [FLIPS-1:0][FM_ADDR_W-1:0] flip_fm_addr;
  logic [FLIPS-1:0] flip_odd_row;
  logic [FLIPS-1:0] closing;
  logic [FLIPS-1:0][CS_COUNT_W-1:0] crank;
  cs_cand_t [CS_DEPTH-1:0] cs_cand;
  logic flush_q;

  // Register the core flush next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

  // Add two counts that saturate at RANK_OVER
  function automatic logic [RANK_W-1:0] rank_add(input logic [RANK_W-1:0] left,
                                                 input logic [RANK_W-1:0] right);
    logic over;
    over = left[1] | right[1] | (left[0] & right[0]);
    return {over, !over & (left[0] ^ right[0])};
  endfunction

  // Count the groups ahead with a balanced tree
  function automatic logic [RANK_W-1:0] rank_count(input hit_t hits);
    logic [63:0][RANK_W-1:0] level;
    level = '0;
    for (int index = 0; index <= FLIPS; index++) level[index] = {1'b0, hits[index]};
    for (int width = 32; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        level[index] = rank_add(level[2*index], level[2*index+1]);
      end
    end
    return level[0];
  endfunction

  assign flip   = group_rank_flip_q1;
  assign parity = group_rank_parity_q1;

  // Order flips by lane, then by position within a lane
  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      for (int other = 0; other < FLIPS; other++) begin
        if (flip_lane(other) == flip_lane(index)) begin
          ahead[index][other] =
              group_rank_order_q1[flip_lane(index)][other%MAX_FLIPS][index%MAX_FLIPS];
        end else begin
          ahead[index][other] = flip_lane(other) < flip_lane(index);
        end
      end
    end
  end

  // Rank the syndrome groups in their queues
  for (genvar index = 0; index < FLIPS; index++) begin : g_syn_rank
    always_comb begin
      hit_t hits;
      hits = '0;
      for (int other = 0; other < FLIPS; other++) begin
        hits[other] = other != index && flip[other].leader && ahead[index][other]
            && flip[other].syn_queue == flip[index].syn_queue;
      end
      leader_syn_rank[index] = rank_count(hits);
    end
  end

  // Gather the forward words of each lane pair
  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int col = 0; col < FM_COLS; col++) begin
        logic even_hit;
        logic odd_hit;
        even_hit = 1'b0;
        odd_hit  = 1'b0;
        for (int slot = 0; slot < MAX_FLIPS; slot++) begin
          int unsigned even;
          int unsigned odd;
          even = 2 * pair * MAX_FLIPS + slot;
          odd = even + MAX_FLIPS;
          even_hit = even_hit | (flip[even].eligible && !flip[even].backward
              && flip[even].fm_col == FM_COL_W'(col));
          odd_hit  = odd_hit | (flip[odd].eligible && !flip[odd].backward
              && flip[odd].fm_col == FM_COL_W'(col));
        end
        word_valid[pair][col] = even_hit | odd_hit;
      end
    end
  end

  // Rank the forward words behind every backward group of their bank
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_word_pair
    for (genvar col = 0; col < FM_COLS; col++) begin : g_word_col
      always_comb begin
        hit_t hits;
        hits = '0;
        for (int other = 0; other < FLIPS; other++) begin
          hits[other] = flip[other].leader && flip[other].backward
              && flip[other].fm_row == FM_ROW_W'(parity) * FM_ROW_W'(PAIRS) + FM_ROW_W'(pair)
              && flip[other].fm_col == FM_COL_W'(col);
        end
        word_rank[pair][col] = rank_count(hits);
      end
    end
  end

  // Rank the backward groups in their flip-map queues
  for (genvar index = 0; index < FLIPS; index++) begin : g_fm_rank
    always_comb begin
      hit_t hits;
      hits = '0;
      for (int other = 0; other < FLIPS; other++) begin
        hits[other] = other != index && flip[other].leader && flip[other].backward
            && ahead[index][other] && flip[other].fm_row == flip[index].fm_row
            && flip[other].fm_col == flip[index].fm_col;
      end
      leader_fm_rank[index] = rank_count(hits);
    end
  end

  // Rank the closing flips by lane, then by position within a lane
  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      closing[index] = group_rank_closing_q1 && flip[index].eligible && flip[index].backward;
    end
    for (int index = 0; index < FLIPS; index++) begin
      logic [CS_COUNT_W:0] count;
      count = '0;
      for (int other = 0; other < FLIPS; other++) begin
        count = count + (CS_COUNT_W + 1)'(other != index && closing[other] && ahead[index][other]);
      end
      crank[index] = (count > (CS_COUNT_W + 1)'(CS_DEPTH)) ? CS_COUNT_W'(CS_DEPTH)
          : count[CS_COUNT_W-1:0];
    end
  end

  // List the closing flips of the ranks the store can take
  always_comb begin
    for (int rank = 0; rank < CS_DEPTH; rank++) begin
      cs_cand[rank] = '0;
      for (int index = 0; index < FLIPS; index++) begin
        if (closing[index] && crank[index] == CS_COUNT_W'(rank)) begin
          cs_cand[rank].valid = 1'b1;
          cs_cand[rank].index = FLIP_IDX_W'(index);
          cs_cand[rank].entry.valid = 1'b1;
          cs_cand[rank].entry.block_slot = flip[index].fm_slot;
          cs_cand[rank].entry.addr = flip[index].fm_addr;
          cs_cand[rank].entry.row = flip[index].fm_row;
          cs_cand[rank].entry.col = flip[index].fm_col;
          cs_cand[rank].entry.bit_index = flip[index].fm_bit | FM_SEG_BIT_W'(flip_lane(index));
          cs_cand[rank].entry.block_row = {
            flip[index].syn_word, flip[index].syn_queue[SET_BANK_IDX_W-1:0]
          };
        end
      end
    end
  end

  // Give every flip the ranks of its groups
  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      syn_rank[index] = leader_syn_rank[flip[index].lead];
      if (flip[index].backward) begin
        fm_rank[index] = leader_fm_rank[flip[index].lead];
      end else begin
        fm_rank[index] = word_rank[flip_lane(index)/2][flip[index].fm_col];
      end
      flip_rank[index].eligible  = flip[index].eligible;
      flip_rank[index].primer    = flip[index].primer;
      flip_rank[index].forward   = !flip[index].backward;
      flip_rank[index].lead      = flip[index].lead;
      flip_rank[index].syn_queue = flip[index].syn_queue;
      flip_rank[index].syn_rank  = syn_rank[index];
      flip_rank[index].fm_queue  = fm_queue_index(flip[index].fm_row, flip[index].fm_col);
      flip_rank[index].fm_rank   = fm_rank[index];
      flip_rank[index].fm_col    = flip[index].fm_col;
      flip_rank[index].fm_bit    = flip[index].fm_bit;
      flip_rank[index].closing   = closing[index];
      flip_rank[index].crank     = crank[index];
      flip_rank[index].own_term  = flip[index].own_term;
    end
  end

  // Pick the leader of each syndrome queue port
  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      for (int port = 0; port < SYN_NEW_MAX; port++) begin
        for (int index = 0; index < FLIPS; index++) begin
          syn_pick[queue][port][index] = flip[index].leader
              && flip[index].syn_queue == SYN_QUEUE_W'(queue)
              && leader_syn_rank[index] == RANK_W'(port);
        end
      end
    end
  end

  // Pick the backward flips and the forward word of each flip-map queue port
  for (genvar row = 0; row < ROWS; row++) begin : g_fm_row
    for (genvar col = 0; col < FM_COLS; col++) begin : g_fm_col
      for (genvar port = 0; port < FM_NEW_MAX; port++) begin : g_port
        localparam int unsigned BANK = row * FM_COLS + col;

        always_comb begin
          for (int index = 0; index < FLIPS; index++) begin
            fm_pick[BANK][port][index] = flip[index].eligible && flip[index].backward
                && flip[index].fm_row == FM_ROW_W'(row) && flip[index].fm_col == FM_COL_W'(col)
                && fm_rank[index] == RANK_W'(port);
          end
          word_pick[BANK][port] = (row / PAIRS == int'(parity))
              && word_valid[row%PAIRS][col]
              && word_rank[row%PAIRS][col] == RANK_W'(port);
        end
      end
    end
  end

  // Split out the fields that the port selections carry
  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      flip_leader[index]   = flip[index].leader;
      flip_syn_word[index] = flip[index].syn_word;
      flip_value[index]    = flip[index].value;
      flip_fm_addr[index]  = flip[index].fm_addr;
      flip_odd_row[index]  = flip[index].odd_row;
    end
  end

  // Route the syndrome groups to their queue ports
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_syn_route
    for (genvar port = 0; port < SYN_NEW_MAX; port++) begin : g_port
      acf_accept_syn_mux #(
          .FLIPS(FLIPS)
      ) u_syn_mux (
          .pick       (syn_pick[queue][port]),
          .word       (flip_syn_word),
          .value      (flip_value),
          .group      (syn_group[queue][port]),
          .group_value(syn_value[queue][port])
      );
    end
  end

  // Route the flip-map groups to their queue ports
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_fm_route
    for (genvar port = 0; port < FM_NEW_MAX; port++) begin : g_port
      acf_accept_fm_mux #(
          .FLIPS(FLIPS)
      ) u_fm_mux (
          .pick        (fm_pick[bank][port]),
          .leader      (flip_leader),
          .addr        (flip_fm_addr),
          .odd_row     (flip_odd_row),
          .word_pick   (word_pick[bank][port]),
          .forward_addr(group_rank_forward_addr_q1),
          .group       (fm_group[bank][port])
      );
    end
  end

  // Mark the forward words that keep room for closing groups
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = 0; port < FM_NEW_MAX; port++) begin
        fm_group_kept[bank][port] = fm_group[bank][port];
        fm_group_kept[bank][port].keep = fm_group[bank][port].forward && group_rank_closing_q1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_accept_valid_q2 <= 1'b0;
    end else if (flush_q) begin
      rank_accept_valid_q2 <= 1'b0;
    end else begin
      rank_accept_valid_q2 <= group_rank_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_rank_valid_q1) begin
      rank_accept_flip_q2  <= flip_rank;
      rank_accept_syn_q2   <= syn_group;
      rank_accept_value_q2 <= syn_value;
      rank_accept_fm_q2    <= fm_group_kept;
      rank_accept_cs_q2    <= cs_cand;
    end
  end

endmodule
