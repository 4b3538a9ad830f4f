// Client channel FIFO proof harness

module acf_chan_fifo_formal #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             fifo_clear,
    input logic             fifo_push,
    input logic [WIDTH-1:0] fifo_wdata,
    input logic             fifo_pop
);

  logic [WIDTH-1:0] fifo_rdata;
  logic [      1:0] fifo_count;

  acf_chan_fifo #(
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_clear(fifo_clear),
      .fifo_push(fifo_push),
      .fifo_wdata(fifo_wdata),
      .fifo_pop(fifo_pop),
      .fifo_rdata(fifo_rdata),
      .fifo_count(fifo_count)
  );

  acf_chan_fifo_chk #(
      .WIDTH(WIDTH)
  ) checker_inst (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_clear(fifo_clear),
      .fifo_push(fifo_push),
      .fifo_wdata(fifo_wdata),
      .fifo_pop(fifo_pop),
      .fifo_rdata(fifo_rdata),
      .fifo_count(fifo_count)
  );

endmodule
