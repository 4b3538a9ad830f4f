// Pre-FEC corrected bit estimate

module acf_pre_fec
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  rx_reset,
    input  logic                  rx_in_frame,
    input  logic                  frame_start,
    input  logic [CORR_INC_W-1:0] corr_ones,
    input  logic [CORR_INC_W-1:0] corr_zeros,
    output logic [   COUNT_W-1:0] pre_fec
);

  localparam int unsigned RUN_COUNT_W = $clog2(PRE_FEC_RUN_FRAMES + 1);
  localparam logic [RUN_COUNT_W-1:0] RUN_FULL = RUN_COUNT_W'(PRE_FEC_RUN_FRAMES);

  logic [   CORR_INC_W:0] corrected;
  logic [   CORR_INC_W:0] corrected_q1;
  logic [   CORR_INC_W:0] corrected_q2;
  logic [      COUNT_W:0] sum;
  logic [    COUNT_W-1:0] sum_saturated;
  logic                   run_restart;
  logic                   run_idle;
  logic                   run_complete;
  logic [RUN_COUNT_W-1:0] frames_q;
  logic [    COUNT_W-1:0] total_q;
  logic [    COUNT_W-1:0] pre_fec_q;

  assign corrected     = {1'b0, corr_ones} + {1'b0, corr_zeros};
  assign sum           = {1'b0, total_q} + (COUNT_W + 1)'(corrected_q2);
  assign sum_saturated = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];

  // Delay the counts by the two deframer stages ahead of the frame start, so that
  // a run opens and closes exactly on row pair 0 of a frame, also in catch-up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q1 <= '0;
      corrected_q2 <= '0;
    end else begin
      corrected_q1 <= corrected;
      corrected_q2 <= corrected_q1;
    end
  end

  // Drop a partial run when the output stops
  assign run_restart  = rx_reset | ~rx_in_frame;
  assign run_idle     = (frames_q == '0);
  assign run_complete = frame_start & (frames_q == RUN_FULL);

  // Count the frames of the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= '0;
    end else if (run_restart) begin
      frames_q <= '0;
    end else if (frame_start) begin
      frames_q <= run_complete ? RUN_COUNT_W'(1) : frames_q + RUN_COUNT_W'(1);
    end
  end

  // Sum the corrected bits from the first frame start of the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (run_restart) begin
      total_q <= '0;
    end else if (frame_start & (run_idle | run_complete)) begin
      total_q <= COUNT_W'(corrected_q2);
    end else if (~run_idle && corrected_q2 != '0) begin
      total_q <= sum_saturated;
    end
  end

  // Publish the run when the next one starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_fec_q <= '0;
    end else if (run_complete & ~run_restart) begin
      pre_fec_q <= total_q;
    end
  end

  assign pre_fec = pre_fec_q;

endmodule
