// Client channel FIFO checker

module acf_chan_fifo_chk #(
    parameter int unsigned WIDTH = acf_pkg::CLIENT_W
) (
    input logic             clk,
    input logic             rst_n,
    input logic             fifo_clear,
    input logic             fifo_push,
    input logic [WIDTH-1:0] fifo_wdata,
    input logic             fifo_pop,
    input logic [WIDTH-1:0] fifo_rdata,
    input logic [      1:0] fifo_count
);

  localparam int unsigned DEPTH = 2;

  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  logic [1:0] count_q;
  logic accept_push;
  logic accept_pop;
  logic head_ok;
  logic count_ok;

  // Take a push below full and a pop above empty, as the interface specification states
  assign accept_push = fifo_push && count_q != 2'(DEPTH);
  assign accept_pop = fifo_pop && count_q != 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      model_q <= '0;
    end else if (fifo_clear) begin
      count_q <= '0;
    end else begin
      if (accept_pop) begin
        model_q[0] <= model_q[1];
      end
      if (accept_push) begin
        model_q[count_q-2'(accept_pop)] <= fifo_wdata;
      end
      count_q <= count_q + 2'(accept_push) - 2'(accept_pop);
    end
  end

  // Compare the head word and the count
  assign head_ok = count_q == 2'd0 || fifo_rdata == model_q[0];
  assign count_ok = fifo_count == count_q;

`ifdef FORMAL
  logic past_reset_q = 1'b0;
  always_ff @(posedge clk) past_reset_q <= 1'b1;
  always_comb if (!past_reset_q) assume (!rst_n);
  always_comb if (rst_n && past_reset_q) assert (head_ok);
  always_comb if (rst_n && past_reset_q) assert (count_ok);
`else
  // Words leave in order, once each, and never beyond the depth
  a_head: assert property (@(posedge clk) disable iff (!rst_n) head_ok);
  a_count: assert property (@(posedge clk) disable iff (!rst_n) count_ok);
`endif

endmodule
