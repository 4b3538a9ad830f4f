// Reset test scenarios

package acf_tb_reset_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_tb_pkg::*;

  typedef enum int {
    RESET_BLOCK = 0,
    RESET_TRANSMIT = 1,
    RESET_RECEIVE = 2
  } reset_kind_e;

  typedef enum int {
    CHANGE_WINDOW = 0,
    CHANGE_CHAN   = 1,
    CHANGE_BYPASS = 2
  } mode_change_e;

  localparam int BLOCK_RESET_MAX = 40;
  localparam int SOFT_RESET_MIN = 4;

  // One reset placed in a mode change under way
  class acf_tb_reset_scenario;
    rand int kind;
    rand int change;
    rand int start_w;
    rand int next_w;
    rand int next_chan;
    rand bit tx_bypass;
    rand bit rx_bypass;
    rand int reset_frame;
    rand int phase;
    rand int length;
    rand bit hold_gcc;
    rand logic [31:0] mask_value;
    int step;

    // Keep kind and change as int, because the solver of Verilator 5.052 returns enum
    // values outside the type and ignores implications that compare them
    constraint c_kind {
      kind inside {RESET_BLOCK, RESET_TRANSMIT, RESET_RECEIVE};
      change inside {CHANGE_WINDOW, CHANGE_CHAN, CHANGE_BYPASS};
    }

    // Draw every change field and let the step use those of its change, which keeps
    // the choice of change uniform under the solver
    constraint c_window {
      start_w inside {[W_MIN + 1 : W_MAX]};
      next_w inside {[W_MIN : W_MAX]};
      next_w < start_w;
    }
    constraint c_chan {next_chan inside {[1 : 2]};}
    constraint c_bypass {tx_bypass || rx_bypass;}
    constraint c_place {
      reset_frame inside {[0 : 2]};
      phase inside {[0 : FRAME_WORDS - 1]};
    }
    constraint c_length {
      (kind == RESET_BLOCK) -> length inside {[1 : BLOCK_RESET_MAX]};
      (kind != RESET_BLOCK) -> length inside {[SOFT_RESET_MIN : 2 * FRAME_WORDS]};
    }
    constraint c_mask {mask_value[31:11] == '0;}
    constraint c_hold {
      (kind != RESET_RECEIVE) -> !hold_gcc;
      hold_gcc -> reset_frame >= 1;
    }

    covergroup reset_cg;
      coverpoint kind {bins kind[] = {[0 : 2]};}
      coverpoint change {bins change[] = {[0 : 2]};}
      coverpoint reset_frame {bins frame[] = {[0 : 2]};}
      coverpoint phase {
        bins head = {[0 : 15]}; bins early = {[16 : 159]}; bins late = {[160 : FRAME_WORDS - 1]};
      }
      coverpoint length {
        bins short = {[1 : 8]}; bins middle = {[9 : 80]}; bins long = {[81 : 2 * FRAME_WORDS]};
      }
      kind_change: cross kind, change;
    endgroup

    function new(int seed);
      step = 0;
      reset_cg = new();
      this.srandom(seed);
    endfunction

    function void post_randomize();
      step++;
      reset_cg.sample();
    endfunction

    function string kind_name();
      reset_kind_e value;
      value = reset_kind_e'(kind);
      return value.name();
    endfunction

    function string change_name();
      mode_change_e value;
      value = mode_change_e'(change);
      return value.name();
    endfunction

    function string describe();
      string what;
      case (change)
        CHANGE_WINDOW: what = $sformatf("W %0d to %0d", start_w, next_w);
        CHANGE_CHAN: what = $sformatf("W %0d, channelization 0 to %0d", start_w, next_chan);
        default:
        what = $sformatf("W %0d, TX bypass %0d, RX bypass %0d", start_w, tx_bypass, rx_bypass);
      endcase
      return $sformatf(
          "reset step %0d: %s for %0d cycles at phase %0d of frame %0d of %s, %s",
          step,
          kind_name(),
          length,
          phase,
          reset_frame,
          change_name(),
          what
      );
    endfunction
  endclass

endpackage
