// Tracked byte choice

module acf_track_pick #(
    parameter logic [15:0] SEED = 16'hACE1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic track_pick,
    output logic pick
);

  // Choose freely in the proof and pseudo-randomly in simulation
`ifdef FORMAL
  assign pick = track_pick;
`else
  logic [15:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= SEED;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  assign pick = track_pick & lfsr_q[0];
`endif

endmodule
