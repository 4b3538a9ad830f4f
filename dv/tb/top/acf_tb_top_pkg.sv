// Top-level testbench environment

package acf_tb_top_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_tb_pkg::*;
  import acf_tb_rx_pkg::*;

  localparam real HIGH_RATIO = 4.0e-3;
  localparam int STATUS_MODE_MISMATCH = 6;

  // Reset placed in a scenario step
  typedef enum int {
    RESET_NONE = 0,
    RESET_RX = 1,
    RESET_TX = 2
  } step_reset_e;

  // Scenario step of the whole block, adding bypass, GCC length, mode-change
  // and reset frames and the 4e-3 ratio to the receive scenario
  class acf_tb_top_scenario extends acf_tb_scenario;
    rand bit tx_bypass;
    rand bit rx_bypass;
    rand bit high_ratio;
    rand int gcc_length;
    rand int change_frame;
    rand int reset_kind;
    rand int reset_frame;

    constraint c_high_ratio {high_ratio -> (ratio_code == 0 && burst_length == 0);}
    constraint c_gcc_length {gcc_length inside {[0 : 1024]};}
    constraint c_change {change_frame inside {[0 : 2]};}
    constraint c_reset {
      reset_kind inside {RESET_NONE, RESET_RX, RESET_TX};
      reset_frame inside {[0 : 2]};
      reset_frame < frames;
      change_frame < frames;
    }

    covergroup top_cg;
      coverpoint w {bins window[] = {[2 : 6]};}
      coverpoint chan {bins mode[] = {[0 : 2]};}
      coverpoint tx_bypass;
      coverpoint rx_bypass;
      coverpoint high_ratio;
      coverpoint ratio_code {bins ratio[] = {[0 : 3]};}
      coverpoint burst_length {bins length[] = {0, 16, 96, 640};}
      coverpoint reset_kind {bins kind[] = {[0 : 2]};}
      coverpoint change_frame {bins frame[] = {[0 : 2]};}
      coverpoint gcc_length {bins none = {0}; bins short = {[1 : 255]}; bins long = {[256 : 1024]};}
      coverpoint gcc_ready_percent {
        bins slow = {[10 : 49]}; bins middle = {[50 : 89]}; bins fast = {[90 : 100]};
      }
      bypass: cross tx_bypass, rx_bypass;
      window_chan: cross w, chan;
    endgroup

    function new(int seed);
      super.new(seed);
      top_cg = new();
    endfunction

    function void post_randomize();
      super.post_randomize();
      top_cg.sample();
    endfunction

    function real error_ratio();
      return high_ratio ? HIGH_RATIO : ratio_of(ratio_code);
    endfunction

    function string describe_top();
      return $sformatf(
          "step %0d: W %0d, chan %0d, TX bypass %0d, RX bypass %0d, ratio %.0e, burst %0d x %0d at row %0d column %0d, GCC %0d bytes, change in frame %0d, reset %0d in frame %0d",
          step, w, chan, tx_bypass, rx_bypass, error_ratio(), burst_blocks, burst_length,
          burst_row, burst_column, gcc_length, change_frame, reset_kind, reset_frame);
    endfunction
  endclass

  // Both halves of the block, sharing the clock, the register access, the port log and the report
  class acf_tb_top_env;
    tb_vif_t vif;
    acf_tb_env tx;
    acf_tb_rx_env rx;
    acf_tb_top_scenario scenario;
    acf_tb_log log;
    acf_tb_report report;
    acf_apb_driver apb;
    bit line_connected;

    function new(tb_vif_t vif_in, int seed, string name);
      vif = vif_in;
      tx = new(vif, seed, name);
      rx = new(tx, seed, name);
      scenario = new(seed * 7 + 3);
      log = tx.log;
      report = tx.report;
      apb = tx.apb;
      line_connected = 1'b0;
    endfunction

    // Leave rx_line_data at zero unless the test runs the line, so that the transmit
    // scoreboard can require a silent m_client
    task start(bit connect_line);
      line_connected = connect_line;
      tx.scoreboard.line_looped = connect_line;
      if (connect_line) rx.start();
      tx.start();
    endtask
  endclass

endpackage
