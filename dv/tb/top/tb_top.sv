// Arcata-FEC top-level testbench

module tb_top;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_model_pkg::*;
  import acf_rx_model_pkg::*;
  import acf_tb_pkg::*;
  import acf_tb_rx_pkg::*;
  import acf_tb_top_pkg::*;

  localparam int WATCHDOG_CYCLES = 40000;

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

  // Halves of the one environment, under the names that the tests use
  acf_tb_top_env top_env;
  acf_tb_env env;
  acf_tb_rx_env rx_env;
  string test_name;
  int seed;
  int watchdog_cycles;
  bit receive_test;

`include "tb_top_tx_tests.svh"
`include "tb_top_rx_tests.svh"
`include "tb_top_e2e_tests.svh"
`include "tb_top_line_tests.svh"
`include "tb_top_corner_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tx_400g";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("tb_top %s: seed %0d", test_name, seed);
    watchdog_cycles = WATCHDOG_CYCLES;
    receive_test = test_name.len() > 3 &&
        (test_name.substr(0, 2) == "rx_" || test_name.substr(0, 2) == "ln_" ||
         test_name.substr(0, 2) == "cn_");
    top_env = new(vif, seed, test_name);
    env = top_env.tx;
    rx_env = top_env.rx;

    // Loop the line back through the channel for the receive tests only
    if (receive_test) begin
      init_rx_tests();
      fork
        watch_line();
      join_none
    end
    top_env.start(receive_test);

    if (test_name.substr(0, 2) == "ln_") begin
      run_line_test(test_name);
    end else if (test_name.substr(0, 2) == "cn_") begin
      run_corner_test(test_name);
    end else if (receive_test) begin
      bit found;
      run_e2e_test(test_name, found);
      if (!found) run_rx_test(test_name);
    end else begin
      run_tx_test(test_name);
    end

    $display("tb_top %s: %0d passed, %0d failed", test_name, env.report.passed, env.report.failed);
    if (env.report.failed != 0 || env.report.passed == 0) $fatal(1, "tb_top %s: failed", test_name);
    $finish;
  end

  // Stop a hung test
  initial begin
    wait (top_env != null);
    wait (vif.cycle >= watchdog_cycles);
    $display("tb_top %s: %0d passed, %0d failed", test_name, env.report.passed,
             env.report.failed + 1);
    $fatal(1, "tb_top %s: watchdog expired after %0d cycles", test_name, watchdog_cycles);
  end

endmodule
