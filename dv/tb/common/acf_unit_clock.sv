// Unit testbench clock and watchdog

module acf_unit_clock #(
    parameter string  BENCH = "tb",
    parameter longint LIMIT = 1_000_000
) (
    output logic   clk,
    output longint cycle
);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count cycles and stop a hung run
  initial cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > LIMIT) $fatal(1, "%s: watchdog expired at cycle %0d", BENCH, cycle);
  end

endmodule
