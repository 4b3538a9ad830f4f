// Top-level testbench environment

package acf_tb_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_model_pkg::*;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_TX_CFG = 12'h008;
  localparam logic [11:0] REG_RX_CFG = 12'h00C;
  localparam logic [11:0] REG_ALIGN_CFG = 12'h010;
  localparam logic [11:0] REG_LINE_CFG = 12'h014;
  localparam logic [11:0] REG_ERR_GAP = 12'h018;
  localparam logic [11:0] REG_ERR_BURST = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_MASK = 12'h024;
  localparam logic [11:0] REG_STATUS = 12'h028;
  localparam logic [11:0] REG_CORR_ONES = 12'h030;
  localparam logic [11:0] REG_PRBS_ERR = 12'h050;
  localparam logic [11:0] REG_RX_FRAMES = 12'h054;
  localparam logic [11:0] REG_UNDERRUN = 12'h060;
  localparam logic [11:0] REG_TX_DROP = 12'h070;

  localparam logic [31:0] ID_VALUE = 32'h4143_4631;
  localparam int RESET_RELEASE_CYCLES = 3;
  localparam int CTRL_TX_SRST = 0;
  localparam int LINE_PRBS_GEN = 0;
  localparam int LINE_LOOPBACK = 2;
  localparam int LINE_ERR_RATIO = 4;
  localparam int LINE_ERR_BURST = 5;

  localparam int FRAME_WORDS = int'(WORDS_PER_FRAME);
  localparam int FRAME_SLOTS = int'(SLOTS_PER_FRAME);
  localparam real CLOCK_PERIOD = 3.0;
  localparam int MAX_LATENCY = 32;
  localparam int LATENCY_SEARCH = 40;
  localparam int GCC_SEARCH = 64;
  localparam int OFFSET_SEARCH = 40;
  localparam int MAX_DETAILS = 4;
  // The GCC bytes end in line word 1
  localparam int FIRST_PAYLOAD_WORD = 3;
  // Word 0 of frame 0 after the block leaves rst_n in R, and after a TX_SRST release write
  localparam int FRAME0_AFTER_RESET = 11;
  localparam int FRAME0_AFTER_SRST = 12;
  // Lead of the receive state that BDI and BEI report before word 0 (L_BACK)
  localparam int L_BACK = 8;
  localparam int BEI_MAX = 65535;

  typedef virtual acf_tb_if tb_vif_t;

  typedef struct {
    int cycle;
    client_t data;
    logic [CHAN_W-1:0] dest;
  } client_beat_t;

  typedef struct {
    int cycle;
    logic [CHAN_W-1:0] dest;
  } client_stall_t;

  typedef struct {
    int cycle;
    logic [7:0] data;
  } gcc_beat_t;

  typedef struct {
    int cycle;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit write;
    bit slverr;
  } apb_access_t;

  // An APB access planned for one cycle, with the value it returned
  typedef struct {
    int cycle;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    string what;
  } timed_access_t;

  typedef struct {
    int start;
    int stop;
    int t0;
    int frames;
  } epoch_t;

  typedef struct {
    int cycle;
    int chan;
  } count_event_t;

  typedef struct {
    int cycle;
    bit bdi;
    int bei;
  } feedback_t;

  // Receive state behind the transmitted BDI and BEI, given by the receive model. A test
  // without a receive line leaves it unset, and every frame then carries BDI one and BEI zero.
  virtual class acf_feedback_source;
    pure virtual function bit bdi_at(longint cycle);
    pure virtual function bit lomf_alone_at(longint cycle);
    pure virtual function longint uncorr_between(longint after, longint upto);
    pure virtual function longint modelled_until();
  endclass

  // Writable bits of a register, zero for read-only or unmapped
  function automatic logic [31:0] write_mask(logic [11:0] addr);
    case (addr)
      REG_CTRL: return 32'h0000_0003;
      REG_TX_CFG: return 32'h0000_0007;
      REG_RX_CFG: return 32'h0000_000F;
      REG_ALIGN_CFG: return 32'h000F_0F0F;
      REG_LINE_CFG: return 32'h0000_003F;
      REG_ERR_GAP: return 32'h0000_FFFF;
      REG_ERR_BURST: return 32'hFFFF_F7FF;
      REG_IRQ_MASK: return 32'h0000_07FF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] reset_value(logic [11:0] addr);
    case (addr)
      REG_ID: return ID_VALUE;
      REG_RX_CFG: return 32'd6;
      REG_ALIGN_CFG: return 32'h0004_0208;
      REG_ERR_GAP: return 32'd100;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr <= REG_STATUS) return 1'b1;
    if (addr >= REG_CORR_ONES && addr <= REG_RX_FRAMES) return 1'b1;
    return addr >= REG_UNDERRUN && addr <= REG_TX_DROP + 12'hC;
  endfunction

  function automatic logic [31:0] merge_write(logic [31:0] old, logic [31:0] data, logic [3:0] strb,
                                              logic [31:0] mask);
    logic [31:0] bytes;
    for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strb[b]}};
    return (old & ~(bytes & mask)) | (data & bytes & mask);
  endfunction

  // Channels active under a channelization, as a mask
  function automatic logic [CHANNELS-1:0] chan_mask(logic [1:0] chan);
    return CHANNELS'((1 << chan_number(chan)) - 1);
  endfunction

  // Seeded xorshift generator, one per stimulus thread
  class acf_tb_random;
    logic [31:0] state;

    function new(int seed);
      state = 32'(seed) ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1;
      repeat (8) void'(next());
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int below(int limit);
      return int'(next() % 32'(limit));
    endfunction

    function bit percent(int chance);
      return below(100) < chance;
    endfunction

    function client_t word();
      client_t value;
      for (int i = 0; i < CLIENT_W / 32; i++) value[32*i+:32] = next();
      return value;
    endfunction
  endclass

  // Pass and fail accounting
  class acf_tb_report;
    int passed;
    int failed;
    int reported;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
        return;
      end
      failed++;
      if (reported < 40) $display("tb_top: FAIL %s", what);
      reported++;
    endfunction

    function void note(string what);
      $display("tb_top: %s", what);
    endfunction
  endclass

  // Everything seen at the ports
  class acf_tb_log;
    line_t tx_words[int];
    line_t rx_words[int];
    client_beat_t client_beats[$];
    client_stall_t client_stalls[$];
    gcc_beat_t gcc_beats[$];
    int gcc_stalls[$];
    apb_access_t apb[$];
    int reset_release;
    int t0_online;
    int m_client_beats;
    int m_gcc_beats;
    int reset_port_errors;
  endclass

  // Clock and rst_n
  class acf_clock_reset;
    tb_vif_t   vif;
    acf_tb_log log;

    function new(tb_vif_t vif_in, acf_tb_log log_in);
      vif = vif_in;
      log = log_in;
    endfunction

    task run_clock();
      vif.clk = 1'b0;
      forever begin
        #(CLOCK_PERIOD / 2);
        vif.clk = ~vif.clk;
      end
    endtask

    // Drop rst_n after time zero so that its falling edge is seen
    task reset(int cycles);
      vif.rst_n = 1'b1;
      #(CLOCK_PERIOD / 4);
      vif.rst_n = 1'b0;
      repeat (cycles) @(negedge vif.clk);
      log.t0_online = -1;
      vif.rst_n = 1'b1;
      @(posedge vif.clk);

      // The block leaves reset three cycles after rst_n rises
      log.reset_release = vif.cycle + RESET_RELEASE_CYCLES;
    endtask
  endclass

  // APB4 requester
  class acf_apb_driver;
    tb_vif_t vif;
    acf_tb_log log;
    acf_tb_report report;

    function new(tb_vif_t vif_in, acf_tb_log log_in, acf_tb_report report_in);
      vif = vif_in;
      log = log_in;
      report = report_in;
    endfunction

    task idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endtask

    // Run one access, returning its completion cycle
    task access (bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                 output logic [31:0] rdata, output bit slverr, output int cycle);
      apb_access_t entry;
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? data : 32'h0;
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'b010;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      @(posedge vif.clk);
      report.check(vif.pready === 1'b1 || vif.rst_n !== 1'b1,
                   $sformatf("pready low at cycle %0d", vif.cycle));
      rdata = vif.prdata;
      slverr = vif.pslverr;
      cycle = vif.cycle;
      entry = '{
          cycle: cycle,
          addr: addr,
          data: write ? data : rdata,
          strb: strb,
          write: write,
          slverr: slverr
      };
      log.apb.push_back(entry);
      @(negedge vif.clk);
      idle();
    endtask

    task write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      bit slverr;
      int cycle;
      access (1'b1, addr, data, strb, rdata, slverr, cycle);
      report.check(slverr == !mapped(addr), $sformatf("pslverr %0d on write to 0x%03h", slverr, addr
                   ));
    endtask

    task read(logic [11:0] addr, output logic [31:0] data);
      bit slverr;
      int cycle;
      access (1'b0, addr, 32'h0, 4'h0, data, slverr, cycle);
      report.check(slverr == !mapped(addr), $sformatf("pslverr %0d on read of 0x%03h", slverr, addr
                   ));
    endtask
  endclass

  // s_client source with random gaps
  class acf_client_driver;
    tb_vif_t vif;
    acf_tb_random random;
    int valid_percent;
    logic [CHAN_W-1:0] dests[$];
    bit enabled;

    function new(tb_vif_t vif_in, int seed);
      vif = vif_in;
      random = new(seed);
      valid_percent = 85;
      dests = '{2'd0};
      enabled = 1'b0;
    endfunction

    task run();
      vif.s_client_tvalid = 1'b0;
      vif.s_client_tdata  = '0;
      vif.s_client_tdest  = '0;
      forever begin
        bit fired;
        @(posedge vif.clk);
        fired = vif.s_client_tvalid && vif.s_client_tready;
        @(negedge vif.clk);

        // Hold the word until it is taken
        if (vif.s_client_tvalid && !fired) continue;

        vif.s_client_tvalid = enabled && random.percent(valid_percent);
        vif.s_client_tdata  = random.word();
        vif.s_client_tdest  = dests[random.below(dests.size())];
      end
    endtask
  endclass

  // s_gcc source with random gaps
  class acf_gcc_driver;
    tb_vif_t vif;
    acf_tb_random random;
    int valid_percent;
    bit enabled;
    // Bytes still to offer, or -1 for no limit
    int budget;

    function new(tb_vif_t vif_in, int seed);
      vif = vif_in;
      random = new(seed);
      valid_percent = 30;
      enabled = 1'b0;
      budget = -1;
    endfunction

    task run();
      vif.s_gcc_tvalid = 1'b0;
      vif.s_gcc_tdata  = '0;
      forever begin
        bit fired;
        @(posedge vif.clk);
        fired = vif.s_gcc_tvalid && vif.s_gcc_tready;
        if (fired && budget > 0) budget--;
        @(negedge vif.clk);
        if (vif.s_gcc_tvalid && !fired) continue;
        vif.s_gcc_tvalid = enabled && budget != 0 && random.percent(valid_percent);
        vif.s_gcc_tdata  = 8'(random.next());
      end
    endtask
  endclass

  // m_gcc sink with random backpressure
  class acf_gcc_sink;
    tb_vif_t vif;
    acf_tb_random random;
    int ready_percent;

    function new(tb_vif_t vif_in, int seed);
      vif = vif_in;
      random = new(seed);
      ready_percent = 60;
    endfunction

    task run();
      vif.m_gcc_tready = 1'b0;
      forever begin
        @(negedge vif.clk);
        vif.m_gcc_tready = random.percent(ready_percent);
      end
    endtask
  endclass

  // Port monitor
  class acf_line_monitor;
    tb_vif_t vif;
    acf_tb_log log;
    bit reset_seen;
    logic [OH_FC_LSB+OH_FC_W-1:0] frame0_start;

    function new(tb_vif_t vif_in, acf_tb_log log_in, acf_tx_model model);
      vif = vif_in;
      log = log_in;
      frame0_start = {model.scramble_mask[0][OH_FC_LSB+OH_FC_W-1:OH_FC_LSB], MARKER};
    endfunction

    task run();
      forever begin
        int cycle;
        @(posedge vif.clk);
        cycle = vif.cycle;
        log.tx_words[cycle] = vif.tx_line_data;
        log.rx_words[cycle] = vif.rx_line_data;
        if (vif.s_client_tvalid === 1'b1) begin
          if (vif.s_client_tready === 1'b1) begin
            log.client_beats.push_back('{cycle: cycle, data: vif.s_client_tdata,
                                       dest: vif.s_client_tdest});
          end else begin
            log.client_stalls.push_back('{cycle: cycle, dest: vif.s_client_tdest});
          end
        end
        if (vif.s_gcc_tvalid === 1'b1) begin
          if (vif.s_gcc_tready === 1'b1)
            log.gcc_beats.push_back('{cycle: cycle, data: vif.s_gcc_tdata});
          else log.gcc_stalls.push_back(cycle);
        end
        // Nothing is offered or taken while rst_n is low
        // The first edge is skipped: a two-state simulator starts the flops at
        // random values and, with rst_n already low, applies the reset only at
        // that edge, where silicon would have cleared them on assertion.
        if (reset_seen && vif.rst_n === 1'b0 && (vif.s_client_tready !== 1'b0 || vif.s_gcc_tready !== 1'b0 ||
                                   vif.m_client_tvalid !== 1'b0 || vif.m_gcc_tvalid !== 1'b0)) begin
          if (log.reset_port_errors < 4)
            $display(
                "tb_top: FAIL cycle %0d with rst_n low: s_client_tready %b s_gcc_tready %b m_client_tvalid %b m_gcc_tvalid %b",
                cycle,
                vif.s_client_tready,
                vif.s_gcc_tready,
                vif.m_client_tvalid,
                vif.m_gcc_tvalid
            );
          log.reset_port_errors++;
        end
        if (reset_seen && vif.m_client_tvalid === 1'b1) log.m_client_beats++;
        reset_seen = reset_seen || (vif.rst_n === 1'b0);
        if (vif.m_gcc_tvalid === 1'b1 && vif.m_gcc_tready === 1'b1) log.m_gcc_beats++;
        if (log.t0_online < 0 && vif.tx_line_data[OH_FC_LSB+OH_FC_W-1:0] === frame0_start)
          log.t0_online = cycle;
      end
    endtask
  endclass

  // Transmit scoreboard, replayed from the port log after the run
  class acf_tx_scoreboard;
    acf_tb_log log;
    acf_tb_report report;
    acf_bch bch;
    acf_tx_model model;
    int slot_words[FRAME_SLOTS];
    int latency_tx;
    int latency_gcc;
    count_event_t underruns[$];
    count_event_t drops[$];
    int details;
    int observed_slots[];
    // Set when rx_line_data carries the line, so that m_client may run
    bit line_looped;
    feedback_t feedback[$];
    int prbs_epochs;
    acf_feedback_source feedback_source;
    // Word 0 of every frame sent since rst_n, and the BDI and BEI expected in each
    int sent_starts[$];
    bit expected_bdi[int];
    int expected_bei[int];
    int feedback_checked;
    int feedback_bdi_wrong;
    int feedback_bei_wrong;
    int feedback_unmodelled;
    int feedback_nonzero;
    int feedback_saturated;
    int feedback_lomf_frames;
    int feedback_bdi_ones;
    longint feedback_bei_total;

    function new(acf_tb_log log_in, acf_tb_report report_in, acf_bch code, acf_tx_model tx_model);
      log = log_in;
      report = report_in;
      bch = code;
      model = tx_model;
      foreach (slot_words[j]) slot_words[j] = slot_word(j);
      latency_tx  = L_TX;
      latency_gcc = L_GCC;
      prbs_epochs = 0;
      feedback_source = null;
      clear_feedback();
    endfunction

    function void clear_feedback();
      sent_starts.delete();
      expected_bdi.delete();
      expected_bei.delete();
      feedback.delete();
      feedback_checked = 0;
      feedback_bdi_wrong = 0;
      feedback_bei_wrong = 0;
      feedback_unmodelled = 0;
      feedback_nonzero = 0;
      feedback_saturated = 0;
      feedback_lomf_frames = 0;
      feedback_bdi_ones = 0;
      feedback_bei_total = 0;
    endfunction

    // Frames of the framer on the line: neither the PRBS generator nor line loopback in use,
    // and word 0 before the TX_SRST write of its epoch
    function void find_sent_frames(const ref epoch_t epochs[$]);
      sent_starts.delete();
      foreach (epochs[e]) begin
        if (epochs[e].t0 < 0) continue;
        for (int f = 0; f < epochs[e].frames; f++) begin
          line_cfg_t cfg;
          cfg = line_at_frame(epochs[e], f);
          if (cfg.prbs_en || cfg.loopback) continue;
          if (frame_start(epochs[e], f) > epochs[e].stop) continue;
          sent_starts.push_back(frame_start(epochs[e], f));
        end
      end
    endfunction

    // Predict BDI and BEI of the frame with word 0 in a cycle. The BEI sum runs from the take
    // of the last frame sent before it, or from R after rst_n. The overhead of a frame hidden by
    // the PRBS generator or line loopback is not specified, but it still feeds the parity of
    // the next block, so it is predicted as if the frame were sent.
    function void predict_feedback(int start, output bit bdi, output int bei, output bit modelled);
      longint after;
      longint sum;
      bdi = 1'b1;
      bei = 0;
      modelled = 1'b1;
      if (feedback_source == null) return;
      after = longint'(log.reset_release) - 1;
      foreach (sent_starts[i])
        if (sent_starts[i] < start && longint'(sent_starts[i] - L_BACK) > after)
          after = longint'(sent_starts[i] - L_BACK);
      modelled = feedback_source.modelled_until() >= longint'(start - L_BACK + 1);
      bdi = feedback_source.bdi_at(longint'(start - L_BACK));
      sum = feedback_source.uncorr_between(after, longint'(start - L_BACK));
      bei = sum > BEI_MAX ? BEI_MAX : int'(sum);
    endfunction

    // BDI and BEI as sent in word 0 of a frame
    function void decode_feedback(int start, output bit bdi, output int bei);
      line_t word;
      word = log.tx_words[start];
      bdi = word[OH_BDI_LSB] ^ model.scramble_mask[0][OH_BDI_LSB];
      bei = int'(word[OH_BEI_LSB+:OH_BEI_W] ^ model.scramble_mask[0][OH_BEI_LSB+:OH_BEI_W]);
    endfunction

    // Compare one sent frame with the prediction
    function void check_feedback_frame(int start);
      bit bdi;
      int bei;
      bit want_bdi;
      int want_bei;
      bit modelled;
      if (!log.tx_words.exists(start)) return;
      decode_feedback(start, bdi, bei);
      predict_feedback(start, want_bdi, want_bei, modelled);
      expected_bdi[start] = want_bdi;
      expected_bei[start] = want_bei;
      feedback.push_back('{cycle: start, bdi: bdi, bei: bei});
      if (!modelled) begin
        feedback_unmodelled++;
        if (feedback_unmodelled <= 2)
          report.note($sformatf("frame at cycle %0d: the receive model stopped before cycle %0d",
                                start, start - L_BACK + 1));
        return;
      end
      feedback_checked++;
      if (want_bdi) feedback_bdi_ones++;
      if (want_bei != 0) feedback_nonzero++;
      if (want_bei == BEI_MAX) feedback_saturated++;
      if (feedback_source != null && feedback_source.lomf_alone_at(longint'(start - L_BACK)))
        feedback_lomf_frames++;
      feedback_bei_total += bei;
      if (bdi != want_bdi) begin
        feedback_bdi_wrong++;
        if (feedback_bdi_wrong <= 2)
          $display("tb_top: FAIL BDI of the frame at cycle %0d: expected %0d, got %0d (state of cycle %0d)",
                   start, want_bdi, bdi, start - L_BACK);
      end
      if (bei != want_bei) begin
        feedback_bei_wrong++;
        if (feedback_bei_wrong <= 4)
          $display("tb_top: FAIL BEI of the frame at cycle %0d: expected %0d, got %0d (sum up to cycle %0d)",
                   start, want_bei, bei, start - L_BACK);
      end
    endfunction

    // Check every sent frame whose word 0 was logged clean, up to a cycle
    function void check_feedback_frames(const ref epoch_t epochs[$], input int last_cycle);
      foreach (epochs[e]) begin
        if (epochs[e].t0 < 0) continue;
        for (int f = 0; f < epochs[e].frames; f++) begin
          line_cfg_t cfg;
          int start;
          start = frame_start(epochs[e], f);
          if (start > epochs[e].stop || start > last_cycle) continue;
          cfg = line_at_frame(epochs[e], f);
          if (cfg.prbs_en || cfg.loopback || cfg.ratio_en || (cfg.burst_en && cfg.burst_word == 0))
            continue;
          check_feedback_frame(start);
        end
      end
    endfunction

    function void report_feedback();
      if (feedback_source != null)
        report.check(feedback_checked > 0, "no transmitted frame to check BDI and BEI on");
      report.check(feedback_unmodelled == 0, $sformatf(
                   "%0d transmitted frames take BDI and BEI after the receive model stopped",
                   feedback_unmodelled));
      report.check(feedback_bdi_wrong == 0, $sformatf(
                   "BDI differs from the prediction in %0d of %0d transmitted frames",
                   feedback_bdi_wrong, feedback_checked));
      report.check(feedback_bei_wrong == 0, $sformatf(
                   "BEI differs from the prediction in %0d of %0d transmitted frames",
                   feedback_bei_wrong, feedback_checked));
      report.note($sformatf(
                  "BDI and BEI of %0d transmitted frames against the prediction: BDI one in %0d (%0d by loss of multiframe alone), BEI nonzero in %0d, saturated in %0d, %0d counts sent",
                  feedback_checked, feedback_bdi_ones, feedback_lomf_frames, feedback_nonzero,
                  feedback_saturated, feedback_bei_total));
    endfunction

    // List the sent frames of the epochs and check their BDI and BEI. The replay of an epoch
    // takes the overhead of its frames from the same prediction.
    function void check_feedback_epochs(const ref epoch_t epochs[$], input int end_cycle);
      clear_feedback();
      find_sent_frames(epochs);
      check_feedback_frames(epochs, end_cycle);
      report_feedback();
    endfunction

    // BDI and BEI alone, for runs that do not replay the whole transmit line
    function void check_feedback_only(int end_cycle);
      epoch_t epochs[$];
      build_epochs(end_cycle, epochs);
      check_feedback_epochs(epochs, end_cycle);
    endfunction

    // Split the run into transmit epochs at every TX_SRST
    function void build_epochs(int end_cycle, output epoch_t epochs[$]);
      epoch_t epoch;
      bit in_reset;
      logic [31:0] ctrl;
      epochs.delete();
      epoch = '{start: log.reset_release, stop: -1, t0: -1, frames: 0};
      in_reset = 1'b0;
      ctrl = '0;
      foreach (log.apb[i]) begin
        apb_access_t access;
        access = log.apb[i];
        if (!access.write || access.slverr || access.addr != REG_CTRL) continue;
        if (access.cycle < log.reset_release) continue;
        ctrl = merge_write(ctrl, access.data, access.strb, write_mask(REG_CTRL));
        if (ctrl[CTRL_TX_SRST] && !in_reset) begin
          epoch.stop = access.cycle;
          epochs.push_back(epoch);
          in_reset = 1'b1;
        end else if (!ctrl[CTRL_TX_SRST] && in_reset) begin
          // The client side runs from the second cycle after the write
          epoch = '{start: access.cycle + 2, stop: -1, t0: -1, frames: 0};
          in_reset = 1'b0;
        end
      end
      if (!in_reset) begin
        epoch.stop = end_cycle;
        epochs.push_back(epoch);
      end

      // Find word 0 of frame 0 in each epoch
      foreach (epochs[e]) begin
        line_t start_pattern;
        start_pattern = '0;
        for (
            int c = epochs[e].start;
            c <= epochs[e].stop && c < epochs[e].start + 2 * LATENCY_SEARCH;
            c++
        ) begin
          if (!log.tx_words.exists(c)) continue;
          if (log.tx_words[c][OH_FC_LSB+OH_FC_W-1:0] == {model.scramble_mask[0][OH_FC_LSB+OH_FC_W-1:OH_FC_LSB], MARKER}) begin
            epochs[e].t0 = c;
            break;
          end
        end

        // Take frame 0 from the reset timing when the PRBS generator replaced its marker
        if (epochs[e].t0 < 0) begin
          epoch_t due;
          line_cfg_t cfg;
          due = epochs[e];
          due.t0 = e == 0 ? due.start + FRAME0_AFTER_RESET : due.start - 2 + FRAME0_AFTER_SRST;
          cfg = line_at_frame(due, 0);
          if (due.t0 <= due.stop && cfg.prbs_en && !cfg.loopback) begin
            epochs[e].t0 = due.t0;
            prbs_epochs++;
            report.note($sformatf("epoch %0d starts with the PRBS generator, frame 0 taken at cycle %0d",
                                  e, due.t0));
          end
        end
        if (epochs[e].t0 >= 0) epochs[e].frames = (epochs[e].stop - epochs[e].t0) / FRAME_WORDS + 1;
      end
    endfunction

    function int frame_start(epoch_t epoch, int frame);
      return epoch.t0 + FRAME_WORDS * frame;
    endfunction

    // First frame of the epoch that takes a write completed in a cycle, by the transmit
    // boundary L_CFG cycles before each frame start
    function int effect_frame(epoch_t epoch, int cycle);
      if (cycle < epoch.start || cycle < epoch.t0 - L_CFG) return 0;
      return (cycle - epoch.t0 + L_CFG) / FRAME_WORDS + 1;
    endfunction

    // Register value in force for one frame
    function logic [31:0] reg_at_frame(epoch_t epoch, int frame, logic [11:0] addr);
      logic [31:0] value;
      value = reset_value(addr);
      foreach (log.apb[i]) begin
        apb_access_t access;
        access = log.apb[i];
        if (!access.write || access.slverr || access.addr != addr) continue;
        if (access.cycle < log.reset_release) continue;
        if (access.cycle > epoch.stop || effect_frame(epoch, access.cycle) > frame) continue;
        value = merge_write(value, access.data, access.strb, write_mask(addr));
      end
      return value;
    endfunction

    function line_cfg_t line_at_frame(epoch_t epoch, int frame);
      line_cfg_t cfg;
      logic [31:0] line;
      logic [31:0] burst;
      line = reg_at_frame(epoch, frame, REG_LINE_CFG);
      burst = reg_at_frame(epoch, frame, REG_ERR_BURST);
      cfg.prbs_en = line[LINE_PRBS_GEN];
      cfg.loopback = line[LINE_LOOPBACK];
      cfg.ratio_en = line[LINE_ERR_RATIO];
      cfg.burst_en = line[LINE_ERR_BURST];
      cfg.gap = int'(reg_at_frame(epoch, frame, REG_ERR_GAP) & 32'hFFFF);
      cfg.burst_pos = int'(burst[10:0]);
      cfg.burst_len = int'(burst[22:12]);
      cfg.burst_word = int'(burst[31:23]);
      return cfg;
    endfunction

    function bit line_clean(line_cfg_t cfg);
      return !(cfg.prbs_en || cfg.loopback || cfg.ratio_en || cfg.burst_en);
    endfunction

    // Name a client word by the transfer that carried it
    function string describe_word(client_t data);
      if (data == '0) return "a fill word";
      foreach (log.client_beats[i])
      if (log.client_beats[i].data == data)
        return $sformatf(
            "the word accepted in cycle %0d for channel %0d",
            log.client_beats[i].cycle,
            log.client_beats[i].dest
        );
      return "an unknown word";
    endfunction

    static function bit present(acf_tx_frame list[], int index);
      if (index >= list.size()) return 1'b0;
      return list[index] != null;
    endfunction

    // Replay the client FIFOs for one latency, filling slots and counting mismatches with the observed frames
    function int replay_client(epoch_t epoch, int latency, const ref mode_id_t modes[],
                               input acf_tx_frame frames[], input acf_tx_frame observed[],
                               input bit final_pass);
      int exits[int];
      int beat_at[int];
      int stall_at[int];
      int fifo[CHANNELS][$];
      logic [CHANNELS-1:0] active;
      int mismatches;
      bit stop_discards;

      for (int f = 0; f <= epoch.frames && f < modes.size(); f++)
      for (int j = 0; j < FRAME_SLOTS; j++)
      if (f < epoch.frames || frame_start(epoch, f) + slot_words[j] - latency <= epoch.stop)
        exits[frame_start(epoch, f)+slot_words[j]-latency] = f * FRAME_SLOTS + j;
      foreach (log.client_beats[i])
      if (log.client_beats[i].cycle >= epoch.start && log.client_beats[i].cycle <= epoch.stop)
        beat_at[log.client_beats[i].cycle] = i;
      foreach (log.client_stalls[i])
      if (log.client_stalls[i].cycle >= epoch.start && log.client_stalls[i].cycle <= epoch.stop)
        stall_at[log.client_stalls[i].cycle] = int'(log.client_stalls[i].dest);

      // A word for an active channel accepted in the cycle of the CTRL write that sets TX_SRST
      // is discarded by the reset. A word for an inactive channel is still dropped and counted
      stop_discards = 1'b0;
      foreach (log.apb[i])
      if (log.apb[i].write && !log.apb[i].slverr && log.apb[i].addr == REG_CTRL &&
          log.apb[i].cycle == epoch.stop && log.apb[i].strb[0] && log.apb[i].data[CTRL_TX_SRST])
        stop_discards = 1'b1;

      active = chan_mask(modes[0].cur_chan);
      mismatches = 0;
      for (int c = epoch.start; c <= epoch.stop; c++) begin
        int held[CHANNELS];

        // Change activity and flush at slot 0, before the stall, the pop and the accept
        if (exits.exists(c) && exits[c] % FRAME_SLOTS == 0) begin
          int frame;
          frame  = exits[c] / FRAME_SLOTS;
          active = chan_mask(modes[frame].cur_chan);
          if (modes[frame].ann_valid) active |= chan_mask(modes[frame].ann_chan);
          for (int ch = 0; ch < CHANNELS; ch++) begin
            if (active[ch]) continue;
            if (final_pass) repeat (fifo[ch].size()) drops.push_back('{cycle: c, chan: ch});
            fifo[ch].delete();
          end
        end

        // Keep the FIFO levels at the start of the cycle, because a word that leaves in this
        // cycle makes no room for an accept in it
        for (int ch = 0; ch < CHANNELS; ch++) held[ch] = fifo[ch].size();

        // Check that a stall sees an active channel with a full FIFO
        if (final_pass && stall_at.exists(c)) begin
          int dest;
          dest = stall_at[c];
          report.check(active[dest] && held[dest] == 2, $sformatf(
                       "s_client_tready low in cycle %0d for channel %0d whose FIFO holds %0d words (active 0x%h)",
                       c,
                       dest,
                       held[dest],
                       active
                       ));
        end

        // Pop a slot
        if (exits.exists(c)) begin
          int frame;
          int slot;
          int chan;
          client_t data;
          frame = exits[c] / FRAME_SLOTS;
          slot  = exits[c] % FRAME_SLOTS;
          chan  = slot % chan_number(modes[frame].cur_chan);
          if (fifo[chan].size() != 0) begin
            data = log.client_beats[fifo[chan].pop_front()].data;
          end else begin
            data = '0;
            if (final_pass) underruns.push_back('{cycle: c, chan: chan});
          end
          if (frame < frames.size()) frames[frame].slots[slot] = data;
          if (final_pass && present(
                  observed, frame
              ) && slot < observed_slots[frame] && details < MAX_DETAILS * 4) begin
            if (observed[frame].slots[slot] != data) begin
              details++;
              report.note($sformatf(
                          "frame %0d slot %0d (channel %0d, FIFO exit cycle %0d): expected %s, got %s",
                          frame,
                          slot,
                          chan,
                          c,
                          describe_word(
                              data
                          ),
                          describe_word(
                              observed[frame].slots[slot]
                          )
                          ));
            end
          end
          if (present(observed, frame) && slot < observed_slots[frame]) begin
            if (observed[frame].slots[slot] != data) mismatches++;
          end
        end

        // Take the word accepted in this cycle
        if (beat_at.exists(c)) begin
          int dest;
          dest = int'(log.client_beats[beat_at[c]].dest);
          if (!active[dest]) begin
            if (final_pass) drops.push_back('{cycle: c, chan: dest});
          end else if (!(stop_discards && c == epoch.stop)) begin
            if (final_pass)
              report.check(held[dest] < 2, $sformatf(
                           "word accepted in cycle %0d into the full FIFO of channel %0d", c, dest
                           ));
            fifo[dest].push_back(beat_at[c]);
          end
        end
      end
      return mismatches;
    endfunction

    // Replay the GCC buffer for one latency
    function int replay_gcc(epoch_t epoch, int latency, input acf_tx_frame frames[],
                            input acf_tx_frame observed[], input bit final_pass);
      int first;
      int next;
      int assigned_before[int];
      int accepted;
      int assigned;
      int mismatches;
      first = -1;
      foreach (log.gcc_beats[i])
      if (log.gcc_beats[i].cycle >= epoch.start && log.gcc_beats[i].cycle <= epoch.stop) begin
        first = i;
        break;
      end
      next = first;
      mismatches = 0;
      assigned = 0;
      for (int f = 0; f < epoch.frames; f++) begin
        int cutoff;
        int count;
        cutoff = frame_start(epoch, f) - latency;
        count  = 0;
        while (first >= 0 && next < log.gcc_beats.size() && count < GCC_BYTES_PER_FRAME &&
               log.gcc_beats[next].cycle < cutoff && log.gcc_beats[next].cycle <= epoch.stop) begin
          if (frames.size() != 0) frames[f].gcc[count] = log.gcc_beats[next].data;
          if (present(observed, f)) begin
            if (observed[f].gcc[count] != log.gcc_beats[next].data) mismatches++;
          end
          count++;
          next++;
        end
        if (frames.size() != 0) frames[f].gcc_count = count;
        if (present(observed, f)) begin
          if (observed[f].gcc_count != count) mismatches++;
        end
        assigned += count;
        assigned_before[cutoff] = assigned;
      end

      // Check that a stall sees 256 unassigned bytes
      if (final_pass) begin
        foreach (log.gcc_stalls[i]) begin
          int c;
          c = log.gcc_stalls[i];
          if (c < epoch.start || c > epoch.stop) continue;
          accepted = 0;
          foreach (log.gcc_beats[b])
          if (log.gcc_beats[b].cycle >= epoch.start && log.gcc_beats[b].cycle < c) accepted++;
          assigned = 0;
          foreach (assigned_before[cut]) if (cut < c) assigned = assigned_before[cut];
          report.check(
              accepted - assigned >= GCC_BYTES_PER_FRAME, $sformatf(
              "s_gcc_tready low in cycle %0d with %0d unassigned bytes", c, accepted - assigned));
        end

        // Check that an accept sees fewer than 256 unassigned bytes. A snapshot in the cycle
        // of the accept has not yet taken its bytes.
        accepted = 0;
        assigned = 0;
        foreach (log.gcc_beats[b]) begin
          int c;
          c = log.gcc_beats[b].cycle;
          if (c < epoch.start || c > epoch.stop) continue;
          foreach (assigned_before[cut]) if (cut < c) assigned = assigned_before[cut];
          report.check(accepted - assigned < GCC_BYTES_PER_FRAME, $sformatf(
                       "s_gcc byte accepted in cycle %0d with %0d unassigned bytes", c,
                       accepted - assigned));
          accepted++;
        end
      end
      return mismatches;
    endfunction

    // Pick a latency from the values consistent with every observed slot or byte
    function int pick_latency(int spec_value, int found[$], int best, string name);
      string values;
      values = "";
      foreach (found[i]) values = {values, $sformatf(" %0d", found[i])};
      if (found.size() == 0) begin
        report.check(1'b0, $sformatf(
                     "no constant %s explains the observed frames, closest %0d", name, best));
        return spec_value >= 0 ? spec_value : best;
      end
      report.note($sformatf("measured %s: values consistent with every frame:%s", name, values));
      if (spec_value >= 0) begin
        bit listed;
        listed = 1'b0;
        foreach (found[i]) listed |= found[i] == spec_value;
        report.check(listed, $sformatf(
                     "%s of the specification (%0d) does not match the ports", name, spec_value));
        return spec_value;
      end
      return found[0];
    endfunction

    static function int first_one(line_t value);
      for (int i = 0; i < LINE_W; i++) if (value[i]) return i;
      return -1;
    endfunction

    static function string first_ones(line_t value);
      string text;
      int count;
      text  = "";
      count = 0;
      for (int i = 0; i < LINE_W && count < 3; i++) begin
        if (!value[i]) continue;
        text = {text, $sformatf(" %0d", i)};
        count++;
      end
      return text;
    endfunction

    // Expected line words after the line stage, line settings moved by an offset
    function int line_mismatches(epoch_t epoch, const ref line_t encoded[int],
                                 input line_cfg_t cfgs[], input int offset, input int first_cycle,
                                 input int last_cycle, input bit final_pass);
      acf_line_model line;
      int mismatches;
      int frame_bad[int];
      line = new();
      line.start_frame(cfgs[0]);
      mismatches = 0;
      for (int c = epoch.t0; c <= last_cycle; c++) begin
        int frame;
        int word;
        line_t expected;
        frame = (c - epoch.t0) / FRAME_WORDS;
        word  = (c - epoch.t0) % FRAME_WORDS;
        if ((c - epoch.t0 - offset) % FRAME_WORDS == 0 && c - offset > epoch.t0 &&
            (c - offset - epoch.t0) / FRAME_WORDS < cfgs.size())
          line.start_frame(cfgs[(c-offset-epoch.t0)/FRAME_WORDS]);
        expected = line.word(encoded[c], log.rx_words.exists(c - 2) ? log.rx_words[c-2] : '0, word);
        if (c < first_cycle) continue;
        if (expected != log.tx_words[c]) begin
          mismatches++;
          if (final_pass) begin
            if (!frame_bad.exists(frame)) frame_bad[frame] = 0;
            frame_bad[frame]++;
            if (details < MAX_DETAILS) begin
              details++;
              report.note($sformatf(
                          "line word %0d of frame %0d (cycle %0d) differs in %0d bits, first at bit %0d, expected flips at%s, got flips at%s",
                          word,
                          frame,
                          c,
                          $countones(
                              expected ^ log.tx_words[c]
                          ),
                          first_one(
                              expected ^ log.tx_words[c]
                          ),
                          first_ones(
                              expected ^ encoded[c]
                          ),
                          first_ones(
                              log.tx_words[c] ^ encoded[c]
                          )
                          ));
            end
          end
        end
      end
      if (final_pass) begin
        for (int f = 0; f < epoch.frames; f++) begin
          report.check(!frame_bad.exists(f), $sformatf(
                       "frame %0d of the epoch at cycle %0d: %0d line words differ",
                       f,
                       epoch.t0,
                       frame_bad.exists(
                           f
                       ) ? frame_bad[f] : 0
                       ));
        end
      end
      return mismatches;
    endfunction

    // Compare the fields of one frame for the failure report
    function void explain_frame(int f, acf_tx_frame expected, acf_tx_frame got);
      int slots_bad;
      int first_bad;
      slots_bad = 0;
      first_bad = -1;
      for (int j = 0; j < FRAME_SLOTS; j++) begin
        if (expected.slots[j] != got.slots[j]) begin
          slots_bad++;
          if (first_bad < 0) first_bad = j;
        end
      end
      report.note($sformatf(
                  "frame %0d fields: counter %0d/%0d mode 0x%04h/0x%04h bdi %0d/%0d bei %0d/%0d gcc %0d/%0d, %0d slots differ (first %0d) (expected/got)",
                  f,
                  expected.counter,
                  got.counter,
                  expected.mode,
                  got.mode,
                  expected.bdi,
                  got.bdi,
                  expected.bei,
                  got.bei,
                  expected.gcc_count,
                  got.gcc_count,
                  slots_bad,
                  first_bad
                  ));
    endfunction

    // Check one epoch end to end
    function void check_epoch(epoch_t epoch, int index);
      mode_id_t modes[];
      line_cfg_t cfgs[];
      acf_tx_frame frames[];
      acf_tx_frame observed[];
      acf_tx_frame none[];
      acf_mode_seq sequencer;
      line_t encoded[int];
      int latency_tx_found[$];
      int latency_gcc_found[$];
      int best_tx;
      int best_gcc;
      int fewest;
      int last_cycle;
      int mismatches;

      report.note($sformatf(
                  "epoch %0d: cycles %0d..%0d, frame 0 at cycle %0d, %0d frames",
                  index,
                  epoch.start,
                  epoch.stop,
                  epoch.t0,
                  epoch.frames
                  ));

      // Frame modes and line settings
      // The mode of the frame after the last is kept for its slots that leave the FIFOs
      // before a TX_SRST set between its BEI take and its word 0
      sequencer = new();
      modes = new[epoch.frames + 1];
      cfgs = new[epoch.frames];
      frames = new[epoch.frames];
      observed = new[epoch.frames];
      for (int f = 0; f <= epoch.frames; f++) begin
        logic [31:0] tx_cfg;
        tx_cfg = reg_at_frame(epoch, f, REG_TX_CFG);
        modes[f] = sequencer.next_frame(32'(f), tx_cfg[1:0], tx_cfg[2], f == 0);
        if (f == epoch.frames) break;
        cfgs[f] = line_at_frame(epoch, f);
        frames[f] = new();
        frames[f].counter = 32'(f);
        frames[f].mode = modes[f];
        frames[f].bdi = 1'b1;
        frames[f].bei = '0;
      end

      // Parse frames with a clean line stage, the last one as far as it was sent
      observed_slots = new[epoch.frames];
      for (int f = 0; f < epoch.frames; f++) begin
        frame_words_t words;
        logic [OH_MARKER_W-1:0] marker;
        int seen;
        observed[f] = null;
        observed_slots[f] = 0;
        seen = epoch.stop - frame_start(epoch, f) + 1;
        if (seen > FRAME_WORDS) seen = FRAME_WORDS;
        if (seen < FIRST_PAYLOAD_WORD) continue;
        if (!line_clean(
                cfgs[f]
            ) || (f > 0 && !line_clean(
                cfgs[f-1]
            )) || (f + 1 < epoch.frames && !line_clean(
                cfgs[f+1]
            )))
          continue;
        foreach (words[k]) words[k] = k < seen ? log.tx_words[frame_start(epoch, f)+k] : '0;
        observed[f] = new();
        model.parse_frame(words, observed[f], marker);
        for (int j = 0; j < FRAME_SLOTS; j++)
        if ((int'(OH_BITS) + int'(CLIENT_W) * (j + 1) - 1) / int'(INFO_W) < seen)
          observed_slots[f] = j + 1;
      end

      // BDI and BEI from the receive model
      for (int f = 0; f < epoch.frames; f++) begin
        bit bdi;
        int bei;
        bit modelled;
        predict_feedback(frame_start(epoch, f), bdi, bei, modelled);
        frames[f].bdi = bdi;
        frames[f].bei = OH_BEI_W'(bei);
      end

      // Measure both latencies at the ports
      best_tx  = 0;
      best_gcc = 0;
      fewest   = -1;
      for (int latency = 0; latency <= LATENCY_SEARCH; latency++) begin
        int wrong;
        wrong = replay_client(epoch, latency, modes, none, observed, 1'b0);
        if (wrong == 0) latency_tx_found.push_back(latency);
        if (fewest < 0 || wrong < fewest) begin
          fewest  = wrong;
          best_tx = latency;
        end
      end
      fewest = -1;
      for (int latency = 0; latency <= GCC_SEARCH; latency++) begin
        int wrong;
        wrong = replay_gcc(epoch, latency, none, observed, 1'b0);
        if (wrong == 0) latency_gcc_found.push_back(latency);
        if (fewest < 0 || wrong < fewest) begin
          fewest   = wrong;
          best_gcc = latency;
        end
      end
      latency_tx  = pick_latency(L_TX, latency_tx_found, best_tx, "L_TX");
      latency_gcc = pick_latency(L_GCC, latency_gcc_found, best_gcc, "L_GCC");
      report.check(latency_tx <= MAX_LATENCY, $sformatf(
                   "transmit latency %0d above %0d", latency_tx, MAX_LATENCY));
      report.note($sformatf(
                  "transmit latency %0d cycles, GCC lead %0d cycles", latency_tx, latency_gcc));

      // Expected frames
      void'(replay_client(epoch, latency_tx, modes, frames, observed, 1'b1));
      void'(replay_gcc(epoch, latency_gcc, frames, none, 1'b1));
      model.restart();
      for (int f = 0; f < epoch.frames; f++) begin
        frame_words_t words;
        model.encode_frame(frames[f], words);
        foreach (words[k]) encoded[frame_start(epoch, f)+k] = words[k];
        if (observed[f] != null && observed_slots[f] == FRAME_SLOTS && details < MAX_DETAILS) begin
          frame_words_t seen;
          bit same;
          foreach (seen[k]) seen[k] = log.tx_words[frame_start(epoch, f)+k];
          same = 1'b1;
          foreach (seen[k]) same &= seen[k] == words[k];
          if (!same) begin
            details++;
            explain_frame(f, frames[f], observed[f]);
          end
        end
      end

      // Line stage, searching the settings offset when the first try fails
      last_cycle = epoch.stop;
      if (last_cycle >= frame_start(epoch, epoch.frames))
        last_cycle = frame_start(epoch, epoch.frames) - 1;
      mismatches = line_mismatches(epoch, encoded, cfgs, 0, epoch.t0, last_cycle, 1'b0);
      if (mismatches != 0) begin
        int first_change;
        first_change = -1;
        for (int f = 1; f < epoch.frames; f++)
        if (cfgs[f] != cfgs[f-1] && first_change < 0) first_change = f;
        if (first_change > 0) begin
          int window_end;
          window_end = frame_start(epoch, first_change + 2) - 1;
          if (window_end > last_cycle) window_end = last_cycle;
          for (int offset = -OFFSET_SEARCH; offset <= OFFSET_SEARCH; offset++) begin
            if (offset == 0) continue;
            if (line_mismatches(
                    epoch,
                    encoded,
                    cfgs,
                    offset,
                    frame_start(
                        epoch, first_change
                    ) - 2 * OFFSET_SEARCH,
                    window_end,
                    1'b0
                ) == 0) begin
              report.note($sformatf(
                          "line settings of frame %0d take effect at T(f) + (%0d) instead of T(f)",
                          first_change,
                          offset
                          ));
              break;
            end
          end
        end
      end
      void'(line_mismatches(epoch, encoded, cfgs, 0, epoch.t0, last_cycle, 1'b1));
    endfunction

    // Check tx_line_data while TX_SRST holds and up to frame 0 after it. It is zero, or
    // rx_line_data of two cycles before while line loopback is in use. The reset loads the
    // transmit shadow in every cycle from c + 1 to c', so a LINE_CFG write is in use two cycles
    // after it completes, and the value loaded in c' stays in use up to frame 0.
    function void check_reset_output(epoch_t epochs[$]);
      for (int e = 0; e + 1 < epochs.size(); e++) begin
        int zero_bad;
        int loop_bad;
        int looped;
        int last;
        int set_cycle;
        int release_cycle;
        bit frame_loop;
        zero_bad = 0;
        loop_bad = 0;
        looped = 0;
        set_cycle = epochs[e].stop;
        release_cycle = epochs[e+1].start - 2;
        last = epochs[e+1].t0 >= 0 ? epochs[e+1].t0 - 1 : epochs[e+1].start - 1;

        // Loopback of the frame in progress when the reset starts
        if (epochs[e].t0 >= 0) begin
          int frame;
          frame = set_cycle >= epochs[e].t0 ? (set_cycle - epochs[e].t0) / FRAME_WORDS : 0;
          frame_loop = line_at_frame(epochs[e], frame).loopback;
        end else begin
          frame_loop = 1'b0;
        end

        for (int c = set_cycle + 1; c <= last; c++) begin
          bit loop;
          line_t expected;
          // The line stage takes the shadow in every cycle of the reset, and the shadow loads
          // in every cycle from set_cycle + 1, so a write in w reaches the line in w + 4
          if (c <= set_cycle + 3) begin
            loop = frame_loop;
          end else begin
            logic [31:0] line;
            int written_by;
            written_by = c - 4 < release_cycle - 2 ? c - 4 : release_cycle - 2;
            line = reset_value(REG_LINE_CFG);
            foreach (log.apb[i])
            if (log.apb[i].write && !log.apb[i].slverr && log.apb[i].addr == REG_LINE_CFG &&
                log.apb[i].cycle <= written_by)
              line = merge_write(line, log.apb[i].data, log.apb[i].strb, write_mask(REG_LINE_CFG));
            loop = line[LINE_LOOPBACK];
          end
          expected = '0;
          if (loop) begin
            looped++;
            if (log.rx_words.exists(c - 2)) expected = log.rx_words[c-2];
          end
          if (log.tx_words[c] != expected) begin
            if (loop) loop_bad++;
            else zero_bad++;
            if (details < MAX_DETAILS) begin
              string wanted;
              string seen;
              wanted = "zero";
              if (loop) wanted = "rx_line_data of two cycles before";
              seen = "other data";
              if (log.tx_words[c] == '0) seen = "zero";
              else if (log.rx_words.exists(c - 2) && log.tx_words[c] == log.rx_words[c-2])
                seen = "rx_line_data of two cycles before";
              details++;
              report.note($sformatf("cycle %0d of TX_SRST: expected %s, got %s", c, wanted, seen));
            end
          end
        end
        report.check(zero_bad == 0 && loop_bad == 0, $sformatf(
                     "tx_line_data wrong in cycles %0d..%0d of TX_SRST: %0d cycles nonzero, %0d of %0d looped cycles differ from rx_line_data",
                     set_cycle + 1,
                     last,
                     zero_bad,
                     loop_bad,
                     looped
                     ));

        // No transfer while the path is in reset
        foreach (log.client_beats[i]) begin
          int c;
          c = log.client_beats[i].cycle;
          report.check(c <= epochs[e].stop || c >= epochs[e+1].start, $sformatf(
                       "s_client word accepted in cycle %0d during TX_SRST", c));
        end
        foreach (log.gcc_beats[i]) begin
          int c;
          c = log.gcc_beats[i].cycle;
          report.check(c <= epochs[e].stop || c >= epochs[e+1].start, $sformatf(
                       "s_gcc byte accepted in cycle %0d during TX_SRST", c));
        end
      end
    endfunction

    // Compare every RC read of UNDERRUN and TX_DROP with the replay
    function void check_counters();
      int previous[logic [11:0]];
      foreach (log.apb[i]) begin
        apb_access_t access;
        int chan;
        int expected;
        bit is_drop;
        access = log.apb[i];
        if (access.write || access.slverr) continue;
        if (access.addr >= REG_UNDERRUN && access.addr <= REG_TX_DROP + 12'hC) begin
          is_drop = access.addr >= REG_TX_DROP;
          chan = int'(access.addr[3:2]);
          if (previous.exists(access.addr)) begin
            expected = 0;
            if (is_drop) begin
              foreach (drops[d])
              if (drops[d].chan == chan && drops[d].cycle > previous[access.addr] && drops[d].cycle <= access.cycle)
                expected++;
            end else begin
              foreach (underruns[u])
              if (underruns[u].chan == chan && underruns[u].cycle > previous[access.addr] &&
                  underruns[u].cycle <= access.cycle)
                expected++;
            end
            report.check(access.data == 32'(expected), $sformatf(
                         "%s%0d read in cycle %0d: expected %0d, got %0d",
                         is_drop ? "TX_DROP" : "UNDERRUN",
                         chan,
                         access.cycle,
                         expected,
                         access.data
                         ));
          end
          previous[access.addr] = access.cycle;
        end
      end
    endfunction

    function void check_all(int end_cycle);
      epoch_t epochs[$];
      build_epochs(end_cycle, epochs);
      check_feedback_epochs(epochs, end_cycle);
      foreach (epochs[e]) begin
        if (epochs[e].t0 < 0) begin
          report.check(
              epochs[e].stop - epochs[e].start < 2 * LATENCY_SEARCH, $sformatf(
              "no frame 0 found after the transmit reset ending in cycle %0d", epochs[e].start));
          continue;
        end
        check_epoch(epochs[e], e);
      end
      check_reset_output(epochs);
      check_counters();
      if (!line_looped)
        report.check(log.m_client_beats == 0, $sformatf(
                   "m_client_tvalid high in %0d cycles with no receive line", log.m_client_beats));
      report.check(log.reset_port_errors == 0, $sformatf(
                   "%0d cycles with a handshake signal high during rst_n", log.reset_port_errors));
    endfunction
  endclass

  // Environment
  class acf_tb_env;
    tb_vif_t vif;
    acf_tb_log log;
    acf_tb_report report;
    acf_clock_reset clock_reset;
    acf_apb_driver apb;
    acf_client_driver client;
    acf_gcc_driver gcc;
    acf_gcc_sink gcc_sink;
    acf_line_monitor monitor;
    acf_bch bch;
    acf_tx_model model;
    acf_tx_scoreboard scoreboard;
    logic [31:0] ctrl;
    string test_name;
    // Last cycle that tx_finish checked
    int finish_cycle;

    function new(tb_vif_t vif_in, int seed, string name);
      test_name = name;
      vif = vif_in;
      log = new();
      log.t0_online = -1;
      report = new();
      bch = new();
      model = new(bch);
      clock_reset = new(vif, log);
      apb = new(vif, log, report);
      client = new(vif, seed * 4 + 1);
      gcc = new(vif, seed * 4 + 2);
      gcc_sink = new(vif, seed * 4 + 3);
      monitor = new(vif, log, model);
      scoreboard = new(log, report, bch, model);
      ctrl = '0;
    endfunction

    task start();
      vif.rx_line_data = '0;
      apb.idle();
      fork
        clock_reset.run_clock();
        client.run();
        gcc.run();
        gcc_sink.run();
        monitor.run();
      join_none
      clock_reset.reset(8);
      report.note($sformatf("rst_n released, block out of reset from cycle %0d", log.reset_release
                  ));

      // Leave the first cycles after rst_n to the register test
      wait_cycles(4);
    endtask

    task wait_cycles(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    // Print the result line and stop
    function void abort(string why);
      report.check(1'b0, why);
      $display("tb_top %s: %0d passed, %0d failed", test_name, report.passed, report.failed);
      $fatal(1, "tb_top %s: aborted", test_name);
    endfunction

    // Wait for a position within the current transmit frame
    task wait_phase(int phase);
      int waited;
      waited = 0;
      while (log.t0_online < 0) begin
        @(posedge vif.clk);
        waited++;
        if (waited > 4 * FRAME_WORDS) abort("no frame 0 on tx_line_data after the transmit reset");
      end
      do @(negedge vif.clk); while ((vif.cycle - log.t0_online) % FRAME_WORDS != phase);
    endtask

    task wait_frames(int count, int phase = 150);
      repeat (count) begin
        wait_cycles(FRAME_WORDS - 10);
        wait_phase(phase);
      end
    endtask

    task tx_reset(bit on);
      ctrl[CTRL_TX_SRST] = on;
      if (!on) log.t0_online = -1;
      apb.write(REG_CTRL, ctrl);
    endtask

    // Clear the transmit counters, which are only compared from here on
    task clear_tx_counters();
      logic [31:0] value;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        apb.read(REG_UNDERRUN + 12'(4 * ch), value);
        apb.read(REG_TX_DROP + 12'(4 * ch), value);
      end
    endtask

    // Hold the transmitter in reset, configure it and start. The task returns
    // at word 0 of frame 1, because frame 0 is only known once it has begun.
    task tx_start(logic [1:0] chan, bit bypass = 1'b0);
      tx_reset(1'b1);
      apb.write(REG_TX_CFG, {29'h0, bypass, chan});
      clear_tx_counters();
      tx_reset(1'b0);
      wait_phase(0);
      report.note($sformatf("frame 0 at cycle %0d", log.t0_online));
    endtask

    // Stop traffic, freeze the counters under reset and run the scoreboard
    task tx_finish();
      client.enabled = 1'b0;
      gcc.enabled = 1'b0;
      wait_phase(160);
      tx_reset(1'b1);
      finish_cycle = log.apb[$].cycle;
      wait_cycles(20);
      clear_tx_counters();
      report.note("checking the transmit line against the model");
      scoreboard.check_all(finish_cycle);
    endtask
  endclass

endpackage
