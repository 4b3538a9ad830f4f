// Flip-map bank

module acf_fm_bank
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
#(
    parameter logic [FM_ROW_W-1:0] BANK_ROW = '0,
    parameter logic [FM_COL_W-1:0] BANK_COL = '0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              bank_flush,
    input  fm_push_t       [PUSH_RECORDS-1:0] bank_push,
    input  fm_push_t       [PUSH_RECORDS-1:0] bank_push_q1,
    input  logic                              bank_clear,
    input  logic           [   SET_SEL_W-1:0] bank_clear_slot,
    input  logic                              bank_out_read,
    input  logic           [   FM_ADDR_W-1:0] bank_out_addr,
    output fm_queue_view_t                    bank_view,
    output logic                              bank_out_tag,
    output logic           [    FM_SEG_W-1:0] bank_out_forward,
    output logic           [    FM_SEG_W-1:0] bank_ram_rdata,
    output logic                              bank_inflight,
    output logic                              bank_ram_en,
    output logic                              bank_ram_we,
    output logic           [   FM_ADDR_W-1:0] bank_ram_addr
);

  typedef logic [FM_Q_COUNT_W-1:0] count_t;

  count_t                                 occupancy_q;
  logic   [FM_Q_DEPTH-1:0][FM_ADDR_W-1:0] entry_addr_q;
  logic   [FM_Q_DEPTH-1:0][ FM_SEG_W-1:0] entry_mask_q;
  logic                                   pop_q1;
  count_t                                 base_q1;
  logic                                   inflight_valid_q;
  logic                                   inflight_held_q;
  logic   [ FM_ADDR_W-1:0]                inflight_addr_q;
  logic   [  FM_SEG_W-1:0]                inflight_mask_q;
  logic   [  FM_WORDS-1:0]                tag_q;
  logic   [  FM_WORDS-1:0]                tag_next;

  logic                                   pop;
  count_t                                 base;
  count_t                                 occupancy_next;
  logic   [FM_Q_DEPTH-1:0]                new_hit;
  logic   [FM_Q_DEPTH-1:0][FM_ADDR_W-1:0] new_addr;
  logic   [FM_Q_DEPTH-1:0][ FM_SEG_W-1:0] pending;
  logic   [FM_Q_DEPTH-1:0][ FM_SEG_W-1:0] mask_now;
  logic                                   rmw_write;
  logic                                   rmw_tag;
  logic   [  FM_SEG_W-1:0]                rmw_data;
  logic                                   inflight_match;
  logic   [  FM_SEG_W-1:0]                queued_mask;

  // Pick the port owner: output read, in-flight write, head read
  assign pop = (occupancy_q != '0) && !inflight_valid_q && !bank_out_read;
  assign rmw_write = inflight_valid_q && !bank_out_read;
  assign base = occupancy_q - count_t'(pop);

  // Place new entries behind the kept ones
  always_comb begin
    new_hit  = '0;
    new_addr = '0;
    for (int i = 0; i < PUSH_RECORDS; i++) begin
      if (bank_push[i].valid && bank_push[i].row == BANK_ROW && bank_push[i].col == BANK_COL
          && !bank_push[i].merge) begin
        for (int e = 0; e < FM_Q_DEPTH; e++) begin
          if (base + count_t'(bank_push[i].entry) == count_t'(e)) begin
            new_hit[e]  = 1'b1;
            new_addr[e] = new_addr[e] | bank_push[i].addr;
          end
        end
      end
    end
  end

  // Apply the mask bits of the last cycle's pushes.
  // Masks land one cycle after their addresses to keep the one-hot decode off the acceptance path,
  // so every reader of a mask uses mask_now.
  always_comb begin
    pending = '0;
    for (int i = 0; i < PUSH_RECORDS; i++) begin
      if (bank_push_q1[i].valid && bank_push_q1[i].row == BANK_ROW
          && bank_push_q1[i].col == BANK_COL) begin
        for (int e = 0; e < FM_Q_DEPTH; e++) begin
          if ((bank_push_q1[i].merge
               && count_t'(bank_push_q1[i].entry) - count_t'(pop_q1) == count_t'(e))
              || (!bank_push_q1[i].merge
                  && base_q1 + count_t'(bank_push_q1[i].entry) == count_t'(e))) begin
            pending[e][bank_push_q1[i].bit_index] = 1'b1;
          end
        end
      end
    end
    for (int e = 0; e < FM_Q_DEPTH; e++) begin
      mask_now[e] = entry_mask_q[e] ^ pending[e];
    end
  end

  // Update the queue
  always_comb begin
    occupancy_next = base;
    for (int e = 0; e < FM_Q_DEPTH; e++) begin
      if (new_hit[e]) occupancy_next = count_t'(e + 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      pop_q1      <= 1'b0;
      base_q1     <= '0;
    end else if (bank_flush) begin
      occupancy_q <= '0;
      pop_q1      <= 1'b0;
      base_q1     <= '0;
    end else begin
      pop_q1 <= pop;
      base_q1 <= base;
      occupancy_q <= occupancy_next;
    end
  end

  // Shift entries on a pop, new masks start empty
  always_ff @(posedge clk) begin
    for (int e = 0; e < FM_Q_DEPTH; e++) begin
      if (count_t'(e) < base) begin
        if (pop) begin
          entry_addr_q[e] <= entry_addr_q[(e+1)%FM_Q_DEPTH];
          entry_mask_q[e] <= mask_now[(e+1)%FM_Q_DEPTH];
        end else begin
          entry_mask_q[e] <= mask_now[e];
        end
      end else begin
        entry_addr_q[e] <= new_addr[e];
        entry_mask_q[e] <= '0;
      end
    end
  end

  // Write the in-flight word, or hold it while the output read has the port
  assign rmw_tag = tag_q[inflight_addr_q];
  assign rmw_data = inflight_held_q ? inflight_mask_q
      : ((rmw_tag ? bank_ram_rdata : '0) ^ inflight_mask_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_valid_q <= 1'b0;
      inflight_held_q  <= 1'b0;
    end else if (bank_flush) begin
      inflight_valid_q <= 1'b0;
      inflight_held_q  <= 1'b0;
    end else if (pop) begin
      inflight_valid_q <= 1'b1;
      inflight_held_q  <= 1'b0;
    end else if (rmw_write) begin
      inflight_valid_q <= 1'b0;
      inflight_held_q  <= 1'b0;
    end else if (inflight_valid_q) begin
      inflight_held_q <= 1'b1;
    end
  end

  // The read data only lasts until the next read, so a blocked write keeps the merged word.
  always_ff @(posedge clk) begin
    if (pop) begin
      inflight_addr_q <= entry_addr_q[0];
      inflight_mask_q <= mask_now[0];
    end else if (inflight_valid_q && !rmw_write && !inflight_held_q) begin
      inflight_mask_q <= rmw_data;
    end
  end

  // Set tags on writes, clear a block slot
  always_comb begin
    tag_next = tag_q;
    if (rmw_write) tag_next[inflight_addr_q] = 1'b1;
    if (bank_clear) tag_next = tag_next & ~SLOT_TAGS[bank_clear_slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (bank_flush) begin
      tag_q <= '0;
    end else begin
      tag_q <= tag_next;
    end
  end

  // Drive the RAM port
  always_comb begin
    bank_ram_en   = bank_out_read || rmw_write || pop;
    bank_ram_we   = rmw_write;
    bank_ram_addr = entry_addr_q[0];
    if (bank_out_read) bank_ram_addr = bank_out_addr;
    else if (rmw_write) bank_ram_addr = inflight_addr_q;
  end

  acf_ram_sp #(
      .DEPTH(FM_WORDS),
      .WIDTH(FM_SEG_W)
  ) u_ram (
      .clk      (clk),
      .ram_en   (bank_ram_en),
      .ram_we   (bank_ram_we),
      .ram_addr (bank_ram_addr),
      .ram_wdata(rmw_data),
      .ram_rdata(bank_ram_rdata)
  );

  // Forward the in-flight and queued masks to the output read
  always_comb begin
    inflight_match = inflight_valid_q && inflight_addr_q == bank_out_addr;
    queued_mask = '0;
    for (int e = 0; e < FM_Q_DEPTH; e++) begin
      if (count_t'(e) < occupancy_q && entry_addr_q[e] == bank_out_addr) begin
        queued_mask = queued_mask | mask_now[e];
      end
    end
    bank_out_forward = queued_mask ^ (inflight_match ? inflight_mask_q : '0);
    bank_out_tag = tag_q[bank_out_addr] && !(inflight_match && inflight_held_q);
  end

  // Show the queue to acceptance
  always_comb begin
    bank_view.occ  = occupancy_q;
    bank_view.pop  = pop;
    bank_view.addr = entry_addr_q;
  end

  assign bank_inflight = inflight_valid_q;

endmodule
