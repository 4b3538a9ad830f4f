// Acceptance cycle

module acf_accept
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter  int unsigned LANE_COUNT       = LANES,
    parameter  int unsigned QUEUES           = SYN_QUEUES,
    localparam int unsigned FLIPS            = LANE_COUNT * MAX_FLIPS,
    localparam int unsigned BANKS            = LANE_COUNT * FM_COLS,
    localparam int unsigned CHUNK_W          = $clog2(FM_SEG_W / LANE_COUNT),
    localparam int unsigned DEFERRED_COUNT_W = $clog2(LANE_COUNT + 1)
) (
    input  logic                                                      rank_accept_valid_q2,
    input  logic                                                      sched_core_flush,
    input  logic            [         CHUNK_W-1:0]                    accept_chunk,
    input  flip_rank_t      [           FLIPS-1:0]                    rank_accept_flip_q2,
    input  syn_group_t      [          QUEUES-1:0][  SYN_NEW_MAX-1:0] rank_accept_syn_q2,
    input  syn_t            [          QUEUES-1:0][  SYN_NEW_MAX-1:0] rank_accept_value_q2,
    input  fm_group_t       [           BANKS-1:0][   FM_NEW_MAX-1:0] rank_accept_fm_q2,
    input  logic            [          QUEUES-1:0][SYN_Q_COUNT_W-1:0] syn_queue_occ,
    input  fm_queue_state_t [           BANKS-1:0]                    window_upd_fm_state,
    input  cs_cand_t        [        CS_DEPTH-1:0]                    rank_accept_cs_q2,
    input  logic            [      CS_COUNT_W-1:0]                    window_upd_cs_free,
    output logic                                                      accept_valid,
    output logic            [           FLIPS-1:0]                    accept_flip,
    output logic            [      LANE_COUNT-1:0]                    accept_deferred,
    output logic            [DEFERRED_COUNT_W-1:0]                    accept_deferred_count,
    output own_write_t      [      LANE_COUNT-1:0]                    accept_own,
    output syn_port_t       [          QUEUES-1:0][  SYN_NEW_MAX-1:0] accept_syn_port,
    output fm_port_t        [           BANKS-1:0][   FM_NEW_MAX-1:0] upd_window_fm_port,
    output logic            [           FLIPS-1:0]                    accept_stored,
    output cs_port_t        [        CS_DEPTH-1:0]                    upd_window_cs_port
);

  localparam int unsigned PAIRS = LANE_COUNT / 2;
  localparam int unsigned CHUNKS = FM_SEG_W / LANE_COUNT;

  // The lanes come in pairs, and two issue cycles of them fill the flip-map rows
  if (LANE_COUNT < 2 || LANE_COUNT % 2 != 0 || LANE_COUNT > LANES || FM_ROWS != LANES
      || QUEUES > SYN_QUEUES) begin : g_shape_check
    $error("acf_accept expects an even LANE_COUNT up to LANES and at most SYN_QUEUES queues");
  end

  logic valid;
  logic [QUEUES-1:0][SYN_NEW_MAX-1:0] syn_fits;
  logic [BANKS-1:0][FM_NEW_MAX-1:0] fm_merge;
  logic [BANKS-1:0][FM_NEW_MAX-1:0] fm_fits;
  logic [FLIPS-1:0] syn_ok;
  logic [FLIPS-1:0] fm_ok;
  logic [FLIPS-1:0] group_ok;
  logic [PAIRS-1:0][FM_COLS-1:0] word_any;
  logic [PAIRS-1:0][FM_COLS-1:0][FM_SEG_W-1:0] word_mask;
  logic [1:0][CHUNK_W-1:0] chunk;
  logic [PAIRS-1:0][FM_COLS-1:0][2*MAX_FLIPS-1:0] word_passed;
  logic [FLIPS-1:0][FM_SEG_BIT_W-1:0] flip_bit;

  // Drop the ranked groups in the cycle of a flush
  assign valid = rank_accept_valid_q2 && !sched_core_flush;
  assign accept_valid = valid;

  // Compare each rank with the room left once the head has gone
  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      logic pop;
      pop = syn_queue_occ[queue] != '0;
      for (int rank = 0; rank < SYN_NEW_MAX; rank++) begin
        syn_fits[queue][rank] = syn_queue_occ[queue]
            < SYN_Q_COUNT_W'(SYN_Q_DEPTH - rank + int'(pop));
      end
    end
  end

  // Merge into the flip-map tail or compare with the room left, less what a forward word keeps
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      fm_queue_state_t state;
      logic tail;
      logic merged;
      state  = window_upd_fm_state[bank];
      tail   = state.occ > FM_Q_COUNT_W'(state.pop);
      merged = 1'b0;
      for (int rank = 0; rank < FM_NEW_MAX; rank++) begin
        int unsigned keep;
        keep = rank_accept_fm_q2[bank][rank].keep ? FM_KEEP : 0;
        fm_merge[bank][rank] = rank_accept_fm_q2[bank][rank].valid && tail
            && rank_accept_fm_q2[bank][rank].addr == state.tail_addr;
        fm_fits[bank][rank] = fm_merge[bank][rank] || state.occ
            < FM_Q_COUNT_W'(FM_Q_DEPTH - rank + int'(merged) + int'(state.pop) - keep);
        merged = merged | fm_merge[bank][rank];
      end
    end
  end

  // Look up the fit of each flip's groups
  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      syn_ok[index] = rank_accept_flip_q2[index].syn_rank != RANK_OVER
          && syn_fits[rank_accept_flip_q2[index].syn_queue][rank_accept_flip_q2[index].syn_rank[0]];
      fm_ok[index] = rank_accept_flip_q2[index].fm_rank != RANK_OVER
          && fm_fits[rank_accept_flip_q2[index].fm_queue][rank_accept_flip_q2[index].fm_rank[0]];
    end
  end

  // Accept a syndrome group when the flip-map groups of all its flips fit
  always_comb begin
    for (int lead = 0; lead < FLIPS; lead++) begin
      group_ok[lead] = syn_ok[lead];
      for (int index = lead; index < FLIPS; index++) begin
        if (rank_accept_flip_q2[index].eligible && !fm_ok[index]
            && rank_accept_flip_q2[index].lead == FLIP_IDX_W'(lead)) begin
          group_ok[lead] = 1'b0;
        end
      end
    end
    for (int index = 0; index < FLIPS; index++) begin
      accept_flip[index] = valid && rank_accept_flip_q2[index].eligible
          && group_ok[rank_accept_flip_q2[index].lead];
    end
  end

  // Keep the closing flips that were not accepted when the store has room for their rank
  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      accept_stored[index] = valid && rank_accept_flip_q2[index].closing && !accept_flip[index]
          && rank_accept_flip_q2[index].crank < window_upd_cs_free;
    end
    for (int rank = 0; rank < CS_DEPTH; rank++) begin
      upd_window_cs_port[rank] = rank_accept_cs_q2[rank].entry;
      upd_window_cs_port[rank].valid = valid && rank_accept_cs_q2[rank].valid
          && !accept_flip[rank_accept_cs_q2[rank].index]
          && CS_COUNT_W'(rank) < window_upd_cs_free;
    end
  end

  // Write back the accepted, stored and primer flips into the own syndrome
  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      accept_own[lane] = '0;
      accept_deferred[lane] = 1'b0;
      for (int slot = 0; slot < MAX_FLIPS; slot++) begin
        int unsigned index;
        index = lane * MAX_FLIPS + slot;
        if (valid && (rank_accept_flip_q2[index].primer || accept_flip[index]
            || accept_stored[index])) begin
          accept_own[lane].valid = 1'b1;
          accept_own[lane].delta = accept_own[lane].delta ^ rank_accept_flip_q2[index].own_term;
        end
        if (valid && rank_accept_flip_q2[index].eligible && !accept_flip[index]
            && !accept_stored[index]) begin
          accept_deferred[lane] = 1'b1;
        end
      end
    end
  end

  // Count the deferred lanes for the controller
  assign accept_deferred_count = DEFERRED_COUNT_W'(count_ones_64(64'(accept_deferred)));

  // Hand the accepted syndrome groups to their queues
  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      for (int rank = 0; rank < SYN_NEW_MAX; rank++) begin
        syn_group_t group;
        group = rank_accept_syn_q2[queue][rank];
        accept_syn_port[queue][rank].valid = valid && group.valid && accept_flip[group.lead];
        accept_syn_port[queue][rank].word = group.word;
        accept_syn_port[queue][rank].delta = rank_accept_value_q2[queue][rank];
      end
    end
  end

  // Mark the accepted forward flips of each column
  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int col = 0; col < FM_COLS; col++) begin
        for (int slot = 0; slot < 2 * MAX_FLIPS; slot++) begin
          int unsigned index;
          index = 2 * pair * MAX_FLIPS + slot;
          word_passed[pair][col][slot] = accept_flip[index] && rank_accept_flip_q2[index].forward
              && rank_accept_flip_q2[index].fm_col == FM_COL_W'(col);
        end
      end
    end
  end

  // Split out the bit positions of the forward flips
  always_comb begin
    for (int index = 0; index < FLIPS; index++) begin
      flip_bit[index] = rank_accept_flip_q2[index].fm_bit;
    end
  end

  // Build the forward words from the accepted flips
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_word_pair
    for (genvar col = 0; col < FM_COLS; col++) begin : g_word_col
      acf_accept_word_mask u_word_mask (
          .passed   (word_passed[pair][col]),
          .bit_index(flip_bit[2*pair*MAX_FLIPS+:2*MAX_FLIPS]),
          .word_any (word_any[pair][col]),
          .word_mask(word_mask[pair][col])
      );
    end
  end

  // Place a backward group's lanes at the columns of this issue cycle
  assign chunk[0] = accept_chunk;
  assign chunk[1] = accept_chunk + CHUNK_W'(CHUNKS / 2);

  // Hand the accepted flip-map groups to their banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_fm_port
    for (genvar rank = 0; rank < FM_NEW_MAX; rank++) begin : g_rank
      localparam int unsigned PAIR = (bank / FM_COLS) % PAIRS;
      localparam int unsigned COL = bank % FM_COLS;

      acf_accept_fm_port #(
          .LANE_COUNT(LANE_COUNT)
      ) u_fm_port (
          .valid        (valid),
          .merge        (fm_merge[bank][rank]),
          .group        (rank_accept_fm_q2[bank][rank]),
          .lead_accepted(accept_flip[rank_accept_fm_q2[bank][rank].lead]),
          .word_any     (word_any[PAIR][COL]),
          .word_mask    (word_mask[PAIR][COL]),
          .chunk        (chunk),
          .port         (upd_window_fm_port[bank][rank])
      );
    end
  end

endmodule
