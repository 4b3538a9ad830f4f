// Receive 1212-to-1280 gearbox

module acf_rx_gearbox
  import acf_pkg::*;
#(
    parameter int unsigned IN_WORDS = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    rx_srst,
    input  rx_info_t                deframer_client_info,
    input  rx_info_t                deframer_client_next_info,
    input  logic     [  CHAN_W-1:0] deframer_client_chan,
    output logic                    gearbox_valid,
    output logic     [CLIENT_W-1:0] gearbox_data,
    output logic     [  CHAN_W-1:0] gearbox_dest,
    output logic                    gearbox_user
);

  // Frame geometry
  localparam int unsigned FIRST_SLOT_WORD = OH_BITS / INFO_W;
  localparam int unsigned FIRST_SLOT_SKIP = OH_BITS - FIRST_SLOT_WORD * INFO_W;
  localparam int unsigned FIRST_SLOT_BITS = INFO_W - FIRST_SLOT_SKIP;
  localparam int unsigned HAVE_W = $clog2(CLIENT_W);
  localparam int unsigned TOTAL_W = $clog2(CLIENT_W + IN_WORDS * INFO_W);
  localparam int unsigned FINE_W = 6;
  localparam int unsigned COARSE_W = HAVE_W - FINE_W;
  localparam int unsigned PAIR_W = IN_WORDS * INFO_W;
  localparam int unsigned FINE_OUT_W = PAIR_W + (1 << FINE_W) - 1;
  localparam int unsigned SPAN_W = 2 * CLIENT_W;

  localparam logic [WORD_IDX_W-1:0] FIRST_WORD = WORD_IDX_W'(FIRST_SLOT_WORD);
  localparam logic [TOTAL_W-1:0] FIRST_BITS = TOTAL_W'(FIRST_SLOT_BITS);
  localparam logic [TOTAL_W-1:0] WORD_BITS = TOTAL_W'(INFO_W);
  localparam logic [TOTAL_W-1:0] SLOT_BITS = TOTAL_W'(CLIENT_W);

  rx_info_t [  IN_WORDS-1:0]              in_info;
  logic     [  IN_WORDS-1:0]              in_valid;
  logic     [  IN_WORDS-1:0]              in_first;
  logic     [  IN_WORDS-1:0]              in_full;
  logic     [  IN_WORDS-1:0]              in_restart;
  logic     [  IN_WORDS-1:0][TOTAL_W-1:0] in_bits;
  logic     [  IN_WORDS-1:0][ INFO_W-1:0] in_payload;
  logic                                   restart;
  logic                                   chan_sample;
  logic     [    PAIR_W-1:0]              pair_payload;
  logic     [    HAVE_W-1:0]              have;
  logic     [   TOTAL_W-1:0]              first_total;
  logic     [   TOTAL_W-1:0]              total_bits;
  logic                                   slot_done;
  logic                                   done_in_first;
  logic                                   any_payload;
  logic     [SLOT_IDX_W-1:0]              slot;
  logic     [    CHAN_W-1:0]              chan_last;

  logic     [    HAVE_W-1:0]              have_q;
  logic     [SLOT_IDX_W-1:0]              slot_q;
  logic     [    CHAN_W-1:0]              chan_last_q;

  // Waive sof, because the word index already marks the frame start
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [  IN_WORDS-1:0]              unused_sof;
  /* verilator lint_on UNUSEDSIGNAL */

  // One row pair a cycle is only for a layout at reduced size
  if (IN_WORDS < 1 || IN_WORDS > 2) begin : g_words_check
    $error("acf_rx_gearbox takes one or two row pairs a cycle");
  end

  assign in_info[0] = deframer_client_info;

  if (IN_WORDS > 1) begin : g_next
    assign in_info[1] = deframer_client_next_info;
  end

  // Classify each row pair of the cycle
  always_comb begin
    for (int w = 0; w < IN_WORDS; w++) begin
      unused_sof[w] = in_info[w].sof;
      in_valid[w]   = in_info[w].valid & in_info[0].valid & ~rx_srst;
      in_first[w]   = in_valid[w] & (in_info[w].word == FIRST_WORD);
      in_full[w]    = in_valid[w] & (in_info[w].word > FIRST_WORD);
      in_restart[w] = in_valid[w] & (in_info[w].word < FIRST_WORD);
      if (in_first[w]) begin
        in_bits[w]    = FIRST_BITS;
        in_payload[w] = in_info[w].info >> FIRST_SLOT_SKIP;
      end else if (in_full[w]) begin
        in_bits[w]    = WORD_BITS;
        in_payload[w] = in_info[w].info;
      end else begin
        in_bits[w]    = '0;
        in_payload[w] = '0;
      end
    end
  end

  // Words 0 to 2 start a frame from nothing, so a slot cut short is lost
  assign restart = |in_restart;
  assign chan_sample = |in_first;
  assign any_payload = |(in_first | in_full);

  // Count the bits held and the slots done
  assign have = restart ? '0 : have_q;
  assign slot = restart ? '0 : slot_q;
  assign first_total = TOTAL_W'(have) + in_bits[0];

  // Place the second payload behind the first
  if (IN_WORDS > 1) begin : g_second
    logic [PAIR_W-1:0] second_placed;

    always_comb begin
      if (in_full[0]) begin
        second_placed = PAIR_W'(in_payload[1]) << INFO_W;
      end else if (in_first[0]) begin
        second_placed = PAIR_W'(in_payload[1]) << FIRST_SLOT_BITS;
      end else begin
        second_placed = PAIR_W'(in_payload[1]);
      end
    end

    assign pair_payload = PAIR_W'(in_payload[0]) | second_placed;
    assign total_bits   = first_total + in_bits[1];
  end else begin : g_single
    assign pair_payload = in_payload[0];
    assign total_bits   = first_total;
  end

  assign slot_done = total_bits >= SLOT_BITS;
  assign done_in_first = first_total >= SLOT_BITS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_q <= '0;
      slot_q <= '0;
    end else if (rx_srst) begin
      have_q <= '0;
      slot_q <= '0;
    end else if (restart || any_payload) begin
      have_q <= slot_done ? HAVE_W'(total_bits - SLOT_BITS) : HAVE_W'(total_bits);
      slot_q <= slot + SLOT_IDX_W'(slot_done);
    end
  end

  // Sample the channelization with the first payload word
  always_comb begin
    chan_last = chan_last_q;
    for (int w = 0; w < IN_WORDS; w++) begin
      if (in_first[w]) begin
        chan_last = CHAN_W'(chan_count(deframer_client_chan) - 3'd1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_last_q <= '0;
    end else if (chan_sample) begin
      chan_last_q <= chan_last;
    end
  end

  // Shift finely by the low bits of the held count
  logic                  payload_q1;
  logic                  clear_q1;
  logic                  done_q1;
  logic [  COARSE_W-1:0] coarse_q1;
  logic [FINE_OUT_W-1:0] fine_q1;
  logic [    CHAN_W-1:0] dest_q1;
  logic                  user_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_q1 <= 1'b0;
      clear_q1   <= 1'b0;
      done_q1    <= 1'b0;
    end else begin
      payload_q1 <= any_payload;
      clear_q1   <= restart | rx_srst;
      done_q1    <= slot_done;
    end
  end

  always_ff @(posedge clk) begin
    if (any_payload) begin
      coarse_q1 <= have[HAVE_W-1:FINE_W];
      fine_q1   <= FINE_OUT_W'(pair_payload) << have[FINE_W-1:0];
    end
    if (slot_done) begin
      dest_q1 <= slot[CHAN_W-1:0] & chan_last;
      user_q1 <= done_in_first ? in_info[0].uncorr : in_info[IN_WORDS-1].uncorr;
    end
  end

  // Shift coarsely and merge with the held bits. At most one slot
  // completes per cycle, so the span never exceeds two client words. The held
  // bits have no reset. Words 0 to 2 of every frame clear them, and word 3
  // never arrives without the words before it.
  logic [  SPAN_W-1:0] word_span;
  logic [  SPAN_W-1:0] slot_span;
  logic [CLIENT_W-1:0] held_q;

  assign word_span = SPAN_W'(fine_q1) << {coarse_q1, FINE_W'(0)};
  assign slot_span = word_span | SPAN_W'(held_q);

  always_ff @(posedge clk) begin
    if (payload_q1) begin
      held_q <= done_q1 ? slot_span[SPAN_W-1:CLIENT_W] : slot_span[CLIENT_W-1:0];
    end else if (clear_q1) begin
      held_q <= '0;
    end
  end

  assign gearbox_valid = done_q1;
  assign gearbox_data  = slot_span[CLIENT_W-1:0];
  assign gearbox_dest  = dest_q1;
  assign gearbox_user  = user_q1;

endmodule
