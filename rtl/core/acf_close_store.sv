// Closing store

module acf_close_store
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         store_flush,
    input  close_event_t                                                 sched_window_close,
    input  cs_port_t     [  CS_DEPTH-1:0]                                upd_window_cs_port,
    // Only the flip-map coordinates of the read are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  out_read_t                                                    store_read,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [CS_COUNT_W-1:0]                                window_upd_cs_free,
    output logic         [CW_PER_SET-1:0]                                window_upd_cs_rows,
    output set_event_t                                                   window_upd_cs_set,
    output logic         [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] store_flips_q1
);

  cs_port_t [CS_DEPTH-1:0] entry_q;
  logic [CS_DEPTH-1:0][CS_COUNT_W-1:0] free_below;
  logic [CS_DEPTH-1:0][PAIR_SLOTS-1:0] hit;
  out_pair_t [PAIR_SLOTS-1:0] read_pair;
  logic [PAIR_SLOTS-1:0][FM_SEGMENTS-1:0][FM_SEG_W-1:0] flips;
  logic snapshot_q;
  logic [SET_SEL_W-1:0] closing_slot_q;
  logic [CW_PER_SET-1:0] rows;

  assign read_pair[0] = store_read.first;
  assign read_pair[1] = store_read.second;

  // Count the free entries, in all and below each entry
  always_comb begin
    logic [CS_COUNT_W-1:0] count;
    count = '0;
    for (int entry = 0; entry < CS_DEPTH; entry++) begin
      free_below[entry] = count;
      count = count + CS_COUNT_W'(!entry_q[entry].valid);
    end
    window_upd_cs_free = count;
  end

  // Match the entries with the row pairs read in this cycle
  always_comb begin
    for (int entry = 0; entry < CS_DEPTH; entry++) begin
      for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
        hit[entry][slot] = entry_q[entry].valid && store_read.valid
            && (slot == 0 || store_read.second.valid)
            && entry_q[entry].addr == read_pair[slot].addr
            && entry_q[entry].row == read_pair[slot].row;
      end
    end
  end

  // Place the bits of the matching entries in their segments
  always_comb begin
    flips = '0;
    for (int entry = 0; entry < CS_DEPTH; entry++) begin
      for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
        for (int segment = 0; segment < FM_SEGMENTS; segment++) begin
          if (hit[entry][slot] && fm_col(
                  FM_COL_W'(segment), read_pair[slot].rotate
              ) == entry_q[entry].col) begin
            flips[slot][segment][entry_q[entry].bit_index] =
                !flips[slot][segment][entry_q[entry].bit_index];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    store_flips_q1 <= flips;
  end

  // Mark the rows of the closing block that hold stored flips, before any of them is read
  always_comb begin
    rows = '0;
    for (int entry = 0; entry < CS_DEPTH; entry++) begin
      if (entry_q[entry].valid
          && int'(entry_q[entry].addr) / FM_WORDS_PER_BLOCK == int'(closing_slot_q)) begin
        rows[entry_q[entry].block_row] = 1'b1;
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
      for (int entry = 0; entry < CS_DEPTH; entry++) begin
        if (hit[entry] != '0) begin
          entry_q[entry].valid <= 1'b0;
        end else if (!entry_q[entry].valid && upd_window_cs_port[free_below[entry][CS_IDX_W-1:0]].valid) begin
          entry_q[entry] <= upd_window_cs_port[free_below[entry][CS_IDX_W-1:0]];
        end
      end
    end
  end

endmodule
