// Closing store

module acf_close_store
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
#(
    parameter  int unsigned DEPTH   = CS_DEPTH,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = INDEX_W + 1
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         store_flush,
    input  close_event_t                                                 sched_window_close,
    input  cs_port_t     [     DEPTH-1:0]                                upd_window_cs_port,
    // Only the flip-map coordinates of the read are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  out_read_t                                                    store_read,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [   COUNT_W-1:0]                                window_upd_cs_free,
    output logic         [CW_PER_SET-1:0]                                window_upd_cs_rows,
    output set_event_t                                                   window_upd_cs_set,
    output logic         [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] store_flips_q1
);

  typedef logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] flips_t;

  // The bit decode covers a segment and the XOR tree halves the entries
  if (FM_SEG_W != (1 << FM_SEG_BIT_W) || DEPTH < 2 || DEPTH != (1 << INDEX_W)) begin : g_shape_check
    $error("acf_close_store expects a segment of 2^FM_SEG_BIT_W bits and 2^INDEX_W entries");
  end

  // XOR the bits of all entries in a balanced tree
  function automatic flips_t xor_entries(input flips_t [DEPTH-1:0] terms);
    flips_t [DEPTH-1:0] level;
    level = terms;
    for (int width = DEPTH / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        level[index] = level[2*index] ^ level[2*index+1];
      end
    end
    return level[0];
  endfunction

  cs_port_t [DEPTH-1:0] entry_q;
  logic [DEPTH-1:0][COUNT_W-1:0] free_below;
  logic [DEPTH-1:0][PAIR_SLOTS-1:0] hit;
  out_pair_t [PAIR_SLOTS-1:0] read_pair;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_COL_W-1:0] segment_col;
  logic [DEPTH-1:0][FM_SEG_W-1:0] bit_mask;
  flips_t [DEPTH-1:0] entry_flips;
  flips_t flips;
  logic snapshot_q;
  logic [SET_SEL_W-1:0] closing_slot_q;
  logic [DEPTH-1:0][CW_PER_SET-1:0] row_mask;
  logic [CW_PER_SET-1:0] rows;

  assign read_pair[0] = store_read.first;
  assign read_pair[1] = store_read.second;

  // Count the free entries, in all and below each entry
  always_comb begin
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      free_below[entry] = count;
      count = count + COUNT_W'(!entry_q[entry].valid);
    end
    window_upd_cs_free = count;
  end

  // Match the entries with the row pairs read in this cycle
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
        hit[entry][slot] = entry_q[entry].valid && store_read.valid
            && (slot == 0 || store_read.second.valid)
            && entry_q[entry].addr == read_pair[slot].addr
            && entry_q[entry].row == read_pair[slot].row;
      end
    end
  end

  // Find the bank column of every segment read
  always_comb begin
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
        segment_col[slot][segment] = fm_col(FM_COL_W'(segment), read_pair[slot].rotate);
      end
    end
  end

  // Decode the bit and the block row of each entry
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    acf_onehot_decode #(
        .INDEX_W(FM_SEG_BIT_W),
        .WIDTH  (FM_SEG_W)
    ) u_bit_decode (
        .index (entry_q[entry].bit_index),
        .onehot(bit_mask[entry])
    );

    acf_onehot_decode #(
        .INDEX_W(CW_IDX_W),
        .WIDTH  (CW_PER_SET)
    ) u_row_decode (
        .index (entry_q[entry].block_row),
        .onehot(row_mask[entry])
    );
  end

  // Mask each entry's bit into the segment of its column
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
        for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
          entry_flips[entry][slot][segment] = bit_mask[entry] & {FM_SEG_W{
              hit[entry][slot] && segment_col[slot][segment] == entry_q[entry].col
          }};
        end
      end
    end
  end

  assign flips = xor_entries(entry_flips);

  always_ff @(posedge clk) begin
    if (store_read.valid) begin
      store_flips_q1 <= flips;
    end
  end

  // Mark the rows of the closing block that hold stored flips, before any of them is read
  always_comb begin
    rows = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (entry_q[entry].valid && entry_q[entry].block_slot == closing_slot_q) begin
        rows = rows | row_mask[entry];
      end
    end
  end

  // Take the slot of the last block closed at E_m + 47 and its rows in E_m + 48 for the scan
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q         <= 1'b0;
      closing_slot_q     <= '0;
      window_upd_cs_set  <= '0;
      window_upd_cs_rows <= '0;
    end else if (store_flush) begin
      snapshot_q         <= 1'b0;
      window_upd_cs_set  <= '0;
      window_upd_cs_rows <= '0;
    end else begin
      snapshot_q <= sched_window_close.valid;
      if (sched_window_close.valid) begin
        closing_slot_q <= slot_step(sched_window_close.first, sched_window_close.count - 1'b1);
      end
      if (snapshot_q) begin
        window_upd_cs_set.valid <= 1'b1;
        window_upd_cs_set.index <= closing_slot_q;
        window_upd_cs_rows      <= rows;
      end
    end
  end

  // Free the entries read, then write the stored flip of rank n into the free entry with n free below
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (store_flush) begin
      entry_q <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (hit[entry] != '0) begin
          entry_q[entry].valid <= 1'b0;
        end else if (!entry_q[entry].valid && upd_window_cs_port[free_below[entry][INDEX_W-1:0]].valid) begin
          entry_q[entry] <= upd_window_cs_port[free_below[entry][INDEX_W-1:0]];
        end
      end
    end
  end

endmodule
