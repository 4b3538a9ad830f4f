// Receive shadow sweep scenario

package acf_tb_sweep_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_tb_pkg::*;
  import acf_tb_rx_pkg::*;

  localparam int SWEEP_OFFSETS = 7;
  localparam int SWEEP_OFFSET_FIRST = -4;
  localparam int SWEEP_OFFSET_LAST = 2;
  localparam int SWEEP_FLIP_FRAMES = 160;
  localparam int SWEEP_FLIPS_MAX = 3;

  // Order of the write offsets, the W steps and the single line errors of a sweep
  class acf_tb_sweep_scenario extends acf_tb_scenario;
    rand int boundary_offsets[SWEEP_OFFSETS];
    rand int epoch_offsets[SWEEP_OFFSETS];
    rand int far_low;
    rand int far_high;
    rand int near_low;
    rand int near_high;
    rand int epoch_near_offsets[2];
    rand int flips_per_frame;
    int flip_rows[SWEEP_FLIP_FRAMES][SWEEP_FLIPS_MAX];
    int flip_columns[SWEEP_FLIP_FRAMES][SWEEP_FLIPS_MAX];

    constraint c_offsets {
      foreach (boundary_offsets[i]) boundary_offsets[i] inside {[SWEEP_OFFSET_FIRST : SWEEP_OFFSET_LAST]};
      unique {boundary_offsets};
      foreach (epoch_offsets[i]) epoch_offsets[i] inside {[SWEEP_OFFSET_FIRST : SWEEP_OFFSET_LAST]};
      unique {epoch_offsets};
      foreach (epoch_near_offsets[i]) epoch_near_offsets[i] inside {[SWEEP_OFFSET_FIRST : -1]};
    }

    // Keep the neighbouring step strictly between the far ones
    constraint c_steps {
      far_low inside {[W_MIN : W_MAX]};
      far_high inside {[W_MIN : W_MAX]};
      far_high >= far_low + 3;
      near_low inside {[W_MIN : W_MAX]};
      near_high == near_low + 1;
      near_low > far_low;
      near_high < far_high;
    }
    constraint c_flips {flips_per_frame inside {[1 : SWEEP_FLIPS_MAX]};}

    function new(int seed);
      super.new(seed);
    endfunction

    // Draw the error positions with the payload seeds
    function void post_randomize();
      super.post_randomize();
      for (int f = 0; f < SWEEP_FLIP_FRAMES; f++)
      for (int i = 0; i < SWEEP_FLIPS_MAX; i++) begin
        flip_rows[f][i] = 2 * FIRST_PAYLOAD_WORD + int'(payload.next() % (ROW_W - 2 * FIRST_PAYLOAD_WORD));
        flip_columns[f][i] = int'(payload.next() % ROW_INFO_W);
      end
    endfunction

    // W values in the order written at each boundary offset, starting from far_low
    function void chain(output int values[$]);
      values = '{far_high, far_low, near_high, near_low};
    endfunction

    static function string offset_list(const ref int offsets[SWEEP_OFFSETS]);
      string text;
      text = "";
      foreach (offsets[i]) begin
        if (i != 0) text = {text, " "};
        text = {text, $sformatf("%0d", offsets[i])};
      end
      return text;
    endfunction

    function string describe_sweep();
      return $sformatf(
          "boundary offsets %s, epoch offsets %s, near-epoch offsets %0d %0d, W %0d and %0d, neighbours %0d and %0d, %0d line errors a frame",
          offset_list(boundary_offsets), offset_list(epoch_offsets), epoch_near_offsets[0],
          epoch_near_offsets[1], far_low, far_high, near_low, near_high, flips_per_frame);
    endfunction
  endclass

endpackage
