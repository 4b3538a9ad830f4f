// Generator write buffers

module acf_gen_buffer
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         sched_core_flush_early,
    // The last-pair flag is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  gen_write_t                                   gen_upd_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [SET_SEL_W-1:0]                  sched_upd_forming_early,
    input  logic        [ SET_MEMS-1:0][  SET_BANKS-1:0] bank_busy,
    output bank_write_t [SET_BANKS-1:0]                  gen_bank_write,
    output logic        [SET_BANKS-1:0][  SET_SEL_W-1:0] gen_bank_mem,
    output logic        [SET_BANKS-1:0][GEN_COUNT_W-1:0] gen_bank_count
);

  localparam int unsigned PAIR_BANK_W = SET_BANK_IDX_W - 1;

  logic flush_q;
  logic [SET_SEL_W-1:0] forming_q;

  // Register the core flush next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

  // Keep a copy of the forming memory next to the banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forming_q <= SET_SEL_W'(1);
    end else begin
      forming_q <= sched_upd_forming_early;
    end
  end

  // Generator words of this cycle go to banks 2k mod 64 and 2k+1 mod 64
  logic [PAIR_BANK_W-1:0] pair_bank;
  logic [SET_BANK_WORD_W-1:0] pair_word;

  assign pair_bank = gen_upd_write.pair[PAIR_BANK_W-1:0];
  assign pair_word = gen_upd_write.pair[WORD_IDX_W-1:PAIR_BANK_W];

  for (genvar bank = 0; bank < SET_BANKS; bank++) begin : g_bank
    gen_entry_t [GEN_FIFO_DEPTH-1:0] entry_q;
    logic [GEN_COUNT_W-1:0] count_q;

    logic incoming;
    gen_entry_t incoming_entry;
    logic head_write;
    logic direct_write;
    logic append;

    // Pick up this bank's word of the pair
    assign incoming = gen_upd_write.valid && pair_bank == PAIR_BANK_W'(bank >> 1) && !flush_q;
    assign incoming_entry.mem = forming_q;
    assign incoming_entry.word = pair_word;
    assign incoming_entry.delta = (bank % 2 == 1) ? gen_upd_write.syn_odd : gen_upd_write.syn_even;

    // Yield the bank to a commit or an own write-back
    assign head_write = (count_q != '0) && !bank_busy[entry_q[0].mem][bank] && !flush_q;
    assign direct_write = incoming && (count_q == '0) && !bank_busy[forming_q][bank];
    assign append = incoming && !direct_write;

    always_comb begin
      gen_bank_write[bank] = '0;
      gen_bank_mem[bank]   = entry_q[0].mem;
      if (head_write) begin
        gen_bank_write[bank].valid = 1'b1;
        gen_bank_write[bank].word  = entry_q[0].word;
        gen_bank_write[bank].delta = entry_q[0].delta;
      end else if (direct_write) begin
        gen_bank_write[bank].valid = 1'b1;
        gen_bank_write[bank].word  = incoming_entry.word;
        gen_bank_write[bank].delta = incoming_entry.delta;
        gen_bank_mem[bank]         = incoming_entry.mem;
      end
    end

    // Track the fill level
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (flush_q) begin
        count_q <= '0;
      end else if (append && !head_write) begin
        count_q <= count_q + 1'b1;
      end else if (head_write && !append) begin
        count_q <= count_q - 1'b1;
      end
    end

    // Shift out the head and place the new word behind the survivors
    always_ff @(posedge clk) begin
      if (head_write) begin
        entry_q[0] <= entry_q[1];
      end
      if (append) begin
        if (count_q == '0 || (count_q == GEN_COUNT_W'(1) && head_write)) begin
          entry_q[0] <= incoming_entry;
        end else begin
          entry_q[1] <= incoming_entry;
        end
      end
    end

    assign gen_bank_count[bank] = count_q;
  end

endmodule
