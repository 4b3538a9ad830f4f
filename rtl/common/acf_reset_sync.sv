// Reset release synchronizer

module acf_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  // The last stage drives asynchronous resets by design
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_stages;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_stages <= '0;
    end else begin
      sync_stages <= {sync_stages[0], 1'b1};
    end
  end

  // Follow a low input at once, also when it was low from power-up and never fell
  assign rst_n_out = sync_stages[1] & rst_n_in;

endmodule
