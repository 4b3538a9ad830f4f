// Saturating clear-on-read counter

module acf_counter
  import acf_ctl_pkg::*;
#(
    parameter int unsigned INC_W = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  INC_W-1:0] increment,
    input  logic               clear,
    output logic [COUNT_W-1:0] value
);

  logic [COUNT_W-1:0] value_q;
  logic [  COUNT_W:0] sum;
  logic [COUNT_W-1:0] saturated;
  logic               update;

  assign sum       = {1'b0, value_q} + (COUNT_W + 1)'(increment);
  assign saturated = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  assign update    = clear | (increment != '0);

  // Restart from this cycle's increment on a read, so no event is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q <= '0;
    end else if (update) begin
      value_q <= clear ? COUNT_W'(increment) : saturated;
    end
  end

  assign value = value_q;

endmodule
