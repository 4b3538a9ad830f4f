// Set memory write routing

module acf_set_write
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter int unsigned MEMS  = SET_MEMS,
    parameter int unsigned BANKS = SET_BANKS
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         sched_core_flush_early,
    input  logic                                         rank_accept_valid_q2,
    input  logic        [ISSUE_IDX_W-1:0]                accept_issue,
    input  own_write_t  [      LANES-1:0]                accept_own,
    input  logic        [  SET_SEL_W-1:0]                slot_decoded,
    input  logic        [  SET_SEL_W-1:0]                slot_forward,
    input  logic        [  SET_SEL_W-1:0]                slot_backward,
    input  bank_write_t [            1:0][    BANKS-1:0] queue_commit,
    input  bank_write_t [      BANKS-1:0]                gen_bank_write,
    input  logic        [      BANKS-1:0][SET_SEL_W-1:0] gen_bank_mem,
    output logic        [       MEMS-1:0][    BANKS-1:0] own_hit,
    output logic        [       MEMS-1:0][    BANKS-1:0] forward_hit,
    output logic        [       MEMS-1:0][    BANKS-1:0] backward_hit,
    output logic        [       MEMS-1:0][    BANKS-1:0] bank_busy,
    output bank_write_t [       MEMS-1:0][    BANKS-1:0] mem_write
);

  localparam int unsigned BANK_IDX_W = $clog2(BANKS);
  localparam int unsigned QUARTER_W = BANK_IDX_W - LANE_IDX_W;

  // The lanes write a group of adjacent banks, and every memory has a select value
  if (BANKS < 2 * LANES || BANKS != (1 << BANK_IDX_W) || MEMS > (1 << SET_SEL_W)) begin : g_shape_check
    $error(
        "acf_set_write expects 2^BANK_IDX_W banks, at least 2 * LANES, and 2^SET_SEL_W memories at most"
    );
  end

  logic [LANES-1:0] own_valid_q1;
  syn_t [LANES-1:0] own_delta_q1;
  logic [ISSUE_IDX_W-1:0] own_issue_q1;
  bank_write_t [BANKS-1:0] own_bank_write;
  logic flush_q;
  logic accept_valid;

  // Register the core flush next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

  // Drop the accepted groups in the cycle of a flush
  assign accept_valid = rank_accept_valid_q2 && !flush_q;

  // Hold the own write-backs for a cycle, so that every set memory write and
  // the generator's yield come from registers. No lane reads the decoded set's
  // word in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q1 <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        own_valid_q1[lane] <= accept_valid && accept_own[lane].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      own_issue_q1 <= accept_issue;
      for (int lane = 0; lane < LANES; lane++) begin
        own_delta_q1[lane] <= accept_own[lane].delta;
      end
    end
  end

  // Spread the lanes over the banks of their issue cycle
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      own_bank_write[bank].valid = own_valid_q1[bank%LANES] && !flush_q
          && QUARTER_W'(bank / LANES) == own_issue_q1[QUARTER_W-1:0];
      own_bank_write[bank].word = SET_BANK_WORD_W'(own_issue_q1[ISSUE_IDX_W-1:QUARTER_W]);
      own_bank_write[bank].delta = own_delta_q1[bank%LANES];
    end
  end

  // Route each bank write by the role of its memory
  always_comb begin
    for (int mem = 0; mem < MEMS; mem++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        own_hit[mem][bank] = own_bank_write[bank].valid && slot_decoded == SET_SEL_W'(mem);
        forward_hit[mem][bank] = queue_commit[1][bank].valid && slot_forward == SET_SEL_W'(mem);
        backward_hit[mem][bank] = queue_commit[0][bank].valid && slot_backward == SET_SEL_W'(mem);
      end
    end
  end

  assign bank_busy = own_hit | forward_hit | backward_hit;

  always_comb begin
    for (int mem = 0; mem < MEMS; mem++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (own_hit[mem][bank]) begin
          mem_write[mem][bank] = own_bank_write[bank];
        end else if (forward_hit[mem][bank]) begin
          mem_write[mem][bank] = queue_commit[1][bank];
        end else if (backward_hit[mem][bank]) begin
          mem_write[mem][bank] = queue_commit[0][bank];
        end else if (gen_bank_write[bank].valid && gen_bank_mem[bank] == SET_SEL_W'(mem)) begin
          mem_write[mem][bank] = gen_bank_write[bank];
        end else begin
          mem_write[mem][bank] = '0;
        end
      end
    end
  end

endmodule
