// Client channel FIFO

module acf_chan_fifo #(
    parameter int unsigned WIDTH = acf_pkg::CLIENT_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             fifo_clear,
    input  logic             fifo_push,
    input  logic [WIDTH-1:0] fifo_wdata,
    input  logic             fifo_pop,
    output logic [WIDTH-1:0] fifo_rdata,
    output logic [      1:0] fifo_count
);

  localparam logic [1:0] FULL_COUNT = 2'd2;

  logic [1:0][WIDTH-1:0] entry_q;
  logic                  write_ptr_q;
  logic                  read_ptr_q;
  logic [1:0]            count_q;
  logic                  push;
  logic                  pop;

  assign push = fifo_push & ~fifo_clear & (count_q != FULL_COUNT);
  assign pop  = fifo_pop & ~fifo_clear & (count_q != 2'd0);

  // Store pushed word
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr_q] <= fifo_wdata;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= 1'b0;
      read_ptr_q  <= 1'b0;
      count_q     <= 2'd0;
    end else if (fifo_clear) begin
      write_ptr_q <= 1'b0;
      read_ptr_q  <= 1'b0;
      count_q     <= 2'd0;
    end else if (push || pop) begin
      if (push) begin
        write_ptr_q <= ~write_ptr_q;
      end
      if (pop) begin
        read_ptr_q <= ~read_ptr_q;
      end
      if (push && !pop) begin
        count_q <= count_q + 2'd1;
      end else if (pop && !push) begin
        count_q <= count_q - 2'd1;
      end
    end
  end

  assign fifo_rdata = entry_q[read_ptr_q];
  assign fifo_count = count_q;

endmodule
