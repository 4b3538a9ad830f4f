// Flush scenarios of the decoding core

package acf_dec_core_flush_pkg;

  import acf_pkg::*;
  import acf_core_pkg::*;

  localparam int FLUSH_LOSS = 0;
  localparam int FLUSH_SRST = 1;
  localparam int NO_TARGET = -1;

  // A flush goes into epoch W + 1, the first that retires a set and outputs a
  // block, or into W + 2 when it would come before the first output row pair
  localparam int FIRST_OUT_PHASE = DUE_OFFSET + WIN_OUT_LAT + 10;

  // Aligner pair to flush cycle: the soft reset acts in the pair's own cycle,
  // a missing pair in the cycle its generator write is due
  localparam int LOSS_TO_PHASE = EPOCH_LEAD + 1;
  localparam int SRST_TO_PHASE = LOSS_TO_PHASE - GEN_LAT;

  // Slot cycle ranges of the decoding schedule
  localparam int RANGE_READ = 0;
  localparam int RANGE_ISSUE = 1;
  localparam int RANGE_FIRST_ACCEPT = 2;
  localparam int RANGE_ISSUE_ACCEPT = 3;
  localparam int RANGE_ACCEPT = 4;
  localparam int RANGE_LAST_ACCEPT = 5;
  localparam int RANGE_WRITE_BACK = 6;
  localparam int RANGE_DRAIN = 7;
  localparam int RANGE_SLOT_END = 8;
  localparam int RANGES = 9;
  localparam int RANGE_TAIL = RANGES;

  function automatic int range_of(int slot_cycle);
    int last_accept;
    last_accept = int'(ISSUE_CYCLES + ACCEPT_DELAY) - 1;
    if (slot_cycle == 0) return RANGE_READ;
    if (slot_cycle < int'(ACCEPT_DELAY)) return RANGE_ISSUE;
    if (slot_cycle == int'(ACCEPT_DELAY)) return RANGE_FIRST_ACCEPT;
    if (slot_cycle < int'(ISSUE_CYCLES)) return RANGE_ISSUE_ACCEPT;
    if (slot_cycle < last_accept) return RANGE_ACCEPT;
    if (slot_cycle == last_accept) return RANGE_LAST_ACCEPT;
    if (slot_cycle == last_accept + 1) return RANGE_WRITE_BACK;
    if (slot_cycle < int'(SLOT_CYCLES) - 1) return RANGE_DRAIN;
    return RANGE_SLOT_END;
  endfunction

  // First slot cycle of a range
  function automatic int range_start(int range);
    for (int c = 0; c < int'(SLOT_CYCLES); c++) if (range_of(c) == range) return c;
    return NO_TARGET;
  endfunction

  // One flush placed in a phase of a full-window epoch
  class acf_flush_scenario;
    rand int kind;
    rand int slot;
    rand int slot_cycle;
    rand int phase;
    rand int late_epochs;

    // Set by the test before each draw
    int w;
    int slots;
    int fixed_kind;
    int late_max;
    int target_phase;
    int target_slot;
    int target_range;

    // Placement, filled after the draw
    int step;
    int epoch;
    int frame;
    int pair;

    constraint c_kind {
      kind inside {FLUSH_LOSS, FLUSH_SRST};
      fixed_kind != NO_TARGET -> kind == fixed_kind;
    }

    // A slot index equal to the slot count names the cycles after the last slot
    constraint c_phase {
      phase inside {[0 : EPOCH_CYCLES - 1]};
      slot inside {[0 : slots]};
      slot_cycle >= 0;
      slot < slots -> slot_cycle < SLOT_CYCLES;
      phase == SLOT_CYCLES * slot + slot_cycle;
    }

    constraint c_target {
      target_phase != NO_TARGET -> phase == target_phase;
      target_slot != NO_TARGET -> slot == target_slot;
    }

    // Ranges as in range_of
    constraint c_range {
      target_range == RANGE_READ -> slot_cycle == 0;
      target_range == RANGE_ISSUE -> slot_cycle inside {[1 : ACCEPT_DELAY - 1]};
      target_range == RANGE_FIRST_ACCEPT -> slot_cycle == ACCEPT_DELAY;
      target_range == RANGE_ISSUE_ACCEPT -> slot_cycle inside {[ACCEPT_DELAY + 1 : ISSUE_CYCLES - 1]};
      target_range == RANGE_ACCEPT -> slot_cycle inside {[ISSUE_CYCLES : ISSUE_CYCLES + ACCEPT_DELAY - 2]};
      target_range == RANGE_LAST_ACCEPT -> slot_cycle == ISSUE_CYCLES + ACCEPT_DELAY - 1;
      target_range == RANGE_WRITE_BACK -> slot_cycle == ISSUE_CYCLES + ACCEPT_DELAY;
      target_range == RANGE_DRAIN -> slot_cycle inside {[ISSUE_CYCLES + ACCEPT_DELAY + 1 : SLOT_CYCLES - 2]};
      target_range == RANGE_SLOT_END -> slot_cycle == SLOT_CYCLES - 1;
      target_range != NO_TARGET && target_range != RANGE_TAIL -> slot < slots;
      target_range == RANGE_TAIL -> slot == slots;
    }

    constraint c_epoch {late_epochs inside {[0 : late_max]};}

    function new(int seed, int w_value);
      w = w_value;
      slots = acf_rx_model_pkg::epoch_slots(w_value);
      fixed_kind = NO_TARGET;
      late_max = 0;
      target_phase = NO_TARGET;
      target_slot = NO_TARGET;
      target_range = NO_TARGET;
      step = 0;
      this.srandom(seed);
    endfunction

    // Turn the epoch phase into a frame and an aligner pair after the primer
    function void post_randomize();
      int offset;
      step++;
      epoch = w + 1 + late_epochs + ((phase < FIRST_OUT_PHASE) ? 1 : 0);
      offset = phase - ((kind == FLUSH_SRST) ? SRST_TO_PHASE : LOSS_TO_PHASE);
      frame = epoch;
      if (offset < 0) begin
        frame--;
        offset += EPOCH_CYCLES;
      end
      pair = offset;
    endfunction

    function string describe();
      return $sformatf(
          "flush %0d: %s in epoch %0d phase %0d (slot %0d cycle %0d), pair %0d of frame %0d of the lock",
          step, kind == FLUSH_SRST ? "soft reset" : "loss of frame", epoch, phase, slot,
          slot_cycle, pair, frame);
    endfunction
  endclass

  // Flushes seen in the model, by kind, window, slot and slot cycle
  class acf_flush_cover;
    int kind;
    int window_case;
    int slot_w2;
    int slot_w6;
    int slot_cycle;
    int range;
    int phase;
    int samples;

    covergroup flush_cg;
      coverpoint kind {bins loss = {FLUSH_LOSS}; bins srst = {FLUSH_SRST};}
      coverpoint window_case {bins w2 = {0}; bins w6 = {1};}
      coverpoint slot_w2 {bins slot[] = {[0 : 5]}; bins tail = {6};}
      coverpoint slot_w6 {bins slot[] = {[0 : 4]}; bins tail = {5};}
      coverpoint range {bins range[] = {[0 : RANGES]};}
      kind_window: cross kind, window_case;
    endgroup

    function new();
      samples = 0;
      flush_cg = new();
    endfunction

    function void take(int kind_value, int w, int phase_value);
      int slots;
      int slot;
      slots = acf_rx_model_pkg::epoch_slots(w);
      slot = phase_value / SLOT_CYCLES;
      if (slot > slots) slot = slots;
      kind = kind_value;
      window_case = (w == W_MAX) ? 1 : ((w == W_MIN) ? 0 : -1);
      slot_w2 = (w == W_MIN) ? slot : -1;
      slot_w6 = (w == W_MAX) ? slot : -1;
      slot_cycle = (slot < slots) ? phase_value - SLOT_CYCLES * slot : -1;
      range = (slot < slots) ? range_of(slot_cycle) : RANGE_TAIL;
      phase = phase_value;
      samples++;
      flush_cg.sample();
    endfunction
  endclass

  // Every epoch phase by kind and window, built only by the sweep tests
  class acf_flush_sweep_cover;
    int flush_case;
    int phase;
    int slot_cycle;

    covergroup sweep_cg;
      coverpoint flush_case {bins loss_w2 = {0}; bins srst_w2 = {1}; bins loss_w6 = {2}; bins srst_w6 = {3};}
      coverpoint phase {bins phase[] = {[0 : EPOCH_CYCLES - 1]};}
      coverpoint slot_cycle {bins cycle[] = {[0 : SLOT_CYCLES - 1]};}
      case_cycle: cross flush_case, slot_cycle;
      case_phase: cross flush_case, phase;
    endgroup

    function new();
      sweep_cg = new();
    endfunction

    function void take(int kind_value, int w, int phase_value);
      int slot;
      slot = phase_value / SLOT_CYCLES;
      flush_case = 2 * ((w == W_MAX) ? 1 : 0) + kind_value;
      phase = phase_value;
      slot_cycle = (slot < acf_rx_model_pkg::epoch_slots(w)) ?
          phase_value - SLOT_CYCLES * slot : -1;
      sweep_cg.sample();
    endfunction
  endclass

endpackage
