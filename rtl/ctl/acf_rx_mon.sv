// Receive status and backward indications

module acf_rx_mon
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         rx_reset,
    input  align_state_e align_state,
    input  logic         in_frame,
    input  logic         lof_event,
    input  logic         frame_start,
    input  logic         mode_mismatch,
    input  logic         lomf,
    output logic         lof,
    output logic         mode_mismatch_status,
    output logic         framer_bdi
);

  logic lof_q;
  logic lof_update;
  logic mismatch_q;
  logic mismatch_update;
  logic out_of_frame;
  logic bdi_q;

  assign out_of_frame = (align_state == ALIGN_HUNT) | (align_state == ALIGN_PRESYNC);

  // Hold loss of frame until the aligner is in sync again
  assign lof_update   = lof_event | (align_state == ALIGN_SYNC) | rx_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lof_q <= 1'b0;
    end else if (lof_update) begin
      lof_q <= lof_event;
    end
  end

  // Hold a mode mismatch for the rest of its frame
  assign mismatch_update = mode_mismatch | frame_start | ~in_frame | rx_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q <= 1'b0;
    end else if (mismatch_update) begin
      mismatch_q <= mode_mismatch;
    end
  end

  // Report a local receive defect to the far end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bdi_q <= 1'b1;
    end else begin
      bdi_q <= out_of_frame | lomf | rx_reset;
    end
  end

  assign lof                  = lof_q && (align_state != ALIGN_SYNC);
  assign mode_mismatch_status = mismatch_q;
  assign framer_bdi           = bdi_q;

endmodule
