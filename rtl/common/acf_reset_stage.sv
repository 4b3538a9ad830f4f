// Reset release stage

module acf_reset_stage (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic release_q;

  // Assert with the input, release one edge after it
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      release_q <= 1'b0;
    end else begin
      release_q <= 1'b1;
    end
  end

  // Follow a low input at once, also when it was low from power-up and never
  // fell, so that the output never shows a released reset while its input is low
  assign rst_n_out = release_q & rst_n_in;

endmodule
