// Monitor and interrupt checks

package acf_tb_mon_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_tb_pkg::*;
  import acf_tb_rx_pkg::*;
  import acf_tb_top_pkg::*;

  import "DPI-C" function int acf_regs_lookup(input string name, output int unsigned value);
  import "DPI-C" function int unsigned acf_regs_underrun_offset(input int channel);
  import "DPI-C" function int unsigned acf_regs_tx_drop_offset(input int channel);

  // Counter numbering, in the order of the register map
  localparam int MON_COUNTERS = 17;
  localparam int MON_RX_COUNTERS = 9;
  localparam int MON_UNDERRUN_FIRST = 9;
  localparam int MON_TX_DROP_FIRST = 13;
  localparam int MON_CORR_ONES = 0;
  localparam int MON_CORR_ZEROS = 1;
  localparam int MON_UNCORR = 2;
  localparam int MON_DEFERRED = 3;
  localparam int MON_LOF_EVENTS = 4;
  localparam int MON_GCC_DROP = 5;
  localparam int MON_BEI_ACC = 6;
  localparam int MON_PRBS_ERR = 7;
  localparam int MON_RX_FRAMES = 8;
  localparam string MON_COUNTER_NAMES[MON_RX_COUNTERS] = '{
      "CORR_ONES", "CORR_ZEROS", "UNCORR", "DEFERRED", "LOF_EVENTS", "GCC_DROP", "BEI_ACC",
      "PRBS_ERR", "RX_FRAMES"
  };
  localparam string MON_EVENT_NAMES[IRQ_W] = '{
      "UNCORR", "DEFER", "UNDERRUN", "TX_DROP", "GCC_DROP", "LOF", "LOMF", "BDI", "BEI",
      "MODE_MISMATCH", "PRBS_ERR"
  };
  localparam int MON_EVENT_BITS[IRQ_W] = '{
      IRQ_UNCORR, IRQ_DEFER, IRQ_UNDERRUN, IRQ_TX_DROP, IRQ_GCC_DROP, IRQ_LOF, IRQ_LOMF, IRQ_BDI,
      IRQ_BEI, IRQ_MODE_MISMATCH, IRQ_PRBS_ERR
  };
  localparam logic [31:0] MON_COUNTER_MAX = 32'hFFFF_FFFF;

  // Cycles from the event of each counter to the first read that shows it, as the
  // interface specification gives them (section Counter and interrupt timing). The receive
  // ones come with the receive environment.
  localparam int SHOW_UNDERRUN = 2;
  localparam int SHOW_TX_DROP = 2;
  localparam int MON_SHOW[MON_COUNTERS] = '{
      SHOW_CORR, SHOW_CORR, SHOW_FRAME_END, SHOW_DEFERRED, SHOW_LOF, SHOW_GCC_DROP, SHOW_BEI,
      SHOW_PRBS, SHOW_FRAME_END, SHOW_UNDERRUN, SHOW_UNDERRUN, SHOW_UNDERRUN, SHOW_UNDERRUN,
      SHOW_TX_DROP, SHOW_TX_DROP, SHOW_TX_DROP, SHOW_TX_DROP
  };

  // Cycles from the event of each interrupt bit to the first IRQ_STATUS read that shows it.
  // LOMF, RX_BDI and MODE_MISMATCH count from the receive boundary of their frame.
  localparam int SHOW_FRAME_FLAG = 3;
  localparam int MON_IRQ_SHOW[IRQ_W] = '{
      SHOW_FRAME_END, SHOW_DEFERRED, SHOW_UNDERRUN, SHOW_TX_DROP, SHOW_GCC_DROP, SHOW_LOF,
      SHOW_FRAME_FLAG, SHOW_FRAME_FLAG, SHOW_BEI, SHOW_FRAME_FLAG, SHOW_PRBS
  };
  localparam int MON_SHOW_LIMIT = 6;

  typedef struct {
    int cycle;
    logic [31:0] value;
  } mon_read_t;

  function automatic logic [31:0] saturating_add(logic [31:0] value, longint amount);
    longint sum;
    sum = longint'(value) + amount;
    return sum > longint'(MON_COUNTER_MAX) ? MON_COUNTER_MAX : 32'(sum);
  endfunction

  // Register header, read through its C text
  // Counter flops, interrupt state and deposits, exchanged with the testbench module.
  // The tests run in a class, so the module copies the design's flops into this
  // object and applies the deposits that the tests request.
  class acf_mon_probe;
    logic [31:0] value[MON_COUNTERS];
    longint increment[MON_COUNTERS];
    logic [IRQ_W-1:0] irq_status;
    bit deposit_request;
    int deposit_index;
    logic [31:0] deposit_value;
    int syn_inv_slots;
    int timing_words;
  endclass

  acf_mon_probe mon_probe = new();

  class acf_mon_header;
    acf_tb_report report;

    function new(acf_tb_report report_in);
      report = report_in;
    endfunction

    function int unsigned get(string name);
      int unsigned value;
      if (acf_regs_lookup(name, value) == 0) begin
        report.check(1'b0, $sformatf("register header lacks %s", name));
        return 0;
      end
      return value;
    endfunction

    function logic [11:0] offset(string register_name);
      return 12'(get({"ACF_", register_name, "_OFFSET"}));
    endfunction

    function int shift(string field);
      return int'(get({"ACF_", field, "_SHIFT"}));
    endfunction

    function logic [31:0] mask(string field);
      return get({"ACF_", field, "_MASK"});
    endfunction

    function int irq_bit(int index);
      return int'(get({"ACF_IRQ_", MON_EVENT_NAMES[index], "_BIT"}));
    endfunction

    function string counter_name(int index);
      if (index >= MON_TX_DROP_FIRST) return $sformatf("TX_DROP%0d", index - MON_TX_DROP_FIRST);
      if (index >= MON_UNDERRUN_FIRST) return $sformatf("UNDERRUN%0d", index - MON_UNDERRUN_FIRST);
      return MON_COUNTER_NAMES[index];
    endfunction

    function logic [11:0] counter_offset(int index);
      if (index >= MON_TX_DROP_FIRST) return 12'(acf_regs_tx_drop_offset(index - MON_TX_DROP_FIRST));
      if (index >= MON_UNDERRUN_FIRST) return 12'(acf_regs_underrun_offset(index - MON_UNDERRUN_FIRST));
      return offset(MON_COUNTER_NAMES[index]);
    endfunction

    function void same(string what, longint header_value, longint bench_value);
      report.check(header_value == bench_value, $sformatf(
                   "register header gives %s as 0x%0h, the testbench uses 0x%0h", what,
                   header_value, bench_value));
    endfunction

    // Compare the header with the constants the top-level testbench is written with
    function void check_testbench();
      logic [11:0] bench_counters[MON_RX_COUNTERS];
      bench_counters = '{
          REG_CORR_ONES, REG_CORR_ZEROS, REG_UNCORR, REG_DEFERRED, REG_LOF_EVENTS, REG_GCC_DROP,
          REG_BEI_ACC, REG_PRBS_ERR, REG_RX_FRAMES
      };

      // Offsets
      same("ID offset", offset("ID"), REG_ID);
      same("CTRL offset", offset("CTRL"), REG_CTRL);
      same("TX_CFG offset", offset("TX_CFG"), REG_TX_CFG);
      same("RX_CFG offset", offset("RX_CFG"), REG_RX_CFG);
      same("ALIGN_CFG offset", offset("ALIGN_CFG"), REG_ALIGN_CFG);
      same("LINE_CFG offset", offset("LINE_CFG"), REG_LINE_CFG);
      same("ERR_GAP offset", offset("ERR_GAP"), REG_ERR_GAP);
      same("ERR_BURST offset", offset("ERR_BURST"), REG_ERR_BURST);
      same("IRQ_STATUS offset", offset("IRQ_STATUS"), REG_IRQ_STATUS);
      same("IRQ_MASK offset", offset("IRQ_MASK"), REG_IRQ_MASK);
      same("STATUS offset", offset("STATUS"), REG_STATUS);
      foreach (bench_counters[i])
        same({MON_COUNTER_NAMES[i], " offset"}, counter_offset(i), bench_counters[i]);
      for (int c = 0; c < CHANNELS; c++) begin
        same(counter_name(MON_UNDERRUN_FIRST + c), counter_offset(MON_UNDERRUN_FIRST + c),
             REG_UNDERRUN + 12'(4 * c));
        same(counter_name(MON_TX_DROP_FIRST + c), counter_offset(MON_TX_DROP_FIRST + c),
             REG_TX_DROP + 12'(4 * c));
      end

      // Reset values
      same("ID value", get("ACF_ID_VALUE"), ID_VALUE);
      same("CTRL reset", get("ACF_CTRL_RESET"), reset_value(REG_CTRL));
      same("TX_CFG reset", get("ACF_TX_CFG_RESET"), reset_value(REG_TX_CFG));
      same("RX_CFG reset", get("ACF_RX_CFG_RESET"), reset_value(REG_RX_CFG));
      same("ALIGN_CFG reset", get("ACF_ALIGN_CFG_RESET"), reset_value(REG_ALIGN_CFG));
      same("ALIGN_CFG reset of the receive model", get("ACF_ALIGN_CFG_RESET"), ALIGN_CFG_RESET);
      same("LINE_CFG reset", get("ACF_LINE_CFG_RESET"), reset_value(REG_LINE_CFG));
      same("ERR_GAP reset", get("ACF_ERR_GAP_RESET"), reset_value(REG_ERR_GAP));
      same("ERR_BURST reset", get("ACF_ERR_BURST_RESET"), reset_value(REG_ERR_BURST));
      same("IRQ_STATUS reset", get("ACF_IRQ_STATUS_RESET"), reset_value(REG_IRQ_STATUS));
      same("IRQ_MASK reset", get("ACF_IRQ_MASK_RESET"), reset_value(REG_IRQ_MASK));

      // Writable bits
      same("CTRL fields", mask("CTRL_TX_SRST") | mask("CTRL_RX_SRST"), write_mask(REG_CTRL));
      same("TX_CFG fields", mask("TX_CFG_CHAN") | mask("TX_CFG_FEC_BYPASS"), write_mask(REG_TX_CFG));
      same("RX_CFG fields", mask("RX_CFG_W") | mask("RX_CFG_FEC_BYPASS"), write_mask(REG_RX_CFG));
      same("ALIGN_CFG fields", mask("ALIGN_CFG_T") | mask("ALIGN_CFG_N_LOCK") |
           mask("ALIGN_CFG_N_LOSS"), write_mask(REG_ALIGN_CFG));
      same("LINE_CFG fields", mask("LINE_CFG_PRBS_GEN_EN") | mask("LINE_CFG_PRBS_CHK_EN") |
           mask("LINE_CFG_LINE_LOOPBACK") | mask("LINE_CFG_CLIENT_LOOPBACK") |
           mask("LINE_CFG_ERR_RATIO_EN") | mask("LINE_CFG_ERR_BURST_EN"), write_mask(REG_LINE_CFG));
      same("ERR_GAP fields", mask("ERR_GAP_G"), write_mask(REG_ERR_GAP));
      same("ERR_BURST fields", mask("ERR_BURST_POS") | mask("ERR_BURST_LEN") |
           mask("ERR_BURST_WORD"), write_mask(REG_ERR_BURST));
      same("IRQ_MASK fields", get("ACF_IRQ_ALL_MASK"), write_mask(REG_IRQ_MASK));

      // Field positions
      same("CTRL.TX_SRST", shift("CTRL_TX_SRST"), CTRL_TX_SRST);
      same("CTRL.RX_SRST", shift("CTRL_RX_SRST"), CTRL_RX_SRST);
      same("TX_CFG.CHAN", mask("TX_CFG_CHAN"), 32'h3);
      same("TX_CFG.FEC_BYPASS", shift("TX_CFG_FEC_BYPASS"), 2);
      same("RX_CFG.W", mask("RX_CFG_W"), 32'h7);
      same("RX_CFG.FEC_BYPASS", shift("RX_CFG_FEC_BYPASS"), 3);
      same("ALIGN_CFG.T", mask("ALIGN_CFG_T"), 32'h0000_000F);
      same("ALIGN_CFG.N_LOCK", mask("ALIGN_CFG_N_LOCK"), 32'h0000_0F00);
      same("ALIGN_CFG.N_LOSS", mask("ALIGN_CFG_N_LOSS"), 32'h000F_0000);
      same("LINE_CFG.PRBS_GEN_EN", shift("LINE_CFG_PRBS_GEN_EN"), LINE_PRBS_GEN);
      same("LINE_CFG.PRBS_CHK_EN", shift("LINE_CFG_PRBS_CHK_EN"), LINE_PRBS_CHK);
      same("LINE_CFG.LINE_LOOPBACK", shift("LINE_CFG_LINE_LOOPBACK"), LINE_LOOPBACK);
      same("LINE_CFG.ERR_RATIO_EN", shift("LINE_CFG_ERR_RATIO_EN"), LINE_ERR_RATIO);
      same("LINE_CFG.ERR_BURST_EN", shift("LINE_CFG_ERR_BURST_EN"), LINE_ERR_BURST);
      same("ERR_BURST.POS", mask("ERR_BURST_POS"), 32'h0000_07FF);
      same("ERR_BURST.LEN", mask("ERR_BURST_LEN"), 32'h007F_F000);
      same("ERR_BURST.WORD", mask("ERR_BURST_WORD"), 32'hFF80_0000);
      same("STATUS.ALIGN_STATE", mask("STATUS_ALIGN_STATE"), 32'h3);
      same("STATUS.IN_FRAME", shift("STATUS_IN_FRAME"), STATUS_IN_FRAME);
      same("STATUS.LOF", shift("STATUS_LOF"), STATUS_LOF);
      same("STATUS.MODE_MISMATCH", shift("STATUS_MODE_MISMATCH"), STATUS_MODE_MISMATCH);

      // Values and limits
      same("hunt state", get("ACF_ALIGN_HUNT"), ALIGN_HUNT);
      same("presync state", get("ACF_ALIGN_PRESYNC"), ALIGN_PRESYNC);
      same("sync state", get("ACF_ALIGN_SYNC"), ALIGN_SYNC);
      same("loss state", get("ACF_ALIGN_LOSS"), ALIGN_LOSS);
      same("1x400G code", get("ACF_CHAN_1X400G"), CHAN_1X400);
      same("2x200G code", get("ACF_CHAN_2X200G"), CHAN_2X200);
      same("4x100G code", get("ACF_CHAN_4X100G"), CHAN_4X100);
      same("lowest W", get("ACF_RX_CFG_W_MIN"), W_MIN);
      same("highest W", get("ACF_RX_CFG_W_MAX"), W_MAX);
      same("highest T", get("ACF_ALIGN_CFG_T_MAX"), 8);
      same("lowest G", get("ACF_ERR_GAP_G_MIN"), 100);
      same("counter limit", get("ACF_COUNTER_MAX"), MON_COUNTER_MAX);
      foreach (MON_EVENT_NAMES[i]) same({"interrupt bit of ", MON_EVENT_NAMES[i]}, irq_bit(i), MON_EVENT_BITS[i]);
      same("interrupt bits", get("ACF_IRQ_ALL_MASK"), (1 << IRQ_W) - 1);
    endfunction
  endclass

  // One counter: its flop after every edge, the increments it was given, reads and deposits
  class acf_mon_counter;
    string name;
    logic [11:0] addr;
    acf_tb_report report;
    int after_base;
    logic [31:0] after[$];
    int increment_base;
    longint increments[$];
    bit read_at[int];
    logic [31:0] read_value[int];
    logic [31:0] deposits[int];
    longint model[int];
    bit has_model;
    int show;
    int last_increment;
    int reads_meeting;
    int reads_after;
    int reads_saturating;
    int saturated_cycles;
    int shown;

    function new(string name_in, logic [11:0] addr_in, acf_tb_report report_in, int show_in);
      name = name_in;
      addr = addr_in;
      report = report_in;
      after_base = -1;
      increment_base = -1;
      has_model = 1'b0;
      show = show_in;
      last_increment = -1;
    endfunction

    // Record the flop after edge cycle - 1 and the increment given at edge cycle
    function void sample(int cycle, logic [31:0] value, longint increment);
      if (after_base < 0) begin
        after_base = cycle - 1;
        increment_base = cycle;
      end
      after.push_back(value);
      increments.push_back(increment);
      if (increment != 0) last_increment = cycle;
    endfunction

    function bit sampled(int cycle);
      return after_base >= 0 && cycle >= after_base && cycle - after_base < after.size();
    endfunction

    function logic [31:0] after_edge(int cycle);
      return after[cycle-after_base];
    endfunction

    function longint increment_at(int cycle);
      if (increment_base < 0 || cycle < increment_base || cycle - increment_base >= increments.size())
        return 0;
      return increments[cycle-increment_base];
    endfunction

    function longint model_at(int cycle);
      return model.exists(cycle) ? model[cycle] : 0;
    endfunction

    function void add_model(int cycle, longint amount);
      if (amount == 0) return;
      has_model = 1'b1;
      if (model.exists(cycle)) model[cycle] += amount;
      else model[cycle] = amount;
    endfunction

    function void note_read(int cycle, logic [31:0] value);
      read_at[cycle] = 1'b1;
      read_value[cycle] = value;
    endfunction

    // Amount added at the edge that ends a cycle, so that a model event shows in the read
    // show cycles after it
    function longint amount_at(bit use_model, int cycle);
      return use_model ? model_at(cycle + 1 - show) : increment_at(cycle);
    endfunction

    // Replay the counter rule from a read at first: a read returns the value held before its
    // cycle and leaves that cycle's increment, every sum saturates, a deposit overrides.
    // Count the reads, and the flop values when asked, that differ from the replay.
    function int replay(int first, int last, bit use_model, bit compare_flop, bit final_pass,
                        bit count_cases, string source);
      logic [31:0] value;
      int wrong;
      wrong = 0;
      value = '0;
      for (int c = first; c <= last; c++) begin
        longint amount;
        logic [31:0] held;
        amount = amount_at(use_model, c);
        held = value;
        if (read_at.exists(c)) begin
          if (c > first) begin
            if (read_value[c] != held) wrong++;
            if (final_pass)
              report.check(read_value[c] == held, $sformatf(
                           "case %s cycle %0d: read expected %0d (%s), got %0d", name, c, held,
                           source, read_value[c]));
            if (count_cases && amount != 0) reads_meeting++;
            else if (count_cases && amount_at(use_model, c - 1) != 0) reads_after++;
            if (count_cases && amount != 0 && longint'(held) + amount > longint'(MON_COUNTER_MAX))
              reads_saturating++;
          end
          value = saturating_add('0, amount);
        end else begin
          if (count_cases && longint'(value) + amount > longint'(MON_COUNTER_MAX))
            saturated_cycles++;
          value = saturating_add(value, amount);
        end
        if (deposits.exists(c)) value = deposits[c];
        if (compare_flop && c > first && sampled(c) && after_edge(c) !== value) begin
          wrong++;
          if (final_pass && shown < MON_SHOW_LIMIT) begin
            shown++;
            report.note($sformatf("case %s cycle %0d: counter expected %0d (%s), flop holds %0d",
                                  name, c, value, source, after_edge(c)));
          end
          value = after_edge(c);
        end
      end
      return wrong;
    endfunction

    function int first_read(int from);
      int first;
      first = -1;
      foreach (read_at[c])
        if (c >= from && (first < 0 || c < first)) first = c;
      return first;
    endfunction

    // Check every read and flop value against the counter rule with the increments the
    // counter was given, then every read against the model
    function void check(int from, int last, bit need_model);
      int first;
      int wrong;
      first = first_read(from);
      if (first < 0 || last <= first) begin
        report.check(1'b0, $sformatf("%s: no read from cycle %0d on", name, from));
        return;
      end
      wrong = replay(first, last, 1'b0, 1'b1, 1'b1, 1'b1, "counter rule");
      report.check(wrong == 0, $sformatf(
                   "%s: %0d reads and flop values differ from the counter rule between cycles %0d and %0d",
                   name, wrong, first, last));
      report.note($sformatf(
                  "%s: %0d reads from cycle %0d, %0d in an increment cycle, %0d of them where it would saturate, %0d in the cycle after one, %0d cycles at saturation",
                  name, read_at.size(), first, reads_meeting, reads_saturating, reads_after,
                  saturated_cycles));
      if (!need_model) return;
      if (!has_model) report.note($sformatf("%s: the model made no step, so every read must be zero", name));
      wrong = replay(first, last, 1'b1, 1'b0, 1'b1, 1'b0, "model");
      report.check(wrong == 0, $sformatf(
                   "%s: %0d reads differ from the model with the event shown %0d cycles later",
                   name, wrong, show));
      report.note($sformatf("%s: %0d reads checked against the model, events shown after %0d cycles",
                            name, read_at.size() - 1, show));
    endfunction

    // Total of the reads from a cycle on
    function longint read_total(int from);
      longint total;
      total = 0;
      foreach (read_value[c]) if (c >= from) total += read_value[c];
      return total;
    endfunction
  endclass

  // Exact-cycle register reads over the shared APB port
  class acf_mon_bus;
    tb_vif_t vif;
    acf_tb_log log;
    acf_tb_report report;

    function new(tb_vif_t vif_in, acf_tb_log log_in, acf_tb_report report_in);
      vif = vif_in;
      log = log_in;
      report = report_in;
    endfunction

    // Complete an access in a chosen cycle, or as soon as possible after it has passed
    task access_at(bit write, logic [11:0] addr, logic [31:0] data, int target,
                   output logic [31:0] rdata, output int cycle);
      do @(negedge vif.clk); while (vif.cycle < target - 1);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? data : 32'h0;
      vif.pstrb = write ? 4'hF : 4'h0;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      @(posedge vif.clk);
      cycle = vif.cycle;
      rdata = vif.prdata;
      report.check(vif.pready === 1'b1 && vif.pslverr === 1'b0, $sformatf(
                   "cycle %0d: access to 0x%03h with pready %b pslverr %b", cycle, addr, vif.pready,
                   vif.pslverr));
      log.apb.push_back('{cycle: cycle, addr: addr, data: write ? data : rdata,
                          strb: write ? 4'hF : 4'h0, write: write, slverr: vif.pslverr});
      @(negedge vif.clk);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.pstrb = '0;
    endtask
  endclass

  // Interrupt status, mask and pin after every edge, and the bits that the model sets
  class acf_mon_irq;
    acf_tb_report report;
    int base;
    logic [IRQ_W-1:0] status[$];
    logic irq_pin[$];
    logic [IRQ_W-1:0] clears[int];
    logic [IRQ_W-1:0] mask_writes[int];
    logic [31:0] status_reads[int];
    logic [IRQ_W-1:0] sets[int];
    int model_events[IRQ_W];
    int clears_meeting[IRQ_W];
    int clears_other[IRQ_W];
    int masks_meeting[IRQ_W];
    int clears_free[IRQ_W];
    int enabled_high[IRQ_W];
    int disabled_low[IRQ_W];
    int shown;

    function new(acf_tb_report report_in);
      report = report_in;
      base = -1;
    endfunction

    // Record status and pin after edge cycle - 1
    function void sample(int cycle, logic [IRQ_W-1:0] status_now, logic pin);
      if (base < 0) base = cycle - 1;
      status.push_back(status_now);
      irq_pin.push_back(pin);
    endfunction

    function bit sampled(int cycle);
      return base >= 0 && cycle - 1 - base >= 0 && cycle - 1 - base < status.size();
    endfunction

    // Status flop and pin as they are during a cycle
    function logic [IRQ_W-1:0] status_in(int cycle);
      return status[cycle-1-base];
    endfunction

    function logic pin_in(int cycle);
      return irq_pin[cycle-1-base];
    endfunction

    // Mask in use during a cycle, a write acting from the cycle after it
    function logic [IRQ_W-1:0] mask_in(int cycle);
      logic [IRQ_W-1:0] mask;
      int latest;
      mask = '0;
      latest = -1;
      foreach (mask_writes[c])
      if (c < cycle && c > latest) begin
        mask = mask_writes[c];
        latest = c;
      end
      return mask;
    endfunction

    // Model event of a bit, shown in the read the specified number of cycles later
    function void add_event(int index, int cycle);
      int edge_cycle;
      edge_cycle = cycle + MON_IRQ_SHOW[index] - 1;
      model_events[index]++;
      if (sets.exists(edge_cycle)) sets[edge_cycle] |= IRQ_W'(1 << index);
      else sets[edge_cycle] = IRQ_W'(1 << index);
    endfunction

    // Predict IRQ_STATUS from the write that cleared every bit in cycle first, set by the
    // model events and cleared by writes of one, an event in the clearing cycle winning.
    // Check every read, the flop and irq in every cycle against the prediction.
    function void check(int first, int last);
      logic [IRQ_W-1:0] value;
      int wrong_reads;
      int wrong_flop;
      int wrong_pin;
      int reads;
      wrong_reads = 0;
      wrong_flop = 0;
      wrong_pin = 0;
      reads = 0;
      report.check(clears.exists(first) && clears[first] == '1, $sformatf(
                   "cycle %0d: the prediction of IRQ_STATUS starts without a write clearing every bit",
                   first));
      value = '0;
      for (int c = first; c <= last; c++) begin
        logic [IRQ_W-1:0] clear;
        logic [IRQ_W-1:0] set;
        logic [IRQ_W-1:0] mask;

        // Register during cycle c
        if (c > first) begin
          if (status_reads.exists(c)) begin
            reads++;
            if (status_reads[c] != 32'(value)) begin
              wrong_reads++;
              report.check(1'b0, $sformatf("case IRQ_STATUS cycle %0d: read expected 0x%03h, got 0x%08h",
                                           c, value, status_reads[c]));
            end
          end
          if (sampled(c)) begin
            mask = mask_in(c);
            if (status_in(c) !== value) begin
              wrong_flop++;
              if (shown < MON_SHOW_LIMIT) begin
                shown++;
                report.note($sformatf("case IRQ_STATUS cycle %0d: expected 0x%03h, flop holds 0x%03h",
                                      c, value, status_in(c)));
              end
            end
            if (pin_in(c) !== ((value & mask) != '0)) begin
              wrong_pin++;
              if (shown < MON_SHOW_LIMIT) begin
                shown++;
                report.note($sformatf("case irq cycle %0d: expected %0d (status 0x%03h, mask 0x%03h), got %b",
                                      c, (value & mask) != '0, value, mask, pin_in(c)));
              end
            end
            for (int b = 0; b < IRQ_W; b++) begin
              if (value[b] && mask == IRQ_W'(1 << b) && pin_in(c)) enabled_high[b]++;
              if (value[b] && mask == '0 && !pin_in(c)) disabled_low[b]++;
            end
          end
        end

        // Edge at the end of cycle c
        clear = clears.exists(c) ? clears[c] : '0;
        set = sets.exists(c) ? sets[c] : '0;
        for (int b = 0; b < IRQ_W; b++) begin
          if (c > first && clear[b] && set[b]) clears_meeting[b]++;
          if (c > first && !clear[b] && (clear & ~IRQ_W'(1 << b)) != '0 && set[b]) clears_other[b]++;
          if (c > first && mask_writes.exists(c) && set[b]) masks_meeting[b]++;
          if (c > first && clear[b] && !set[b] && value[b]) clears_free[b]++;
        end
        value = (value & ~clear) | set;
      end
      report.check(reads > 0 && wrong_reads == 0, $sformatf(
                   "IRQ_STATUS: %0d of %0d reads between cycles %0d and %0d differ from the model",
                   wrong_reads, reads, first, last));
      report.check(wrong_flop == 0, $sformatf("IRQ_STATUS differs from the model in %0d cycles",
                                              wrong_flop));
      report.check(wrong_pin == 0, $sformatf(
                   "irq differs from the enabled bits of the model in %0d cycles", wrong_pin));
    endfunction
  endclass

endpackage
