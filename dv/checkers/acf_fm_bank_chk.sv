// Flip-map bank checker

module acf_fm_bank_chk
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
#(
    // One watched word at watch_addr, or every word of the bank
    parameter bit          WATCH_ALL = 1'b1,
    // Mask bits compared, from bit 0
    parameter int unsigned CHECK_W   = FM_SEG_W
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             bank_flush,
    input fm_port_t        [FM_NEW_MAX-1:0] bank_port,
    input logic                             bank_clear,
    input logic            [ SET_SEL_W-1:0] bank_clear_slot,
    input logic                             bank_out_read,
    input logic            [ FM_ADDR_W-1:0] bank_out_addr,
    input fm_queue_state_t                  bank_state,
    input logic                             bank_out_tag,
    input logic            [  FM_SEG_W-1:0] bank_out_forward,
    input logic            [  FM_SEG_W-1:0] bank_ram_rdata,
    input logic                             bank_inflight,
    input logic                             bank_ram_en,
    input logic                             bank_ram_we,
    input logic            [ FM_ADDR_W-1:0] bank_ram_addr,
    input logic            [ FM_ADDR_W-1:0] watch_addr
);

  localparam int unsigned SHADOW_WORDS = WATCH_ALL ? FM_WORDS : 1;
  localparam int unsigned POS_W = $clog2(FM_Q_DEPTH);

  typedef logic [CHECK_W-1:0] bits_t;

  typedef logic [FM_ADDR_W-1:0] addr_t;

  addr_t [FM_Q_DEPTH-1:0] model_q;
  logic [FM_Q_COUNT_W-1:0] count_q;
  logic inflight_valid_q;
  addr_t inflight_q;
  bits_t shadow_q[SHADOW_WORDS];
  logic read_q1;
  logic tag_q1;
  bits_t forward_q1;
  bits_t expected_q1;

  logic model_pop;
  logic model_write;
  logic [FM_Q_COUNT_W-1:0] kept;
  logic [FM_Q_COUNT_W-1:0] appends;
  logic has_tail;
  addr_t tail;
  addr_t [FM_Q_DEPTH-1:0] model_next;
  logic [FM_NEW_MAX-1:0] port_last;
  bits_t [FM_NEW_MAX-1:0] port_sum;
  logic [FM_Q_COUNT_W-1:0] count_next;
  logic fits;
  logic merges_ok;
  logic addrs_ok;
  logic clear_ok;
  logic watched_read;
  logic [FM_ADDR_W-1:0] expected_ram_addr;
  logic port_ok;
  logic occ_ok;
  logic tail_ok;
  logic flips_ok;

  // Pick the watched shadow word of an address
  function automatic logic watched(input logic [FM_ADDR_W-1:0] addr,
                                   input logic [FM_ADDR_W-1:0] watch);
    return WATCH_ALL ? int'(addr) < FM_WORDS : addr == watch;
  endfunction

  function automatic int shadow_index(input logic [FM_ADDR_W-1:0] addr);
    return WATCH_ALL ? int'(addr) : 0;
  endfunction

  // Find the words of a block slot by the address rule, not by the bank's tag table
  function automatic logic in_slot(input logic [SET_SEL_W-1:0] slot,
                                   input logic [FM_ADDR_W-1:0] addr);
    return int'(slot) < BLOCK_SLOTS && int'(addr) >= int'(slot) * FM_WORDS_PER_BLOCK
        && int'(addr) < (int'(slot) + 1) * FM_WORDS_PER_BLOCK;
  endfunction

  // Apply the port rule to the reference queue
  assign model_pop = count_q != '0 && !inflight_valid_q && !bank_out_read;
  assign model_write = inflight_valid_q && !bank_out_read;
  assign kept = count_q - FM_Q_COUNT_W'(model_pop);
  assign has_tail = kept != '0;
  assign tail = model_q[POS_W'(count_q-1'b1)];

  // Check merges against the tail, then append in port order
  always_comb begin
    model_next = model_q;
    if (model_pop) begin
      for (int position = 0; position < FM_Q_DEPTH - 1; position++) begin
        model_next[position] = model_q[position+1];
      end
    end
    appends = '0;
    merges_ok = 1'b1;
    addrs_ok = 1'b1;
    for (int port = 0; port < FM_NEW_MAX; port++) begin
      if (bank_port[port].valid && int'(bank_port[port].addr) >= FM_WORDS) addrs_ok = 1'b0;
      if (bank_port[port].valid && bank_port[port].merge) begin
        if (!has_tail || bank_port[port].addr != tail) merges_ok = 1'b0;
      end
    end
    count_next = kept;
    for (int port = 0; port < FM_NEW_MAX; port++) begin
      if (bank_port[port].valid && !bank_port[port].merge) begin
        appends = appends + 1'b1;
        if (count_next < FM_Q_COUNT_W'(FM_Q_DEPTH)) begin
          model_next[POS_W'(count_next)] = bank_port[port].addr;
          count_next = count_next + 1'b1;
        end
      end
    end
    if (bank_out_read && int'(bank_out_addr) >= FM_WORDS) addrs_ok = 1'b0;
    if (bank_clear && int'(bank_clear_slot) >= BLOCK_SLOTS) addrs_ok = 1'b0;
  end

  assign fits = FM_Q_COUNT_W'(kept + appends) <= FM_Q_COUNT_W'(FM_Q_DEPTH);

  // A cleared slot has nothing pending and takes no group in the same cycle
  always_comb begin
    clear_ok = 1'b1;
    if (bank_clear) begin
      for (int position = 0; position < FM_Q_DEPTH; position++) begin
        if (FM_Q_COUNT_W'(position) < count_q && in_slot(bank_clear_slot, model_q[position])) begin
          clear_ok = 1'b0;
        end
      end
      if (inflight_valid_q && in_slot(bank_clear_slot, inflight_q)) clear_ok = 1'b0;
      for (int port = 0; port < FM_NEW_MAX; port++) begin
        if (bank_port[port].valid && in_slot(bank_clear_slot, bank_port[port].addr)) clear_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q          <= '0;
      model_q          <= '0;
      inflight_valid_q <= 1'b0;
      inflight_q       <= '0;
    end else if (bank_flush) begin
      count_q          <= '0;
      inflight_valid_q <= 1'b0;
    end else begin
      count_q <= count_next;
      model_q <= model_next;
      if (model_pop) begin
        inflight_valid_q <= 1'b1;
        inflight_q       <= model_q[0];
      end else if (model_write) begin
        inflight_valid_q <= 1'b0;
      end
    end
  end

  // Sum the ports of one address into the last of them
  always_comb begin
    for (int port = 0; port < FM_NEW_MAX; port++) begin
      port_sum[port]  = bits_t'(bank_port[port].mask);
      port_last[port] = bank_port[port].valid;
      for (int other = 0; other < FM_NEW_MAX; other++) begin
        if (bank_port[other].valid && bank_port[other].addr == bank_port[port].addr) begin
          if (other < port) port_sum[port] = port_sum[port] ^ bits_t'(bank_port[other].mask);
          if (other > port) port_last[port] = 1'b0;
        end
      end
    end
  end

  // Accumulate every accepted mask of a watched word, and forget a cleared word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int word = 0; word < SHADOW_WORDS; word++) shadow_q[word] <= '0;
    end else if (bank_flush) begin
      for (int word = 0; word < SHADOW_WORDS; word++) shadow_q[word] <= '0;
    end else begin
      if (bank_clear) begin
        for (int word = 0; word < SHADOW_WORDS; word++) begin
          if (in_slot(bank_clear_slot, WATCH_ALL ? FM_ADDR_W'(word) : watch_addr)) begin
            shadow_q[word] <= '0;
          end
        end
      end
      for (int port = 0; port < FM_NEW_MAX; port++) begin
        if (port_last[port] && watched(bank_port[port].addr, watch_addr)) begin
          shadow_q[shadow_index(bank_port[port].addr)] <=
              shadow_q[shadow_index(bank_port[port].addr)] ^ port_sum[port];
        end
      end
    end
  end

  // Keep the output read's tag and forwarded mask for the RAM word
  assign watched_read = bank_out_read && watched(bank_out_addr, watch_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q1 <= 1'b0;
    end else begin
      read_q1 <= watched_read && !bank_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (watched_read) begin
      tag_q1      <= bank_out_tag;
      forward_q1  <= bits_t'(bank_out_forward);
      expected_q1 <= shadow_q[shadow_index(bank_out_addr)];
    end
  end

  // Compare the port owner, the queue state and the merged word
  always_comb begin
    expected_ram_addr = model_q[0];
    if (bank_out_read) expected_ram_addr = bank_out_addr;
    else if (inflight_valid_q) expected_ram_addr = inflight_q;
  end

  assign port_ok = bank_ram_en == (bank_out_read || inflight_valid_q || count_q != '0)
      && bank_ram_we == model_write
      && (!bank_ram_en || bank_ram_addr == expected_ram_addr);
  assign occ_ok = bank_state.occ == count_q && bank_state.pop == model_pop
      && bank_inflight == inflight_valid_q;
  assign tail_ok = count_q == '0 || bank_state.tail_addr == tail;
  assign flips_ok = !read_q1
      || ((tag_q1 ? bits_t'(bank_ram_rdata) : '0) ^ forward_q1) == expected_q1;

`ifdef FORMAL
  logic past_reset_q = 1'b0;
  always_ff @(posedge clk) past_reset_q <= 1'b1;
  always_comb if (!past_reset_q) assume (!rst_n);
  always_comb if (rst_n && !bank_flush) assume (fits && merges_ok && addrs_ok && clear_ok);
  always_comb if (rst_n && past_reset_q && !bank_flush) assert (port_ok);
  always_comb if (rst_n && past_reset_q) assert (occ_ok);
  always_comb if (rst_n && past_reset_q) assert (tail_ok);
  always_comb if (rst_n && past_reset_q) assert (bank_state.occ <= FM_Q_COUNT_W'(FM_Q_DEPTH));
  always_comb if (rst_n && past_reset_q) assert (flips_ok);
`else
  // Acceptance offers only groups that fit, merge into the tail and keep a cleared slot idle
  a_fits: assert property (@(posedge clk) disable iff (!rst_n) !bank_flush |-> fits);
  a_merge: assert property (@(posedge clk) disable iff (!rst_n) !bank_flush |-> merges_ok);
  a_addr: assert property (@(posedge clk) disable iff (!rst_n) !bank_flush |-> addrs_ok);
  a_clear: assert property (@(posedge clk) disable iff (!rst_n) !bank_flush |-> clear_ok);
  // The port goes to the output read, the in-flight write and the head read in that order
  a_port: assert property (@(posedge clk) disable iff (!rst_n) !bank_flush |-> port_ok);
  a_occ: assert property (@(posedge clk) disable iff (!rst_n) occ_ok);
  a_tail: assert property (@(posedge clk) disable iff (!rst_n) tail_ok);
  a_depth: assert property (@(posedge clk) disable iff (!rst_n)
      bank_state.occ <= FM_Q_COUNT_W'(FM_Q_DEPTH));
  // The read word holds every accepted mask of its address exactly once
  a_flips: assert property (@(posedge clk) disable iff (!rst_n) flips_ok);
`endif

endmodule
