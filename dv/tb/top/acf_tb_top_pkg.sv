// Top-level testbench environment

package acf_tb_top_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_tb_pkg::*;
  import acf_tb_rx_pkg::*;

  localparam real HIGH_RATIO = 4.0e-3;
  localparam int STATUS_MODE_MISMATCH = 6;

  localparam int GCC_FIFO_DEPTH = 512;
  localparam int GCC_FRAME_BYTES = 256;
  localparam int GCC_RATE_MARGIN = 12;
  localparam int GCC_RATE_MAX = 80;
  // Frames after the end of a step in which its GCC bytes can still reach the receive FIFO: one
  // in the transmit buffer, seven of receive latency at W = 6, one to write the frame's bytes
  // and one spare
  localparam int GCC_ARRIVAL_FRAMES = 10;

  // GCC input of a recent step
  typedef struct {
    int bytes;
    int percent;
    int frames;
  } gcc_step_t;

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
    // Bounds on the receive GCC FIFO when the next step starts: bytes above one frame's
    // burst, bytes of recent steps that may still arrive, and their highest input rate
    int gcc_fill_excess;
    int gcc_late_bytes;
    int gcc_late_percent;
    gcc_step_t gcc_recent[$];

    constraint c_high_ratio {high_ratio -> (ratio_code == 0 && burst_length == 0);}
    constraint c_gcc_length {gcc_length inside {[0 : 1024]};}
    constraint c_change {change_frame inside {[0 : 2]};}
    constraint c_reset {
      reset_kind inside {RESET_NONE, RESET_RX, RESET_TX};
      reset_frame inside {[0 : 2]};
      reset_frame < frames;
      change_frame < frames;
    }

    // Let the late bytes arriving faster than m_gcc takes them raise the FIFO by at most the
    // room above one frame's burst. This replaces the rule of the base scenario, whose rate
    // stays at zero here.
    constraint c_gcc_late {
      !gcc_overflow -> gcc_late_bytes * (gcc_late_percent + GCC_RATE_MARGIN) <=
          gcc_late_bytes * gcc_ready_percent +
          (GCC_FIFO_DEPTH - GCC_FRAME_BYTES - gcc_fill_excess) * gcc_late_percent;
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
      gcc_fill_excess = 0;
      gcc_late_bytes = 0;
      gcc_late_percent = 0;
      top_cg = new();
    endfunction

    // Carry the FIFO bounds to the next step. The sink takes at least its rate less the margin
    // in a cycle in which the FIFO holds a byte, and a frame writes its bytes back to back.
    virtual function void carry_gcc();
      int drain;
      int own;
      int input_rate;
      int after;
      gcc_step_t kept[$];

      // Raise the excess by the late bytes that arrive faster than the sink takes them
      drain = gcc_ready_percent - GCC_RATE_MARGIN;
      own = gcc_valid_percent < GCC_RATE_MAX ? gcc_valid_percent : GCC_RATE_MAX;
      if (gcc_late_percent > drain)
        gcc_fill_excess += (gcc_late_bytes * (gcc_late_percent - drain) + gcc_late_percent - 1) /
            gcc_late_percent;

      // Drain the excess over the frames of the step when the sink outruns every input
      input_rate = gcc_late_percent > own ? gcc_late_percent : own;
      if (drain > input_rate) begin
        gcc_fill_excess -= (drain - input_rate) * FRAME_WORDS * frames / 100;
        if (gcc_fill_excess < 0) gcc_fill_excess = 0;
      end
      if (gcc_overflow) gcc_fill_excess = GCC_FIFO_DEPTH - GCC_FRAME_BYTES;

      // Keep the steps whose bytes may still be on their way when the next step starts
      gcc_recent.push_back('{bytes: own == 0 ? 0 : gcc_length, percent: own, frames: frames});
      gcc_late_bytes = 0;
      gcc_late_percent = 0;
      after = 0;
      for (int i = gcc_recent.size() - 1; i >= 0 && after < GCC_ARRIVAL_FRAMES; i--) begin
        kept.push_front(gcc_recent[i]);
        gcc_late_bytes += gcc_recent[i].bytes;
        if (gcc_recent[i].bytes != 0 && gcc_recent[i].percent > gcc_late_percent)
          gcc_late_percent = gcc_recent[i].percent;
        after += gcc_recent[i].frames;
      end
      gcc_recent = kept;
      gcc_carried_percent = 0;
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
          "step %0d: W %0d, chan %0d, TX bypass %0d, RX bypass %0d, ratio %.0e, burst %0d x %0d at row %0d column %0d, GCC %0d bytes, change in frame %0d, reset %0d in frame %0d, GCC FIFO bound after it %0d bytes above a frame with %0d bytes at %0d%% to come",
          step, w, chan, tx_bypass, rx_bypass, error_ratio(), burst_blocks, burst_length,
          burst_row, burst_column, gcc_length, change_frame, reset_kind, reset_frame,
          gcc_fill_excess, gcc_late_bytes, gcc_late_percent);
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
      if (connect_line) tx.scoreboard.feedback_source = rx.feedback;
      if (connect_line) rx.start();
      tx.start();
    endtask
  endclass

endpackage
