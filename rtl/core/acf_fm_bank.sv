// Flip-map bank

module acf_fm_bank
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             bank_flush,
    input  fm_port_t        [FM_NEW_MAX-1:0] bank_port,
    input  logic                             bank_clear,
    input  logic            [ SET_SEL_W-1:0] bank_clear_slot,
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

  typedef logic [FM_Q_COUNT_W-1:0] count_t;
  typedef logic [FM_Q_IDX_W-1:0] index_t;

  // The queue is a ring, so an entry never moves between pushes and its pop
  count_t                                 occupancy_q;
  index_t                                 head_q;
  logic   [FM_Q_DEPTH-1:0][FM_ADDR_W-1:0] entry_addr_q;
  logic   [FM_Q_DEPTH-1:0][ FM_SEG_W-1:0] entry_mask_q;
  logic                                   inflight_valid_q;
  logic                                   inflight_held_q;
  logic   [ FM_ADDR_W-1:0]                inflight_addr_q;
  logic   [  FM_SEG_W-1:0]                inflight_mask_q;
  logic   [  FM_WORDS-1:0]                tag_q;
  logic   [  FM_WORDS-1:0]                tag_next;

  logic                                   pop;
  logic                                   rmw_write;
  count_t                                 staying;
  index_t                                 tail;
  index_t                                 append_first;
  index_t                                 append_second;
  logic   [FM_NEW_MAX-1:0]                port_append;
  logic   [FM_NEW_MAX-1:0]                port_merge;
  count_t                                 appended;
  logic   [  FM_SEG_W-1:0]                merge_mask;
  index_t [FM_Q_DEPTH-1:0]                entry_age;
  logic   [FM_Q_DEPTH-1:0]                entry_valid;
  logic   [FM_Q_DEPTH-1:0]                take_first;
  logic   [FM_Q_DEPTH-1:0]                take_second;
  logic   [FM_Q_DEPTH-1:0]                take_merge;
  logic   [FM_Q_DEPTH-1:0]                entry_load;
  logic                                   rmw_tag;
  logic   [  FM_SEG_W-1:0]                rmw_data;
  logic                                   inflight_match;
  logic   [  FM_SEG_W-1:0]                queued_mask;

  if (FM_NEW_MAX != 2 || FM_Q_DEPTH != (1 << FM_Q_IDX_W)) begin : g_shape_check
    $error("acf_fm_bank takes two ports into a ring of a power-of-two depth");
  end

  // Pick the port owner: output read, in-flight write, head read
  assign pop = (occupancy_q != '0) && !inflight_valid_q && !bank_out_read;
  assign rmw_write = inflight_valid_q && !bank_out_read;
  assign staying = occupancy_q - count_t'(pop);

  // Locate the tail and the free slots behind it
  always_comb begin
    appended   = '0;
    merge_mask = '0;
    for (int port = 0; port < FM_NEW_MAX; port++) begin
      port_append[port] = bank_port[port].valid && !bank_port[port].merge;
      port_merge[port]  = bank_port[port].valid && bank_port[port].merge;
      appended          = appended + count_t'(port_append[port]);
      if (port_merge[port]) merge_mask = merge_mask ^ bank_port[port].mask;
    end
    tail          = head_q + index_t'(occupancy_q) - index_t'(1);
    append_first  = head_q + index_t'(occupancy_q);
    append_second = append_first + index_t'(port_append[0]);
  end

  // Give each slot one source: a port, or itself with the merged masks
  always_comb begin
    for (int e = 0; e < FM_Q_DEPTH; e++) begin
      entry_age[e]   = index_t'(e) - head_q;
      entry_valid[e] = {1'b0, entry_age[e]} < occupancy_q;
      take_first[e]  = port_append[0] && append_first == index_t'(e);
      take_second[e] = port_append[1] && append_second == index_t'(e);
      take_merge[e]  = (port_merge != '0) && staying != '0 && tail == index_t'(e);
      entry_load[e]  = take_first[e] || take_second[e] || take_merge[e];
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < FM_Q_DEPTH; e++) begin
      if (take_first[e] || take_second[e]) begin
        entry_addr_q[e] <= take_first[e] ? bank_port[0].addr : bank_port[1].addr;
      end
      if (entry_load[e]) begin
        if (take_first[e]) entry_mask_q[e] <= bank_port[0].mask;
        else if (take_second[e]) entry_mask_q[e] <= bank_port[1].mask;
        else entry_mask_q[e] <= entry_mask_q[e] ^ merge_mask;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      head_q      <= '0;
    end else if (bank_flush) begin
      occupancy_q <= '0;
      head_q      <= '0;
    end else begin
      occupancy_q <= staying + appended;
      head_q      <= head_q + index_t'(pop);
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

  // The read data lasts only until the next read, so a blocked write keeps the merged word
  always_ff @(posedge clk) begin
    if (pop) begin
      inflight_addr_q <= entry_addr_q[head_q];
      inflight_mask_q <= entry_mask_q[head_q];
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
    bank_ram_addr = entry_addr_q[head_q];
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
    inflight_match = inflight_valid_q && inflight_addr_q == bank_out_addr;
    queued_mask = '0;
    for (int e = 0; e < FM_Q_DEPTH; e++) begin
      if (entry_valid[e] && entry_addr_q[e] == bank_out_addr) begin
        queued_mask = queued_mask ^ entry_mask_q[e];
      end
    end
    bank_out_forward = queued_mask ^ (inflight_match ? inflight_mask_q : '0);
    bank_out_tag = tag_q[bank_out_addr] && !(inflight_match && inflight_held_q);
  end

  // Show the queue to acceptance
  always_comb begin
    bank_state.occ       = occupancy_q;
    bank_state.pop       = pop;
    bank_state.tail_addr = entry_addr_q[tail];
  end

  assign bank_inflight = inflight_valid_q;

endmodule
