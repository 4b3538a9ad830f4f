// Clock gate wrapper

module acf_clock_gate (
    input  logic clk,
    input  logic gate_en,
    input  logic test_en,
    output logic gated_clk
);

`ifdef ACF_ASAP7_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (gate_en),
      .SE  (test_en),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  // Latch the enable while the clock is low
  always_latch begin
    if (!clk) begin
      enable_latched = gate_en || test_en;
    end
  end

  assign gated_clk = clk && enable_latched;
`endif

endmodule
