// Arcata-FEC top-level testbench

module tb_top;

  timeunit 1ns; timeprecision 10ps;

  import acf_tb_top_tests_pkg::*;

  acf_tb_if vif ();

  acf_top dut (
      .clk(vif.clk),
      .rst_n(vif.rst_n),
      .paddr(vif.paddr),
      .psel(vif.psel),
      .penable(vif.penable),
      .pwrite(vif.pwrite),
      .pwdata(vif.pwdata),
      .pstrb(vif.pstrb),
      .pprot(vif.pprot),
      .prdata(vif.prdata),
      .pready(vif.pready),
      .pslverr(vif.pslverr),
      .irq(vif.irq),
      .s_client_tvalid(vif.s_client_tvalid),
      .s_client_tready(vif.s_client_tready),
      .s_client_tdata(vif.s_client_tdata),
      .s_client_tdest(vif.s_client_tdest),
      .m_client_tvalid(vif.m_client_tvalid),
      .m_client_tdata(vif.m_client_tdata),
      .m_client_tdest(vif.m_client_tdest),
      .m_client_tuser(vif.m_client_tuser),
      .s_gcc_tvalid(vif.s_gcc_tvalid),
      .s_gcc_tready(vif.s_gcc_tready),
      .s_gcc_tdata(vif.s_gcc_tdata),
      .m_gcc_tvalid(vif.m_gcc_tvalid),
      .m_gcc_tready(vif.m_gcc_tready),
      .m_gcc_tdata(vif.m_gcc_tdata),
      .tx_line_data(vif.tx_line_data),
      .rx_line_data(vif.rx_line_data)
  );

  acf_tb_top_tests tests;

  initial begin
    tests = new(vif);
    fork
      tests.watchdog();
    join_none
    tests.run();
  end

endmodule
