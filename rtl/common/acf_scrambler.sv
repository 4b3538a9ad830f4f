// Frame keystream generator

module acf_scrambler
  import acf_pkg::*;
  import acf_overhead_pkg::*;
#(
    parameter int unsigned WORDS = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    srst,
    input  logic [       WORDS-1:0] word_valid,
    input  logic                    word_start,
    output logic [WORDS*INFO_W-1:0] keystream_q1
);

  localparam int unsigned STREAM_W = WORDS * INFO_W;
  localparam scrambler_state_t START_STATE = scrambler_start_state();
  localparam scrambler_masks_t KEYSTREAM_MASKS = scrambler_masks();

  scrambler_state_t                state_q;
  scrambler_state_t                word_state;
  scrambler_state_t                next_state;
  logic             [STREAM_W-1:0] keystream;

  // Select the state of the first word
  assign word_state = word_start ? START_STATE : state_q;

  // Expand the keystream of every word of the cycle
  always_comb begin
    for (int j = 0; j < STREAM_W; j++) begin
      keystream[j] = ^(word_state & KEYSTREAM_MASKS[j]);
    end
  end

  // Take the next state from the tail of the last valid word. A later word is
  // only valid together with the ones before it.
  always_comb begin
    next_state = '0;
    for (int w = 0; w < WORDS; w++) begin
      if (w == 0 || word_valid[w]) begin
        for (int i = 0; i < LFSR_W; i++) begin
          next_state[i] = keystream[w*INFO_W+INFO_W-1-i];
        end
      end
    end
  end

  // Advance once a cycle with a valid first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= START_STATE;
    end else if (srst) begin
      state_q <= START_STATE;
    end else if (word_valid[0]) begin
      state_q <= next_state;
    end
  end

  // Register the keystream
  always_ff @(posedge clk) begin
    if (word_valid[0]) begin
      keystream_q1 <= keystream;
    end
  end

endmodule
