// Transmit GCC buffer proof harness

module acf_gcc_tx_buffer_formal
  import acf_overhead_pkg::*;
#(
    parameter int unsigned BYTES = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  srst,
    input logic                  s_gcc_tvalid,
    input logic [GCC_BYTE_W-1:0] s_gcc_tdata,
    input logic                  frame_snapshot,
    input logic                  track_pick
);

  logic                                   s_gcc_tready;
  logic [      BYTES-1:0][GCC_BYTE_W-1:0] frame_bytes_q1;
  logic [GCC_COUNT_W-1:0]                 frame_count_q1;

  acf_gcc_tx_buffer #(
      .BYTES(BYTES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .s_gcc_tvalid  (s_gcc_tvalid),
      .s_gcc_tdata   (s_gcc_tdata),
      .s_gcc_tready  (s_gcc_tready),
      .frame_snapshot(frame_snapshot),
      .frame_bytes_q1(frame_bytes_q1),
      .frame_count_q1(frame_count_q1)
  );

  acf_gcc_tx_buffer_chk #(
      .BYTES(BYTES)
  ) checker_inst (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (srst),
      .s_gcc_tvalid  (s_gcc_tvalid),
      .s_gcc_tdata   (s_gcc_tdata),
      .s_gcc_tready  (s_gcc_tready),
      .frame_snapshot(frame_snapshot),
      .frame_bytes_q1(frame_bytes_q1),
      .frame_count_q1(frame_count_q1),
      .track_pick    (track_pick)
  );

endmodule
