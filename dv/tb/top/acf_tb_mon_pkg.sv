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

  // Model to counter delays searched, wide enough for counts taken at a frame end
  localparam int MON_DELAY_LOW = -FRAME_WORDS - 16;
  localparam int MON_DELAY_HIGH = 48;
  localparam int MON_EVENT_LAG_HIGH = 3;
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
    logic [IRQ_W-1:0] irq_events;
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
    int delay;
    int last_increment;
    int reads_meeting;
    int reads_after;
    int saturated_cycles;
    int shown;

    function new(string name_in, logic [11:0] addr_in, acf_tb_report report_in);
      name = name_in;
      addr = addr_in;
      report = report_in;
      after_base = -1;
      increment_base = -1;
      has_model = 1'b0;
      delay = 0;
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

    function longint amount_at(bit use_model, int cycle);
      return use_model ? model_at(cycle - delay) : increment_at(cycle);
    endfunction

    // Find the one delay that maps the model onto the increments the counter was given
    function bit fit_delay(int first, int last);
      int best;
      int fewest;
      fewest = -1;
      best = 0;
      for (int d = MON_DELAY_LOW; d <= MON_DELAY_HIGH; d++) begin
        int wrong;
        wrong = 0;
        for (int c = first; c <= last && (fewest < 0 || wrong < fewest); c++)
          if (model_at(c - d) != increment_at(c)) wrong++;
        if (fewest < 0 || wrong < fewest) begin
          fewest = wrong;
          best = d;
        end
        if (wrong == 0) break;
      end
      delay = best;
      if (fewest == 0) begin
        report.note($sformatf("%s: the counter is given each model step %0d cycles after the model",
                              name, delay));
        return 1'b1;
      end
      report.note($sformatf(
                  "%s: no delay between %0d and %0d maps the model onto the increments cycle by cycle, closest %0d with %0d cycles wrong",
                  name, MON_DELAY_LOW, MON_DELAY_HIGH, best, fewest));
      for (int c = first; c <= last && shown < MON_SHOW_LIMIT; c++)
        if (model_at(c - best) != increment_at(c)) begin
          shown++;
          report.note($sformatf("%s cycle %0d: model step %0d, counter given %0d", name, c,
                                model_at(c - best), increment_at(c)));
        end
      return 1'b0;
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

    // Fit one delay that gives every read, when the increments only agree with the model
    // between reads
    function bit fit_reads(int first, int last);
      int best;
      int fewest;
      fewest = -1;
      best = 0;
      for (int d = MON_DELAY_LOW; d <= MON_DELAY_HIGH; d++) begin
        int wrong;
        delay = d;
        wrong = replay(first, last, 1'b1, 1'b0, 1'b0, 1'b0, "model");
        if (fewest < 0 || wrong < fewest) begin
          fewest = wrong;
          best = d;
        end
        if (wrong == 0) break;
      end
      delay = best;
      return fewest == 0;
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
                  "%s: %0d reads from cycle %0d, %0d in an increment cycle, %0d in the cycle after one, %0d cycles at saturation",
                  name, read_at.size(), first, reads_meeting, reads_after, saturated_cycles));
      if (!need_model) return;
      if (!has_model) begin
        report.note($sformatf("%s: the model made no step, so every read must be zero", name));
        delay = 0;
      end else if (!fit_delay(first, last)) begin
        if (!fit_reads(first, last)) begin
          report.check(1'b0, $sformatf(
                       "%s: no delay between %0d and %0d gives every read from the model, closest %0d",
                       name, MON_DELAY_LOW, MON_DELAY_HIGH, delay));
        end else begin
          report.note($sformatf("%s: every read agrees with the model %0d cycles later", name,
                                delay));
        end
      end
      wrong = replay(first, last, 1'b1, 1'b0, 1'b1, 1'b0, "model");
      report.check(wrong == 0, $sformatf("%s: %0d reads differ from the model", name, wrong));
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

  // Interrupt status, mask and pin after every edge, with the events given to the unit
  class acf_mon_irq;
    acf_tb_report report;
    int base;
    logic [IRQ_W-1:0] status[$];
    logic irq_pin[$];
    logic [IRQ_W-1:0] events[$];
    logic [IRQ_W-1:0] clears[int];
    logic [IRQ_W-1:0] mask_writes[int];
    logic [31:0] status_reads[int];
    int lag;
    int pin_lag;
    int clears_meeting[IRQ_W];
    int clears_free[IRQ_W];
    int enabled_high[IRQ_W];
    int disabled_low[IRQ_W];
    int shown;

    function new(acf_tb_report report_in);
      report = report_in;
      base = -1;
    endfunction

    // Record status and pin after edge cycle - 1 and the events given at edge cycle
    function void sample(int cycle, logic [IRQ_W-1:0] status_now, logic pin,
                         logic [IRQ_W-1:0] events_now);
      if (base < 0) base = cycle - 1;
      status.push_back(status_now);
      irq_pin.push_back(pin);
      events.push_back(events_now);
    endfunction

    function logic [IRQ_W-1:0] event_at(int cycle);
      if (cycle - 1 < base || cycle - 1 - base >= events.size()) return '0;
      return events[cycle-1-base];
    endfunction

    function logic [IRQ_W-1:0] mask_at(int cycle);
      logic [IRQ_W-1:0] mask;
      mask = '0;
      foreach (mask_writes[c]) if (c <= cycle) mask = mask_writes[c];
      return mask;
    endfunction

    // Replay set by event and clear by write one, an event in the clearing cycle winning
    function int replay(int first, int last, int event_lag, bit final_pass);
      logic [IRQ_W-1:0] value;
      int wrong;
      wrong = 0;
      value = status[first-base];
      for (int c = first + 1; c <= last; c++) begin
        logic [IRQ_W-1:0] clear;
        logic [IRQ_W-1:0] set;
        clear = clears.exists(c) ? clears[c] : '0;
        set = event_at(c - event_lag);
        if (final_pass && status_reads.exists(c))
          report.check(status_reads[c][IRQ_W-1:0] == value && status_reads[c][31:IRQ_W] == '0,
                       $sformatf("case IRQ_STATUS cycle %0d: read expected 0x%03h, got 0x%08h", c,
                                 value, status_reads[c]));
        if (final_pass)
          for (int b = 0; b < IRQ_W; b++) begin
            if (clear[b] && set[b]) clears_meeting[b]++;
            if (clear[b] && !set[b]) clears_free[b]++;
          end
        value = (value & ~clear) | set;
        if (status[c-base] !== value) begin
          wrong++;
          if (final_pass && shown < MON_SHOW_LIMIT) begin
            shown++;
            report.note($sformatf(
                        "case IRQ_STATUS cycle %0d: expected 0x%03h (clear 0x%03h, events 0x%03h), flop holds 0x%03h",
                        c, value, clear, set, status[c-base]));
          end
          value = status[c-base];
        end
      end
      return wrong;
    endfunction

    // irq is the OR of the enabled status bits, allowing one register stage
    function int check_pin(int first, int last, int stage, bit final_pass);
      int wrong;
      wrong = 0;
      for (int c = first + stage; c <= last; c++) begin
        logic [IRQ_W-1:0] enabled;
        logic [IRQ_W-1:0] mask;
        mask = mask_at(c - stage);
        enabled = status[c-stage-base] & mask;
        if (irq_pin[c-base] !== (enabled != '0)) begin
          wrong++;
          if (final_pass && shown < MON_SHOW_LIMIT) begin
            shown++;
            report.note($sformatf("case irq cycle %0d: expected %0d (status 0x%03h, mask 0x%03h), got %b",
                                  c, enabled != '0, status[c-stage-base], mask, irq_pin[c-base]));
          end
        end else if (final_pass) begin
          for (int b = 0; b < IRQ_W; b++) begin
            if (status[c-stage-base][b] && mask == (1 << b) && irq_pin[c-base]) enabled_high[b]++;
            if (status[c-stage-base][b] && mask == '0 && !irq_pin[c-base]) disabled_low[b]++;
          end
        end
      end
      return wrong;
    endfunction

    function void check(int first, int last);
      int fewest;
      int wrong;
      fewest = -1;
      lag = 0;
      for (int l = 0; l <= MON_EVENT_LAG_HIGH; l++) begin
        wrong = replay(first, last, l, 1'b0);
        if (fewest < 0 || wrong < fewest) begin
          fewest = wrong;
          lag = l;
        end
      end
      wrong = replay(first, last, lag, 1'b1);
      report.check(wrong == 0, $sformatf(
                   "IRQ_STATUS differs from set-by-event and write-one-to-clear in %0d cycles between %0d and %0d",
                   wrong, first, last));
      report.note($sformatf("IRQ_STATUS takes an event %0d cycles after the unit is given it", lag));
      fewest = -1;
      pin_lag = 0;
      for (int stage = 0; stage <= 1; stage++) begin
        wrong = check_pin(first, last, stage, 1'b0);
        if (fewest < 0 || wrong < fewest) begin
          fewest = wrong;
          pin_lag = stage;
        end
      end
      wrong = check_pin(first, last, pin_lag, 1'b1);
      report.check(wrong == 0, $sformatf("irq differs from the enabled status bits in %0d cycles",
                                         wrong));
      report.note($sformatf("irq follows the enabled status bits after %0d cycles", pin_lag));
    endfunction
  endclass

endpackage
