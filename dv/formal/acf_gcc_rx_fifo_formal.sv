// Receive GCC FIFO proof harness

module acf_gcc_rx_fifo_formal
  import acf_overhead_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  srst,
    input logic                  write_valid,
    input logic [GCC_BYTE_W-1:0] write_data,
    input logic                  m_gcc_tready,
    input logic                  track_pick
);

  logic                  write_drop;
  logic                  m_gcc_tvalid;
  logic [GCC_BYTE_W-1:0] m_gcc_tdata;

  acf_gcc_rx_fifo #(
      .DEPTH(DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .write_valid (write_valid),
      .write_data  (write_data),
      .write_drop  (write_drop),
      .m_gcc_tvalid(m_gcc_tvalid),
      .m_gcc_tdata (m_gcc_tdata),
      .m_gcc_tready(m_gcc_tready)
  );

  acf_gcc_rx_fifo_chk #(
      .DEPTH(DEPTH)
  ) checker_inst (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .write_valid (write_valid),
      .write_data  (write_data),
      .write_drop  (write_drop),
      .m_gcc_tvalid(m_gcc_tvalid),
      .m_gcc_tdata (m_gcc_tdata),
      .m_gcc_tready(m_gcc_tready),
      .fifo_level  (dut.level),
      .track_pick  (track_pick)
  );

endmodule
