// Top-level tests

package acf_tb_top_tests_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_model_pkg::*;
  import acf_rx_model_pkg::*;
  import acf_tb_pkg::*;
  import acf_tb_rx_pkg::*;
  import acf_tb_top_pkg::*;
  import acf_tb_gcl_pkg::*;
  import acf_tb_mon_pkg::*;
  import acf_tb_reset_pkg::*;
  import acf_tb_srst_pkg::*;
  import acf_tb_sweep_pkg::*;

  // Keep the tests in a class, because Verilator inlines module tasks into one
  // coroutine of the initial block, which the C++ compiler takes over 20 minutes on
  class acf_tb_top_tests;
    localparam int WATCHDOG_CYCLES = 40000;

    virtual acf_tb_if vif;
    acf_tb_top_env top_env;
    acf_tb_env env;
    acf_tb_rx_env rx_env;
    string test_name;
    int seed;
    int watchdog_cycles;
    bit receive_test;

`include "tb_top_tx_tests.svh"
`include "tb_top_meet_tx_tests.svh"
`include "tb_top_rx_tests.svh"
`include "tb_top_e2e_tests.svh"
`include "tb_top_line_tests.svh"
`include "tb_top_gcl_tests.svh"
`include "tb_top_bei_tests.svh"
`include "tb_top_mon_tests.svh"
`include "tb_top_corner_tests.svh"
`include "tb_top_reset_tests.svh"
`include "tb_top_srst_tests.svh"
`include "tb_top_bound_tests.svh"
`include "tb_top_sweep_tests.svh"
`include "tb_top_pre_fec_tests.svh"
`include "tb_top_meet_rx_tests.svh"
`include "tb_top_loop_tests.svh"

    function new(virtual acf_tb_if vif);
      this.vif = vif;
      watchdog_cycles = WATCHDOG_CYCLES;
    endfunction

    // Run the test named on the command line
    task automatic run();
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "tx_400g";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      $display("tb_top %s: seed %0d", test_name, seed);
      receive_test = test_name.len() > 3 &&
          (test_name.substr(0, 2) == "rx_" || test_name.substr(0, 2) == "ln_" ||
           test_name.substr(0, 2) == "gl_" || test_name.substr(0, 2) == "cn_" ||
           test_name.substr(0, 5) == "mn_rx_" || test_name.substr(0, 2) == "rs_");
      top_env = new(vif, seed, test_name);
      env = top_env.tx;
      rx_env = top_env.rx;
      mon_check_header();

      // Loop the line back through the channel for the receive tests only
      if (receive_test) begin
        init_rx_tests();
        fork
          watch_line();
        join_none
      end
      top_env.start(receive_test);

      if (test_name.substr(0, 2) == "mn_") begin
        run_mon_test(test_name);
      end else if (test_name.substr(0, 2) == "gl_") begin
        run_gl_test(test_name);
      end else if (test_name.substr(0, 2) == "ln_") begin
        run_line_test(test_name);
      end else if (test_name.substr(0, 2) == "cn_") begin
        run_corner_test(test_name);
      end else if (test_name.substr(0, 2) == "rs_") begin
        run_reset_test(test_name);
      end else if (receive_test) begin
        bit found;
        run_e2e_test(test_name, found);
        if (!found) run_bound_test(test_name, found);
        if (!found) run_sweep_test(test_name, found);
        if (!found) run_pre_fec_test(test_name, found);
        if (!found) run_meet_rx_test(test_name, found);
        if (!found) run_rx_test(test_name);
      end else if (test_name.substr(0, 7) == "tx_meet_") begin
        run_tx_meet_test(test_name);
      end else begin
        bit found;
        run_loop_test(test_name, found);
        if (!found) run_tx_test(test_name);
      end

      // Fail a receive test whose bound checkers saw none of its client words
      $display("tb_top %s: stored syndromes checked in %0d slots, %0d client word cycles checked",
               test_name, mon_probe.syn_inv_slots, mon_probe.timing_words);
      if (receive_test && rx_env.scoreboard.client_matched > 0)
        env.report.check(mon_probe.timing_words > 0,
                         "the receive timing checker saw none of the client words");

      $display("tb_top %s: %0d passed, %0d failed", test_name, env.report.passed,
               env.report.failed);
      if (env.report.failed != 0 || env.report.passed == 0) $fatal(1, "tb_top %s: failed", test_name);
      $finish;
    endtask

    // Move the watchdog to a number of cycles from now
    function automatic void watchdog_after(int cycles);
      watchdog_cycles = vif.cycle + cycles;
    endfunction

    // Stop a hung test
    task automatic watchdog();
      while (top_env == null || vif.cycle < watchdog_cycles) @(posedge vif.clk);
      $display("tb_top %s: %0d passed, %0d failed", test_name, env.report.passed,
               env.report.failed + 1);
      $fatal(1, "tb_top %s: watchdog expired after %0d cycles", test_name, watchdog_cycles);
    endtask
  endclass

endpackage
