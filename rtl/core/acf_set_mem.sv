// Set memory

module acf_set_mem
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter int unsigned BANKS = SET_BANKS,
    parameter int unsigned WORDS = SET_BANK_WORDS
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     mem_clear_early,
    input  logic        [ISSUE_IDX_W-1:0]            mem_read_issue,
    output syn_t        [      LANES-1:0]            mem_read_data,
    input  bank_write_t [      BANKS-1:0]            mem_write,
    output logic        [      WORDS-1:0][BANKS-1:0] mem_nonzero
);

  localparam int unsigned BANK_IDX_W = $clog2(BANKS);
  localparam int unsigned QUARTER_W = BANK_IDX_W - LANE_IDX_W;
  localparam int unsigned READ_WORD_W = ISSUE_IDX_W - QUARTER_W;

  // The lanes read a group of adjacent banks, and every word has its index in a bank write
  if (BANKS < 2 * LANES || BANKS != (1 << BANK_IDX_W) || WORDS > (1 << SET_BANK_WORD_W)) begin : g_shape_check
    $error(
        "acf_set_mem expects 2^BANK_IDX_W banks, at least 2 * LANES, and 2^SET_BANK_WORD_W words at most"
    );
  end

  syn_t [BANKS-1:0][WORDS-1:0] word_data_q;
  logic [BANKS-1:0][WORDS-1:0] word_valid_q;
  logic [BANKS-1:0][WORDS-1:0] word_nonzero_q;

  logic [QUARTER_W-1:0] read_quarter;
  logic [READ_WORD_W-1:0] read_word;
  logic clear_q;

  // Register the clear next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= mem_clear_early;
    end
  end

  // Read one word of 16 adjacent banks
  assign read_quarter = mem_read_issue[QUARTER_W-1:0];
  assign read_word = mem_read_issue[ISSUE_IDX_W-1:QUARTER_W];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      mem_read_data[lane] = '0;
      for (int word = 0; word < WORDS; word++) begin
        if (read_word == READ_WORD_W'(word)
            && word_valid_q[{read_quarter, LANE_IDX_W'(lane)}][word]) begin
          mem_read_data[lane] = word_data_q[{read_quarter, LANE_IDX_W'(lane)}][word];
        end
      end
    end
  end

  // XOR-write the data, an invalid word counts as zero
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar word = 0; word < WORDS; word++) begin : g_word
      logic selected;
      syn_t updated;

      assign selected = mem_write[bank].valid && mem_write[bank].word == SET_BANK_WORD_W'(word);
      assign updated = (word_valid_q[bank][word] ? word_data_q[bank][word] : '0)
          ^ mem_write[bank].delta;

      always_ff @(posedge clk) begin
        if (selected) begin
          word_data_q[bank][word] <= updated;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_valid_q[bank][word]   <= 1'b0;
          word_nonzero_q[bank][word] <= 1'b0;
        end else if (clear_q) begin
          word_valid_q[bank][word]   <= 1'b0;
          word_nonzero_q[bank][word] <= 1'b0;
        end else if (selected) begin
          word_valid_q[bank][word]   <= 1'b1;
          word_nonzero_q[bank][word] <= (updated != '0);
        end
      end

      assign mem_nonzero[word][bank] = word_nonzero_q[bank][word];
    end
  end

endmodule
