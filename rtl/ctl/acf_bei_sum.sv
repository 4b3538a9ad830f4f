// Transmitted BEI sum

module acf_bei_sum
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      tx_reset,
    input  logic                      uncorr_valid,
    input  logic [UNCORR_COUNT_W-1:0] uncorr_count,
    input  logic                      bei_take,
    input  logic                      prbs_gen_en,
    input  logic                      line_loopback,
    output logic [      OH_BEI_W-1:0] framer_bei
);

  // The take marker comes a cycle after the framer takes BEI, six cycles before
  // word 0 of the frame is on the line. The line stage takes its settings for
  // the frame two cycles before that word.
  localparam int unsigned LAST_AGE = 6;
  localparam int unsigned SETTINGS_AGE = 4;
  localparam int unsigned AGE_W = $clog2(LAST_AGE + 1);

  logic [OH_BEI_W-1:0] sum_q;
  logic [OH_BEI_W-1:0] added_q;
  logic [OH_BEI_W-1:0] taken_q;
  logic                pending_q;
  logic [   AGE_W-1:0] pending_age_q;
  logic                pending;
  logic [   AGE_W-1:0] pending_age;
  logic                settings_block;
  logic                not_sent;
  logic [OH_BEI_W-1:0] count;
  logic [OH_BEI_W-1:0] returned;
  logic [OH_BEI_W-1:0] base;
  logic [OH_BEI_W+1:0] added_total;
  logic [OH_BEI_W+1:0] sum_total;
  logic [OH_BEI_W-1:0] added;
  logic [OH_BEI_W-1:0] sum_next;
  logic                sum_update;

  // Follow the taken frame from the marker to its word 0
  assign pending = bei_take | pending_q;
  assign pending_age = bei_take ? '0 : pending_age_q;
  assign settings_block = (pending_age == AGE_W'(SETTINGS_AGE)) & (prbs_gen_en | line_loopback);
  assign not_sent = pending & (tx_reset | settings_block);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= 1'b0;
      pending_age_q <= '0;
    end else if (pending) begin
      pending_q     <= ~not_sent & (pending_age != AGE_W'(LAST_AGE));
      pending_age_q <= pending_age + 1'b1;
    end
  end

  // Hold the value the framer took. It loads while no frame is pending, so in
  // the marker cycle it still holds the sum of the take cycle before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (!pending) begin
      taken_q <= sum_q;
    end
  end

  // Add the new count and the value of a frame that is not sent
  assign count = uncorr_valid ? OH_BEI_W'(uncorr_count) : '0;
  assign returned = not_sent ? taken_q : '0;
  assign added_total = (OH_BEI_W + 2)'(count) + (OH_BEI_W + 2)'(returned);
  assign added = (added_total > (OH_BEI_W + 2)'({OH_BEI_W{1'b1}})) ? '1 : added_total[OH_BEI_W-1:0];

  // Restart from what was added in the take cycle, which goes to the next frame
  assign base = bei_take ? added_q : sum_q;
  assign sum_total = (OH_BEI_W + 2)'(base) + added_total;
  assign sum_next = (sum_total > (OH_BEI_W + 2)'({OH_BEI_W{1'b1}})) ? '1 : sum_total[OH_BEI_W-1:0];

  assign sum_update = bei_take | (added_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (sum_update) begin
      sum_q <= sum_next;
    end
  end

  // Keep what this cycle adds for a take marker in the next. It loads every
  // cycle, so it is zero after a cycle that adds nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_q <= '0;
    end else begin
      added_q <= added;
    end
  end

  assign framer_bei = sum_q;

endmodule
