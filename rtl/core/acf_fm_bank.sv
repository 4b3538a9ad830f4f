// Flip-map bank

module acf_fm_bank
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             bank_flush_early,
    input  fm_port_t        [FM_NEW_MAX-1:0] bank_port,
    input  logic                             bank_clear_early,
    input  logic            [ SET_SEL_W-1:0] bank_clear_slot_early,
    input  logic                             bank_out_read,
    input  logic            [ FM_ADDR_W-1:0] bank_out_addr,
    output fm_queue_state_t                  bank_state,
    output logic                             bank_out_tag,
    output logic            [  FM_SEG_W-1:0] bank_out_forward,
    output logic            [  FM_SEG_W-1:0] bank_ram_rdata,
    output logic                             bank_inflight,
    output logic                             bank_ram_en,
    output logic                             bank_ram_we,
    output logic            [ FM_ADDR_W-1:0] bank_ram_addr
);

  localparam int unsigned OLDER_DEPTH = FM_Q_DEPTH - 1;

  typedef logic [FM_Q_COUNT_W-1:0] count_t;
  typedef logic [FM_Q_IDX_W-1:0] index_t;
  logic flush_q;
  logic clear_q;
  logic [SET_SEL_W-1:0] clear_slot_q;

  // Register the flush and the slot clear next to their loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q      <= 1'b0;
      clear_q      <= 1'b0;
      clear_slot_q <= '0;
    end else begin
      flush_q      <= bank_flush_early;
      clear_q      <= bank_clear_early;
      clear_slot_q <= bank_clear_slot_early;
    end
  end

  // The newest entry sits apart from a ring of the older ones, so a tail merge
  // touches one register and an append moves at most two entries into the ring
  count_t                                  occupancy_q;
  index_t                                  older_head_q;
  logic   [OLDER_DEPTH-1:0][FM_ADDR_W-1:0] older_addr_q;
  logic   [OLDER_DEPTH-1:0][ FM_SEG_W-1:0] older_mask_q;
  logic   [  FM_ADDR_W-1:0]                newest_addr_q;
  logic   [   FM_SEG_W-1:0]                newest_mask_q;
  logic                                    inflight_valid_q;
  logic                                    inflight_held_q;
  logic   [  FM_ADDR_W-1:0]                inflight_addr_q;
  logic   [   FM_SEG_W-1:0]                inflight_mask_q;
  logic   [   FM_WORDS-1:0]                tag_q;
  logic   [   FM_WORDS-1:0]                tag_next;

  count_t                                  older_count;
  logic                                    newest_valid;
  logic                                    pop;
  logic                                    pop_older;
  logic                                    newest_stays;
  logic                                    rmw_write;
  count_t                                  staying;
  logic   [ FM_NEW_MAX-1:0]                port_append;
  logic   [ FM_NEW_MAX-1:0]                port_merge;
  count_t                                  appended;
  logic   [   FM_SEG_W-1:0]                merge_mask;
  logic   [   FM_SEG_W-1:0]                newest_merged;
  logic                                    newest_load;
  logic                                    push_first;
  logic                                    push_second;
  logic   [  FM_ADDR_W-1:0]                first_addr;
  logic   [   FM_SEG_W-1:0]                first_mask;
  index_t                                  older_tail;
  index_t                                  older_after_tail;
  logic   [OLDER_DEPTH-1:0]                write_first;
  logic   [OLDER_DEPTH-1:0]                write_second;
  index_t [OLDER_DEPTH-1:0]                older_age;
  logic   [OLDER_DEPTH-1:0]                older_valid;
  logic                                    head_newest;
  logic   [OLDER_DEPTH-1:0]                head_older;
  logic   [  FM_ADDR_W-1:0]                head_addr;
  logic   [   FM_SEG_W-1:0]                head_mask;
  logic                                    rmw_tag;
  logic                                    ram_merge;
  logic   [   FM_SEG_W-1:0]                rmw_data;
  logic                                    inflight_capture;
  logic                                    inflight_hold;
  logic                                    inflight_match;
  logic   [   FM_SEG_W-1:0]                queued_mask;

  if (FM_NEW_MAX != 2 || OLDER_DEPTH == 0 || OLDER_DEPTH > (1 << FM_Q_IDX_W)) begin : g_shape_check
    $error("acf_fm_bank takes two ports and a ring of older entries that FM_Q_IDX_W can index");
  end

  // Step a ring index, with offsets up to the ring depth
  function automatic index_t older_step(input index_t index, input count_t offset);
    count_t sum;
    sum = count_t'(index) + offset;
    if (sum >= count_t'(OLDER_DEPTH)) sum = sum - count_t'(OLDER_DEPTH);
    return index_t'(sum);
  endfunction

  // Pick the port owner: output read, in-flight write, head read
  always_comb begin
    newest_valid = occupancy_q != '0;
    older_count  = newest_valid ? occupancy_q - count_t'(1) : '0;
    pop          = newest_valid && !inflight_valid_q && !bank_out_read;
    pop_older    = pop && older_count != '0;
    newest_stays = newest_valid && !(pop && older_count == '0);
    rmw_write    = inflight_valid_q && !bank_out_read;
    staying      = occupancy_q - count_t'(pop);
  end

  // Sort the ports into appends and tail merges
  always_comb begin
    appended   = '0;
    merge_mask = '0;
    for (int port = 0; port < FM_NEW_MAX; port++) begin
      port_append[port] = bank_port[port].valid && !bank_port[port].merge;
      port_merge[port]  = bank_port[port].valid && bank_port[port].merge;
      appended          = appended + count_t'(port_append[port]);
      if (port_merge[port]) merge_mask = merge_mask ^ bank_port[port].mask;
    end
    newest_merged = newest_mask_q ^ merge_mask;
    newest_load   = appended != '0 || port_merge != '0;
  end

  // Move the newest entry into the ring when a port appends behind it
  always_comb begin
    push_first       = (newest_stays && appended != '0) || appended == count_t'(2);
    push_second      = newest_stays && appended == count_t'(2);
    first_addr       = newest_stays ? newest_addr_q : bank_port[0].addr;
    first_mask       = newest_stays ? newest_merged : bank_port[0].mask;
    older_tail       = older_step(older_head_q, older_count);
    older_after_tail = older_step(older_tail, count_t'(1));
    for (int e = 0; e < OLDER_DEPTH; e++) begin
      write_first[e]  = push_first && older_tail == index_t'(e);
      write_second[e] = push_second && older_after_tail == index_t'(e);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < OLDER_DEPTH; e++) begin
      if (write_first[e] || write_second[e]) begin
        older_addr_q[e] <= write_first[e] ? first_addr : bank_port[0].addr;
        older_mask_q[e] <= write_first[e] ? first_mask : bank_port[0].mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (appended != '0) begin
      newest_addr_q <= port_append[1] ? bank_port[1].addr : bank_port[0].addr;
    end
    if (newest_load) begin
      if (port_append[1]) newest_mask_q <= bank_port[1].mask;
      else if (port_append[0]) newest_mask_q <= bank_port[0].mask;
      else newest_mask_q <= newest_merged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q  <= '0;
      older_head_q <= '0;
    end else if (flush_q) begin
      occupancy_q  <= '0;
      older_head_q <= '0;
    end else begin
      occupancy_q <= staying + appended;
      if (pop_older) older_head_q <= older_step(older_head_q, count_t'(1));
    end
  end

  // Read the head, the oldest ring entry or else the newest entry
  always_comb begin
    head_newest = older_count == '0;
    head_addr   = head_newest ? newest_addr_q : older_addr_q[older_head_q];
    head_mask   = {FM_SEG_W{head_newest}} & newest_mask_q;
    for (int e = 0; e < OLDER_DEPTH; e++) begin
      head_older[e] = !head_newest && older_head_q == index_t'(e);
      head_mask     = head_mask | ({FM_SEG_W{head_older[e]}} & older_mask_q[e]);
    end
  end

  // Write the in-flight word, or hold it while the output read has the port
  assign rmw_tag   = tag_q[inflight_addr_q];
  assign ram_merge = rmw_tag && !inflight_held_q;
  assign rmw_data  = inflight_mask_q ^ (ram_merge ? bank_ram_rdata : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_valid_q <= 1'b0;
      inflight_held_q  <= 1'b0;
    end else if (flush_q) begin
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

  // The read data lasts only until the next read, so a blocked write keeps the merged word
  assign inflight_capture = inflight_valid_q && !rmw_write && !inflight_held_q;
  assign inflight_hold = !pop && !inflight_capture;

  // Hold the mask through the select rather than an enable, because synthesis
  // maps this form to about a thousand fewer cells
  always_ff @(posedge clk) begin
    if (pop) begin
      inflight_addr_q <= head_addr;
    end
    inflight_mask_q <= ({FM_SEG_W{pop}} & head_mask)
        | ({FM_SEG_W{inflight_capture}} & rmw_data)
        | ({FM_SEG_W{inflight_hold}} & inflight_mask_q);
  end

  // Set tags on writes, clear a block slot
  always_comb begin
    tag_next = tag_q;
    if (rmw_write) tag_next[inflight_addr_q] = 1'b1;
    if (clear_q) tag_next = tag_next & ~SLOT_TAGS[clear_slot_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (flush_q) begin
      tag_q <= '0;
    end else begin
      tag_q <= tag_next;
    end
  end

  // Drive the RAM port
  always_comb begin
    bank_ram_en   = bank_out_read || rmw_write || pop;
    bank_ram_we   = rmw_write;
    bank_ram_addr = head_addr;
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

  // Forward the in-flight mask and every queued mask of the word read.
  // A held in-flight mask already holds the RAM word, so the tag is masked for it.
  always_comb begin
    for (int e = 0; e < OLDER_DEPTH; e++) begin
      older_age[e]   = older_step(index_t'(e), count_t'(OLDER_DEPTH) - count_t'(older_head_q));
      older_valid[e] = count_t'(older_age[e]) < older_count;
    end
    inflight_match = inflight_valid_q && inflight_addr_q == bank_out_addr;
    queued_mask = (newest_valid && newest_addr_q == bank_out_addr) ? newest_mask_q : '0;
    for (int e = 0; e < OLDER_DEPTH; e++) begin
      if (older_valid[e] && older_addr_q[e] == bank_out_addr) begin
        queued_mask = queued_mask ^ older_mask_q[e];
      end
    end
    bank_out_forward = queued_mask ^ (inflight_match ? inflight_mask_q : '0);
    bank_out_tag = tag_q[bank_out_addr] && !(inflight_match && inflight_held_q);
  end

  // Show the queue to acceptance
  always_comb begin
    bank_state.occ       = occupancy_q;
    bank_state.pop       = pop;
    bank_state.tail_addr = newest_addr_q;
  end

  assign bank_inflight = inflight_valid_q;

endmodule
