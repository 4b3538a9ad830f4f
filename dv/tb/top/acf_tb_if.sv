// Top-level testbench interface

interface acf_tb_if;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;

  logic clk;
  logic rst_n;

  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic s_client_tvalid;
  logic s_client_tready;
  logic [CLIENT_W-1:0] s_client_tdata;
  logic [CHAN_W-1:0] s_client_tdest;

  logic m_client_tvalid;
  logic [CLIENT_W-1:0] m_client_tdata;
  logic [CHAN_W-1:0] m_client_tdest;
  logic m_client_tuser;

  logic s_gcc_tvalid;
  logic s_gcc_tready;
  logic [7:0] s_gcc_tdata;

  logic m_gcc_tvalid;
  logic m_gcc_tready;
  logic [7:0] m_gcc_tdata;

  logic [LINE_W-1:0] tx_line_data;
  logic [LINE_W-1:0] rx_line_data;

  // Count rising edges, read before the update at each edge
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

endinterface
