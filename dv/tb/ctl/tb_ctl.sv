// Monitor and control testbench

module tb_ctl;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_ctl_pkg::*;
  import acf_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SETTLE_CYCLES = 4;
  localparam int STATUS_SETTLE_CYCLES = 6;
  localparam int COUNTER_BURST_CYCLES = 400;
  localparam int SATURATION_PULSES = 65540;
  localparam logic [15:0] BEI_MAX = 16'hFFFF;
  localparam int BEI_FRAME_CYCLES = 40;
  localparam int BEI_FRAMES = 240;
  localparam int UNCORR_MAX = 2047;

  // Register header, compiled from the C side
  import "DPI-C" function int acf_regs_lookup(input string name, output int unsigned value);
  import "DPI-C" function int unsigned acf_regs_underrun_offset(input int channel);
  import "DPI-C" function int unsigned acf_regs_tx_drop_offset(input int channel);

  typedef struct {
    string name;
    logic [11:0] offset;
    logic [31:0] reset;
    logic [31:0] mask;
  } rw_reg_t;

  typedef struct {
    string name;
    logic [11:0] offset;
    int source;
  } counter_t;

  // Counter inputs driven by the testbench
  typedef enum int {
    SRC_CORR_ONES,
    SRC_CORR_ZEROS,
    SRC_UNCORR,
    SRC_DEFERRED,
    SRC_LOF,
    SRC_GCC_DROP,
    SRC_BEI,
    SRC_PRBS,
    SRC_RX_FRAMES,
    SRC_UNDERRUN0,
    SRC_TX_DROP0 = SRC_UNDERRUN0 + 4
  } source_e;

  logic clk;
  logic rst_n;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [APB_PROT_W-1:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic ctl_tx_srst;
  logic ctl_rx_srst;
  logic ctl_rx_srst_next;
  logic client_ctl_frame_end;
  tx_mode_t ctl_client_mode;
  logic ctl_line_prbs_gen_en;
  logic ctl_line_err_ratio_en;
  logic [ERR_GAP_W-1:0] ctl_line_err_gap;
  logic ctl_line_err_burst_en;
  logic [BURST_POS_W-1:0] ctl_line_burst_pos;
  logic [BURST_POS_W-1:0] ctl_line_burst_len;
  logic [WORD_IDX_W-1:0] ctl_line_burst_word;
  logic ctl_line_loopback;
  align_state_e align_ctl_state;
  logic align_ctl_in_frame;
  logic align_ctl_lof_event;
  logic deframer_ctl_frame_start;
  logic deframer_ctl_gcc_drop;
  logic deframer_ctl_lomf;
  logic deframer_ctl_rx_bdi;
  logic deframer_ctl_bei_valid;
  logic [OH_BEI_W-1:0] deframer_ctl_bei;
  logic deframer_ctl_mode_mismatch;
  logic [CHAN_W-1:0] deframer_ctl_chan;
  logic [ALIGN_FIELD_W-1:0] ctl_align_limit;
  logic [ALIGN_FIELD_W-1:0] ctl_align_n_lock;
  logic [ALIGN_FIELD_W-1:0] ctl_align_n_loss;
  logic [W_W-1:0] ctl_core_w;
  logic [W_W-1:0] ctl_core_w_loaded;
  logic ctl_window_fec_bypass;
  logic ctl_deframer_fec_bypass;
  logic ctl_line_prbs_chk_en;
  logic ctl_client_loopback;
  logic [CORR_INC_W-1:0] window_ctl_corr_ones;
  logic [CORR_INC_W-1:0] window_ctl_corr_zeros;
  logic core_ctl_uncorr_valid;
  logic [UNCORR_COUNT_W-1:0] core_ctl_uncorr_count;
  logic [DEFER_INC_W-1:0] core_ctl_deferred;
  logic window_ctl_adjusting;
  logic [W_W-1:0] core_ctl_w_in_use;
  logic [CHANNELS-1:0] client_ctl_underrun;
  logic [CHANNELS-1:0][DROP_INC_W-1:0] client_ctl_drop_count;
  logic [PRBS_INC_W-1:0] line_ctl_prbs_err;
  logic framer_ctl_bei_take;
  logic ctl_framer_bdi;
  logic [OH_BEI_W-1:0] ctl_framer_bei;

  acf_ctl dut (.*);

  acf_unit_report report;
  acf_unit_random random;
  string test_name;
  int seed;
  int cycle;

  // Sums of the increments offered to each counter
  longint offered[SRC_TX_DROP0+4];

  // Cycle in which the last APB access completed
  int apb_done_cycle;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle == WATCHDOG_CYCLES) begin
        $display("tb_ctl: FAIL watchdog at cycle %0d", cycle);
        $fatal(1, "tb_ctl: watchdog");
      end
    end
  end

  // Look a header symbol up and fail on a missing one
  function automatic logic [31:0] header(string name);
    int unsigned value;
    if (acf_regs_lookup(name, value) == 0) begin
      report.check(1'b0, $sformatf("header lacks %s", name));
      return '0;
    end
    return value;
  endfunction

  function automatic logic [11:0] offset(string name);
    return 12'(header({"ACF_", name, "_OFFSET"}));
  endfunction

  function automatic logic [31:0] mask(string name);
    return header({"ACF_", name, "_MASK"});
  endfunction

  // Place a value in a field given by its header mask
  function automatic logic [31:0] place(logic [31:0] field_mask, logic [31:0] value);
    int shift;
    shift = 0;
    while (shift < 32 && !field_mask[shift]) shift++;
    return (value << shift) & field_mask;
  endfunction

  function automatic logic [31:0] extract(logic [31:0] field_mask, logic [31:0] value);
    int shift;
    shift = 0;
    while (shift < 32 && !field_mask[shift]) shift++;
    return (value & field_mask) >> shift;
  endfunction

  // APB4 access in two cycles, with pready seen in the access cycle
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strobe,
                     output logic [31:0] rdata, output logic error);
    @(negedge clk);
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? data : 32'h0;
    pstrb   = write ? strobe : 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    while (1) begin
      @(posedge clk);
      if (pready) break;
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    apb_done_cycle = cycle - 1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    logic error;
    apb(1'b1, addr, data, strobe, unused, error);
    report.check(!error, $sformatf("write of 0x%03h completed with pslverr", addr));
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb(1'b0, addr, 32'h0, 4'h0, data, error);
    report.check(!error, $sformatf("read of 0x%03h completed with pslverr", addr));
  endtask

  task automatic clear_inputs();
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    client_ctl_frame_end = 1'b0;
    align_ctl_state = ALIGN_HUNT;
    align_ctl_in_frame = 1'b0;
    align_ctl_lof_event = 1'b0;
    deframer_ctl_frame_start = 1'b0;
    deframer_ctl_gcc_drop = 1'b0;
    deframer_ctl_lomf = 1'b0;
    deframer_ctl_rx_bdi = 1'b0;
    deframer_ctl_bei_valid = 1'b0;
    deframer_ctl_bei = '0;
    deframer_ctl_mode_mismatch = 1'b0;
    deframer_ctl_chan = '0;
    window_ctl_corr_ones = '0;
    window_ctl_corr_zeros = '0;
    core_ctl_uncorr_valid = 1'b0;
    core_ctl_uncorr_count = '0;
    core_ctl_deferred = '0;
    window_ctl_adjusting = 1'b0;
    core_ctl_w_in_use = '0;
    client_ctl_underrun = '0;
    client_ctl_drop_count = '0;
    line_ctl_prbs_err = '0;
    framer_ctl_bei_take = 1'b0;
  endtask

  task automatic reset_dut();
    clear_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    report.check(pready === 1'b1, "pready low after reset release");
  endtask

  // Registers that read back what was written, from the header
  function automatic void rw_registers(output rw_reg_t regs[$]);
    regs.push_back('{"CTRL", offset("CTRL"), header("ACF_CTRL_RESET"),
                     mask("CTRL_TX_SRST") | mask("CTRL_RX_SRST")});
    regs.push_back('{"TX_CFG", offset("TX_CFG"), header("ACF_TX_CFG_RESET"),
                     mask("TX_CFG_CHAN") | mask("TX_CFG_FEC_BYPASS")});
    regs.push_back('{"RX_CFG", offset("RX_CFG"), header("ACF_RX_CFG_RESET"),
                     mask("RX_CFG_W") | mask("RX_CFG_FEC_BYPASS")});
    regs.push_back('{"ALIGN_CFG", offset("ALIGN_CFG"), header("ACF_ALIGN_CFG_RESET"),
                     mask("ALIGN_CFG_T") | mask("ALIGN_CFG_N_LOCK") | mask("ALIGN_CFG_N_LOSS")});
    regs.push_back('{"LINE_CFG", offset("LINE_CFG"), header("ACF_LINE_CFG_RESET"),
                     mask("LINE_CFG_PRBS_GEN_EN") | mask("LINE_CFG_PRBS_CHK_EN") |
                     mask("LINE_CFG_LINE_LOOPBACK") | mask("LINE_CFG_CLIENT_LOOPBACK") |
                     mask("LINE_CFG_ERR_RATIO_EN") | mask("LINE_CFG_ERR_BURST_EN")});
    regs.push_back('{"ERR_GAP", offset("ERR_GAP"), header("ACF_ERR_GAP_RESET"),
                     mask("ERR_GAP_G")});
    regs.push_back('{"ERR_BURST", offset("ERR_BURST"), header("ACF_ERR_BURST_RESET"),
                     mask("ERR_BURST_POS") | mask("ERR_BURST_LEN") | mask("ERR_BURST_WORD")});
    regs.push_back('{"IRQ_MASK", offset("IRQ_MASK"), header("ACF_IRQ_MASK_RESET"),
                     header("ACF_IRQ_ALL_MASK")});
  endfunction

  function automatic void counters(output counter_t list[$]);
    list.push_back('{"CORR_ONES", offset("CORR_ONES"), SRC_CORR_ONES});
    list.push_back('{"CORR_ZEROS", offset("CORR_ZEROS"), SRC_CORR_ZEROS});
    list.push_back('{"UNCORR", offset("UNCORR"), SRC_UNCORR});
    list.push_back('{"DEFERRED", offset("DEFERRED"), SRC_DEFERRED});
    list.push_back('{"LOF_EVENTS", offset("LOF_EVENTS"), SRC_LOF});
    list.push_back('{"GCC_DROP", offset("GCC_DROP"), SRC_GCC_DROP});
    list.push_back('{"BEI_ACC", offset("BEI_ACC"), SRC_BEI});
    list.push_back('{"PRBS_ERR", offset("PRBS_ERR"), SRC_PRBS});
    list.push_back('{"RX_FRAMES", offset("RX_FRAMES"), SRC_RX_FRAMES});
    for (int c = 0; c < CHANNELS; c++) begin
      list.push_back('{$sformatf("UNDERRUN%0d", c), 12'(acf_regs_underrun_offset(c)),
                       SRC_UNDERRUN0 + c});
      list.push_back('{$sformatf("TX_DROP%0d", c), 12'(acf_regs_tx_drop_offset(c)),
                       SRC_TX_DROP0 + c});
    end
  endfunction

  // Drive one cycle of increments on the chosen sources and add them up
  task automatic drive_increments(bit enable[SRC_TX_DROP0+4], int max_value);
    int amount;
    @(negedge clk);
    clear_counter_inputs();
    foreach (enable[s]) begin
      if (!enable[s] || random.percent(30)) continue;
      amount = 1;
      case (s)
        SRC_CORR_ONES: begin
          amount = random.range(1, max_value);
          window_ctl_corr_ones = CORR_INC_W'(amount);
        end
        SRC_CORR_ZEROS: begin
          amount = random.range(1, max_value);
          window_ctl_corr_zeros = CORR_INC_W'(amount);
        end
        SRC_UNCORR: begin
          amount = random.range(1, max_value > 63 ? 63 : max_value);
          core_ctl_uncorr_valid = 1'b1;
          core_ctl_uncorr_count = UNCORR_COUNT_W'(amount);
        end
        SRC_DEFERRED: begin
          amount = random.range(1, 16);
          core_ctl_deferred = DEFER_INC_W'(amount);
        end
        SRC_LOF: align_ctl_lof_event = 1'b1;
        SRC_GCC_DROP: deframer_ctl_gcc_drop = 1'b1;
        SRC_BEI: begin
          amount = random.range(1, max_value);
          deframer_ctl_bei_valid = 1'b1;
          deframer_ctl_bei = OH_BEI_W'(amount);
        end
        SRC_PRBS: begin
          amount = random.range(1, max_value);
          line_ctl_prbs_err = PRBS_INC_W'(amount);
        end
        SRC_RX_FRAMES: begin
          amount = 0;
          core_ctl_uncorr_valid = 1'b1;
        end
        default: begin
          if (s < SRC_TX_DROP0) begin
            client_ctl_underrun[s-SRC_UNDERRUN0] = 1'b1;
          end else begin
            amount = random.range(1, (1 << DROP_INC_W) - 1);
            client_ctl_drop_count[s-SRC_TX_DROP0] = DROP_INC_W'(amount);
          end
        end
      endcase
      offered[s] += amount;
    end

    // Count a frame for every finished output, the uncorrectable count with it
    offered[SRC_RX_FRAMES] += int'(core_ctl_uncorr_valid);
  endtask

  task automatic clear_counter_inputs();
    window_ctl_corr_ones = '0;
    window_ctl_corr_zeros = '0;
    core_ctl_uncorr_valid = 1'b0;
    core_ctl_uncorr_count = '0;
    core_ctl_deferred = '0;
    align_ctl_lof_event = 1'b0;
    deframer_ctl_gcc_drop = 1'b0;
    deframer_ctl_bei_valid = 1'b0;
    deframer_ctl_bei = '0;
    line_ctl_prbs_err = '0;
    deframer_ctl_frame_start = 1'b0;
    client_ctl_underrun = '0;
    client_ctl_drop_count = '0;
  endtask

  // Reset values, read-write masks, byte strobes, read-only and unmapped addresses
  task automatic test_regs();
    rw_reg_t regs[$];
    logic [31:0] value;
    logic [31:0] data;
    logic error;
    logic [11:0] unmapped[$];
    rw_registers(regs);

    report.note("reset values from the header");
    read(offset("ID"), value);
    report.check(value == header("ACF_ID_VALUE"), $sformatf(
                 "ID 0x%08h, header 0x%08h", value, header("ACF_ID_VALUE")));
    foreach (regs[i]) begin
      read(regs[i].offset, value);
      report.check(value == regs[i].reset, $sformatf(
                   "%s at 0x%03h reads 0x%08h after reset, header 0x%08h",
                   regs[i].name, regs[i].offset, value, regs[i].reset));
    end
    read(offset("IRQ_STATUS"), value);
    report.check(value == header("ACF_IRQ_STATUS_RESET"), $sformatf(
                 "IRQ_STATUS 0x%08h after reset", value));

    report.note("read-write masks from the header fields");
    foreach (regs[i]) begin
      for (int k = 0; k < 4; k++) begin
        data = k == 0 ? 32'hFFFF_FFFF : (k == 1 ? 32'h0 : random.next());
        write(regs[i].offset, data);
        read(regs[i].offset, value);
        report.check(value == (data & regs[i].mask), $sformatf(
                     "%s wrote 0x%08h read 0x%08h, header mask 0x%08h",
                     regs[i].name, data, value, regs[i].mask));
      end
      write(regs[i].offset, regs[i].reset);
    end

    report.note("byte strobes");
    foreach (regs[i]) begin
      logic [3:0] strobe;
      logic [31:0] previous;
      logic [31:0] expected;
      strobe = 4'(random.next());
      previous = random.next();
      data = random.next();
      write(regs[i].offset, previous);
      write(regs[i].offset, data, strobe);
      for (int b = 0; b < 4; b++) expected[8*b+:8] = strobe[b] ? data[8*b+:8] : previous[8*b+:8];
      read(regs[i].offset, value);
      report.check(value == (expected & regs[i].mask), $sformatf(
                   "%s strobe %b read 0x%08h, expected 0x%08h",
                   regs[i].name, strobe, value, expected & regs[i].mask));
      write(regs[i].offset, regs[i].reset);
    end

    report.note("writes to read-only registers");
    write(offset("ID"), 32'h0);
    read(offset("ID"), value);
    report.check(value == header("ACF_ID_VALUE"), "ID changed by a write");
    write(offset("STATUS"), 32'hFFFF_FFFF);
    write(offset("PRE_FEC"), 32'hFFFF_FFFF);
    read(offset("PRE_FEC"), value);
    report.check(value == 32'h0, $sformatf("PRE_FEC 0x%08h after a write", value));

    report.note("unmapped addresses");
    unmapped = '{12'h02C, 12'h058, 12'h05C, 12'h080, 12'h0C0, 12'h7FC, 12'hFFC,
                 offset("CTRL") | 12'h1, offset("TX_CFG") | 12'h2, offset("RX_CFG") | 12'h3};
    foreach (unmapped[n]) begin
      logic [11:0] addr;
      addr = unmapped[n];
      apb(1'b0, addr, 32'h0, 4'h0, value, error);
      report.check(error && value == 32'h0, $sformatf(
                   "read of 0x%03h: pslverr %b prdata 0x%08h", addr, error, value));
      apb(1'b1, addr, 32'hFFFF_FFFF, 4'hF, value, error);
      report.check(error, $sformatf("write of 0x%03h without pslverr", addr));
    end
    foreach (regs[i]) begin
      read(regs[i].offset, value);
      report.check(value == regs[i].reset, $sformatf(
                   "%s 0x%08h after unmapped writes", regs[i].name, value));
    end

    test_fields();
    test_status();
  endtask

  // Field positions as seen by the logic, with the limits of the register map
  task automatic test_fields();
    int t;
    int n_lock;
    int n_loss;
    int w;
    int gap;
    logic [31:0] pos;
    logic [31:0] len;
    logic [31:0] word;

    report.note("control bits");
    write(offset("CTRL"), place(mask("CTRL_TX_SRST"), 1));
    repeat (2) @(negedge clk);
    report.check(ctl_tx_srst && !ctl_rx_srst, "CTRL.TX_SRST does not reach ctl_tx_srst alone");
    write(offset("CTRL"), place(mask("CTRL_RX_SRST"), 1));
    repeat (2) @(negedge clk);
    report.check(!ctl_tx_srst && ctl_rx_srst, "CTRL.RX_SRST does not reach ctl_rx_srst alone");

    // Hold the transmit path in reset and the receiver out of frame, so the shadows follow
    report.note("receive fields and their limits");
    write(offset("CTRL"), place(mask("CTRL_TX_SRST"), 1));
    for (int k = 0; k < 24; k++) begin
      t      = k < 16 ? k : random.below(16);
      n_lock = k < 16 ? 15 - k : random.below(16);
      n_loss = random.below(16);
      w      = k < 8 ? k : random.below(8);
      write(offset("ALIGN_CFG"), place(mask("ALIGN_CFG_T"), t) |
                                 place(mask("ALIGN_CFG_N_LOCK"), n_lock) |
                                 place(mask("ALIGN_CFG_N_LOSS"), n_loss));
      write(offset("RX_CFG"), place(mask("RX_CFG_W"), w) |
                              place(mask("RX_CFG_FEC_BYPASS"), k % 2));
      write(offset("LINE_CFG"), place(mask("LINE_CFG_PRBS_CHK_EN"), k % 3 == 0) |
                                place(mask("LINE_CFG_CLIENT_LOOPBACK"), k % 5 == 1));
      repeat (SETTLE_CYCLES) @(negedge clk);
      report.check(int'(ctl_align_limit) == (t > 8 ? 8 : t) &&
                   int'(ctl_align_n_lock) == (n_lock < 2 ? 2 : n_lock) &&
                   int'(ctl_align_n_loss) == (n_loss == 0 ? 1 : n_loss), $sformatf(
                   "ALIGN_CFG T %0d N_LOCK %0d N_LOSS %0d used as %0d %0d %0d",
                   t, n_lock, n_loss, ctl_align_limit, ctl_align_n_lock, ctl_align_n_loss));
      report.check(int'(ctl_core_w) == (w < 2 ? 2 : (w > 6 ? 6 : w)) &&
                   ctl_window_fec_bypass == k % 2 && ctl_deframer_fec_bypass == k % 2,
                   $sformatf("RX_CFG W %0d FEC_BYPASS %0d used as %0d %b %b", w, k % 2,
                             ctl_core_w, ctl_window_fec_bypass, ctl_deframer_fec_bypass));
      report.check(ctl_line_prbs_chk_en == (k % 3 == 0) && ctl_client_loopback == (k % 5 == 1),
                   $sformatf("LINE_CFG receive bits used as %b %b", ctl_line_prbs_chk_en,
                             ctl_client_loopback));
    end

    report.note("transmit fields and their limits");
    for (int k = 0; k < 24; k++) begin
      logic [5:0] bits;
      int chan;
      bits = 6'(random.next());
      gap  = k < 4 ? 98 + k : int'(random.next() & 32'hFFFF);
      pos  = random.below(2048);
      len  = random.below(2048);
      word = random.below(512);
      chan = random.below(3);
      write(offset("LINE_CFG"), place(mask("LINE_CFG_PRBS_GEN_EN"), bits[0]) |
                                place(mask("LINE_CFG_LINE_LOOPBACK"), bits[1]) |
                                place(mask("LINE_CFG_ERR_RATIO_EN"), bits[2]) |
                                place(mask("LINE_CFG_ERR_BURST_EN"), bits[3]));
      write(offset("ERR_GAP"), place(mask("ERR_GAP_G"), gap));
      write(offset("ERR_BURST"), place(mask("ERR_BURST_POS"), pos) |
                                 place(mask("ERR_BURST_LEN"), len) |
                                 place(mask("ERR_BURST_WORD"), word));
      write(offset("TX_CFG"), place(mask("TX_CFG_CHAN"), chan) |
                              place(mask("TX_CFG_FEC_BYPASS"), bits[4]));
      repeat (SETTLE_CYCLES) @(negedge clk);
      report.check(ctl_line_prbs_gen_en == bits[0] && ctl_line_loopback == bits[1] &&
                   ctl_line_err_ratio_en == bits[2] && ctl_line_err_burst_en == bits[3],
                   $sformatf("LINE_CFG transmit bits %b used as %b%b%b%b", bits[3:0],
                             ctl_line_err_burst_en, ctl_line_err_ratio_en, ctl_line_loopback,
                             ctl_line_prbs_gen_en));
      report.check(int'(ctl_line_err_gap) == (gap < 100 ? 100 : gap), $sformatf(
                   "ERR_GAP G %0d used as %0d", gap, ctl_line_err_gap));
      report.check(ctl_line_burst_pos == pos[10:0] && ctl_line_burst_len == len[10:0] &&
                   ctl_line_burst_word == word[8:0], $sformatf(
                   "ERR_BURST %0d %0d %0d used as %0d %0d %0d", pos, len, word,
                   ctl_line_burst_pos, ctl_line_burst_len, ctl_line_burst_word));
      report.check(int'(ctl_client_mode.cur_chan) == chan &&
                   ctl_client_mode.fec_bypass == bits[4], $sformatf(
                   "TX_CFG CHAN %0d FEC_BYPASS %b used as %0d %b in transmit reset", chan,
                   bits[4], ctl_client_mode.cur_chan, ctl_client_mode.fec_bypass));
    end
    write(offset("CTRL"), 32'h0);
  endtask

  // STATUS fields against the inputs they show
  // Let STATUS settle, then read it and check one bit
  task automatic check_status_bit(string field, bit expected, string what);
    logic [31:0] value;
    repeat (STATUS_SETTLE_CYCLES) @(negedge clk);
    read(offset("STATUS"), value);
    report.check(extract(mask(field), value) == 32'(expected),
                 $sformatf("%s: 0x%08h", what, value));
  endtask

  task automatic test_status();
    logic [31:0] value;
    report.note("STATUS fields");
    for (int k = 0; k < 32; k++) begin
      align_state_e state;
      logic lomf;
      logic bdi;
      logic [2:0] w_in_use;
      logic [1:0] chan;
      logic adjusting;
      state = align_state_e'(k < 4 ? k : random.below(4));
      lomf = random.percent(50);
      bdi = random.percent(50);
      w_in_use = 3'(random.range(2, 6));
      chan = 2'(random.below(3));
      adjusting = random.percent(50);
      @(negedge clk);
      align_ctl_state = state;
      align_ctl_in_frame = state == ALIGN_SYNC || state == ALIGN_LOSS;
      deframer_ctl_lomf = lomf;
      deframer_ctl_rx_bdi = bdi;
      core_ctl_w_in_use = w_in_use;
      deframer_ctl_chan = chan;
      window_ctl_adjusting = adjusting;
      repeat (STATUS_SETTLE_CYCLES) @(negedge clk);
      read(offset("STATUS"), value);
      report.check(extract(mask("STATUS_ALIGN_STATE"), value) == state &&
                   extract(mask("STATUS_IN_FRAME"), value) == align_ctl_in_frame &&
                   extract(mask("STATUS_LOMF"), value) == lomf &&
                   extract(mask("STATUS_RX_BDI"), value) == bdi &&
                   extract(mask("STATUS_W_IN_USE"), value) == w_in_use &&
                   extract(mask("STATUS_RX_CHAN"), value) == chan &&
                   extract(mask("STATUS_OUT_ADJUSTING"), value) == adjusting &&
                   extract(mask("STATUS_TX_CHAN"), value) == ctl_client_mode.cur_chan &&
                   extract(mask("STATUS_TX_ANNOUNCING"), value) == ctl_client_mode.ann_valid,
                   $sformatf("STATUS 0x%08h with state %0d lomf %b bdi %b W %0d chan %0d adjusting %b",
                             value, state, lomf, bdi, w_in_use, chan, adjusting));
      report.check(value[31:16] == 16'h0, $sformatf("STATUS reserved bits 0x%04h", value[31:16]));
    end

    report.note("STATUS.LOF and STATUS.MODE_MISMATCH");
    @(negedge clk);
    align_ctl_state = ALIGN_LOSS;
    align_ctl_in_frame = 1'b1;
    align_ctl_lof_event = 1'b1;
    @(negedge clk);
    align_ctl_lof_event = 1'b0;
    align_ctl_state = ALIGN_HUNT;
    align_ctl_in_frame = 1'b0;
    check_status_bit("STATUS_LOF", 1, "STATUS.LOF clear after a loss of frame entry");
    align_ctl_state = ALIGN_SYNC;
    align_ctl_in_frame = 1'b1;
    check_status_bit("STATUS_LOF", 0, "STATUS.LOF set in sync");
    deframer_ctl_mode_mismatch = 1'b1;
    @(negedge clk);
    deframer_ctl_mode_mismatch = 1'b0;
    check_status_bit("STATUS_MODE_MISMATCH", 1, "STATUS.MODE_MISMATCH clear after a mismatch");
    deframer_ctl_frame_start = 1'b1;
    @(negedge clk);
    deframer_ctl_frame_start = 1'b0;
    check_status_bit("STATUS_MODE_MISMATCH", 0,
                     "STATUS.MODE_MISMATCH set after the next frame start");
    clear_inputs();
  endtask

  // Read every counter while increments keep arriving, so reads meet increments
  task automatic test_counters();
    counter_t list[$];
    logic [31:0] value;
    longint taken[SRC_TX_DROP0+4];
    bit enable[SRC_TX_DROP0+4];
    counters(list);
    foreach (offered[s]) offered[s] = 0;
    foreach (taken[s]) taken[s] = 0;
    foreach (enable[s]) enable[s] = 1'b1;

    report.note("counters read to zero after reset");
    foreach (list[i]) begin
      read(list[i].offset, value);
      report.check(value == 32'h0, $sformatf("%s %0d after reset", list[i].name, value));
    end

    report.note("reads in the middle of increments lose no event");
    for (int round = 0; round < 6; round++) begin
      fork
        begin
          repeat (COUNTER_BURST_CYCLES) drive_increments(enable, 2000);
          @(negedge clk);
          clear_counter_inputs();
        end
        begin
          repeat (COUNTER_BURST_CYCLES / 8) begin
            int pick;
            pick = random.below(list.size());
            read(list[pick].offset, value);
            taken[list[pick].source] += value;
          end
        end
      join
    end
    repeat (SETTLE_CYCLES) @(negedge clk);
    foreach (list[i]) begin
      read(list[i].offset, value);
      taken[list[i].source] += value;
      report.check(taken[list[i].source] == offered[list[i].source], $sformatf(
                   "%s read a total of %0d, offered %0d", list[i].name, taken[list[i].source],
                   offered[list[i].source]));
      read(list[i].offset, value);
      report.check(value == 32'h0, $sformatf("%s %0d after a clearing read", list[i].name, value));
    end

    report.note("counters keep their value through both soft resets");
    foreach (enable[s]) enable[s] = s == SRC_GCC_DROP || s == SRC_UNDERRUN0 + 2;
    foreach (offered[s]) offered[s] = 0;
    repeat (50) drive_increments(enable, 1);
    @(negedge clk);
    clear_counter_inputs();
    write(offset("CTRL"), 32'hFFFF_FFFF);
    repeat (SETTLE_CYCLES) @(negedge clk);
    write(offset("CTRL"), 32'h0);
    read(offset("GCC_DROP"), value);
    report.check(value == offered[SRC_GCC_DROP], $sformatf(
                 "GCC_DROP %0d after soft resets, offered %0d", value, offered[SRC_GCC_DROP]));
    read(12'(acf_regs_underrun_offset(2)), value);
    report.check(value == offered[SRC_UNDERRUN0+2], $sformatf(
                 "UNDERRUN2 %0d after soft resets, offered %0d", value, offered[SRC_UNDERRUN0+2]));

    report.note("saturation of BEI_ACC");
    @(negedge clk);
    deframer_ctl_bei_valid = 1'b1;
    deframer_ctl_bei = BEI_MAX;
    repeat (SATURATION_PULSES) @(negedge clk);
    clear_counter_inputs();
    repeat (SETTLE_CYCLES) @(negedge clk);
    read(offset("BEI_ACC"), value);
    report.check(value == header("ACF_COUNTER_MAX"), $sformatf(
                 "BEI_ACC 0x%08h after %0d x 0x%04h", value, SATURATION_PULSES, BEI_MAX));
    read(offset("BEI_ACC"), value);
    report.check(value == 32'h0, $sformatf("BEI_ACC 0x%08h after its clearing read", value));
  endtask

  // Raise one interrupt event for a few cycles
  task automatic raise_event(int bit_index, int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      case (bit_index)
        header("ACF_IRQ_UNCORR_BIT"): begin
          core_ctl_uncorr_valid = 1'b1;
          core_ctl_uncorr_count = UNCORR_COUNT_W'(1);
        end
        header("ACF_IRQ_DEFER_BIT"): core_ctl_deferred = DEFER_INC_W'(1);
        header("ACF_IRQ_UNDERRUN_BIT"): client_ctl_underrun = CHANNELS'(1) << random.below(CHANNELS);
        header("ACF_IRQ_TX_DROP_BIT"):
        client_ctl_drop_count[random.below(CHANNELS)] = DROP_INC_W'(1);
        header("ACF_IRQ_GCC_DROP_BIT"): deframer_ctl_gcc_drop = 1'b1;
        header("ACF_IRQ_LOF_BIT"): align_ctl_lof_event = 1'b1;
        header("ACF_IRQ_LOMF_BIT"): deframer_ctl_lomf = ~deframer_ctl_lomf;
        header("ACF_IRQ_BDI_BIT"): deframer_ctl_rx_bdi = ~deframer_ctl_rx_bdi;
        header("ACF_IRQ_BEI_BIT"): begin
          deframer_ctl_bei_valid = 1'b1;
          deframer_ctl_bei = OH_BEI_W'(random.range(1, 100));
        end
        header("ACF_IRQ_MODE_MISMATCH_BIT"): deframer_ctl_mode_mismatch = 1'b1;
        header("ACF_IRQ_PRBS_ERR_BIT"): line_ctl_prbs_err = PRBS_INC_W'(1);
        default: report.check(1'b0, $sformatf("no event for bit %0d", bit_index));
      endcase
      @(negedge clk);
      clear_counter_inputs();
      core_ctl_deferred = '0;
      deframer_ctl_mode_mismatch = 1'b0;
      if (bit_index == header("ACF_IRQ_LOMF_BIT")) deframer_ctl_lomf = 1'b0;
      if (bit_index == header("ACF_IRQ_BDI_BIT")) deframer_ctl_rx_bdi = 1'b0;
    end
  endtask

  // Each event sets its own status bit, the mask gates irq, a one clears
  task automatic test_irq();
    logic [31:0] value;
    logic [31:0] all;
    string names[11];
    all = header("ACF_IRQ_ALL_MASK");
    names = '{"UNCORR", "DEFER", "UNDERRUN", "TX_DROP", "GCC_DROP", "LOF", "LOMF", "BDI", "BEI",
              "MODE_MISMATCH", "PRBS_ERR"};
    // Keep the receiver in frame so the in-frame events count
    align_ctl_state = ALIGN_SYNC;
    align_ctl_in_frame = 1'b1;
    repeat (SETTLE_CYCLES) @(negedge clk);
    write(offset("IRQ_STATUS"), all);
    read(offset("IRQ_STATUS"), value);
    report.check(value == 32'h0, $sformatf("IRQ_STATUS 0x%08h with no events", value));

    foreach (names[n]) begin
      int bit_index;
      bit_index = int'(header({"ACF_IRQ_", names[n], "_BIT"}));
      report.note($sformatf("event %s at bit %0d", names[n], bit_index));

      // Set with the mask clear
      write(offset("IRQ_MASK"), all & ~(32'h1 << bit_index));
      raise_event(bit_index);
      repeat (SETTLE_CYCLES) @(negedge clk);
      read(offset("IRQ_STATUS"), value);
      report.check(value == (32'h1 << bit_index), $sformatf(
                   "%s: IRQ_STATUS 0x%08h, expected bit %0d alone", names[n], value, bit_index));
      report.check(!irq, $sformatf("%s: irq high with its mask bit clear", names[n]));

      // Mask gates the level
      write(offset("IRQ_MASK"), 32'h1 << bit_index);
      repeat (2) @(negedge clk);
      report.check(irq, $sformatf("%s: irq low with status and mask set", names[n]));

      // A zero leaves the bit, a one clears it
      write(offset("IRQ_STATUS"), all & ~(32'h1 << bit_index));
      read(offset("IRQ_STATUS"), value);
      report.check(value == (32'h1 << bit_index), $sformatf(
                   "%s: IRQ_STATUS 0x%08h after writing zero to its bit", names[n], value));
      write(offset("IRQ_STATUS"), 32'h1 << bit_index);
      repeat (2) @(negedge clk);
      report.check(!irq, $sformatf("%s: irq high after the clearing write", names[n]));
      read(offset("IRQ_STATUS"), value);
      report.check(value == 32'h0, $sformatf(
                   "%s: IRQ_STATUS 0x%08h after the clearing write", names[n], value));

      // Events around the clearing write keep the bit set
      fork
        raise_event(bit_index, 12);
        begin
          repeat (6) @(negedge clk);
          write(offset("IRQ_STATUS"), 32'h1 << bit_index);
        end
      join
      repeat (SETTLE_CYCLES) @(negedge clk);
      read(offset("IRQ_STATUS"), value);
      report.check(value[bit_index], $sformatf(
                   "%s: IRQ_STATUS 0x%08h, an event next to the clearing write was lost",
                   names[n], value));
      write(offset("IRQ_STATUS"), all);
      write(offset("IRQ_MASK"), 32'h0);
    end
    clear_inputs();
  endtask

  // BEI sum. A cycle is named by the value of cycle at its falling edge. The
  // inputs driven there are sampled at the end of that cycle, and the outputs
  // seen there were registered at its start.
  typedef enum int {
    COUNTS_NONE,
    COUNTS_LOW,
    COUNTS_HIGH
  } count_mode_e;

  typedef struct {
    int take;
    logic [OH_BEI_W-1:0] value;
  } bei_take_t;

  typedef struct {
    int done;
    bit prbs_gen_en;
    bit line_loopback;
  } line_write_t;

  longint bei_counts[int];
  bei_take_t bei_takes[$];
  int srst_set[$];
  int srst_clear[$];
  line_write_t line_writes[$];
  count_mode_e count_mode;
  int next_word0;
  bit bei_running;

  // Stand in for the transmit path: frame boundary, take and take marker
  // Word 0 of frame f is on the line in T(f). The boundary is in T(f) - 12,
  // the take in T(f) - 7 and the marker in the cycle after the take. After a
  // transmit reset, word 0 of frame 0 follows the release by 12 cycles.
  task automatic drive_transmit();
    bit restart;
    bit srst_before;
    bit marker_due;
    restart = 1'b0;
    srst_before = 1'b0;
    marker_due = 1'b0;
    next_word0 = cycle + 1 + BEI_FRAME_CYCLES;
    while (bei_running) begin
      @(negedge clk);
      client_ctl_frame_end = 1'b0;
      framer_ctl_bei_take = marker_due;
      marker_due = 1'b0;
      core_ctl_uncorr_valid = 1'b0;
      core_ctl_uncorr_count = '0;

      if (ctl_tx_srst) begin
        restart = 1'b1;
      end else if (restart) begin
        restart = 1'b0;
        next_word0 = cycle - 1 + 12;
      end

      if (!restart) begin
        if (cycle == next_word0 - 12) client_ctl_frame_end = 1'b1;
        if (cycle == next_word0 - 7 && !ctl_tx_srst && !srst_before) begin
          bei_takes.push_back('{take: cycle, value: ctl_framer_bei});
          marker_due = 1'b1;
        end
        if (cycle == next_word0) next_word0 += BEI_FRAME_CYCLES;
      end
      srst_before = ctl_tx_srst;

      // Offer a count the way the decoder finishes a frame
      if (count_mode != COUNTS_NONE &&
          random.percent(count_mode == COUNTS_HIGH ? 80 : 30)) begin
        int amount;
        amount = count_mode == COUNTS_HIGH ? random.range(UNCORR_MAX - 100, UNCORR_MAX) :
            random.range(0, 40);
        core_ctl_uncorr_valid = 1'b1;
        core_ctl_uncorr_count = UNCORR_COUNT_W'(amount);
        bei_counts[cycle] = amount;
      end
    end
    @(negedge clk);
    clear_counter_inputs();
    client_ctl_frame_end = 1'b0;
    framer_ctl_bei_take = 1'b0;
  endtask

  task automatic wait_cycle(int target);
    while (cycle < target) @(negedge clk);
  endtask

  // Write CTRL.TX_SRST so that the write completes in the given cycle
  task automatic tx_srst_at(int done, bit value);
    wait_cycle(done - 2);
    write(offset("CTRL"), place(mask("CTRL_TX_SRST"), value));
    report.check(apb_done_cycle == done, $sformatf(
                 "CTRL write completed in %0d, planned %0d", apb_done_cycle, done));
    if (value) srst_set.push_back(apb_done_cycle);
    else srst_clear.push_back(apb_done_cycle);
  endtask

  task automatic line_cfg_at(int done, bit prbs_gen_en, bit line_loopback);
    wait_cycle(done - 2);
    write(offset("LINE_CFG"), place(mask("LINE_CFG_PRBS_GEN_EN"), prbs_gen_en) |
                              place(mask("LINE_CFG_LINE_LOOPBACK"), line_loopback));
    report.check(apb_done_cycle == done, $sformatf(
                 "LINE_CFG write completed in %0d, planned %0d", apb_done_cycle, done));
    line_writes.push_back('{done: apb_done_cycle, prbs_gen_en: prbs_gen_en,
                            line_loopback: line_loopback});
  endtask

  // Word 0 cycle of the next frame whose boundary is still ahead
  function automatic int coming_word0();
    return next_word0 - 12 > cycle + 3 ? next_word0 : next_word0 + BEI_FRAME_CYCLES;
  endfunction

  // Requests around the frames: transmit resets, line settings and count loads
  task automatic bei_requests();
    int word0;
    report.note("BEI: counts under steady frames");
    count_mode = COUNTS_LOW;
    wait_cycle(cycle + 20 * BEI_FRAME_CYCLES);

    report.note("BEI: TX_SRST set from the take to word 0 and just after");
    for (int offset_cycles = -8; offset_cycles <= 2; offset_cycles++) begin
      word0 = coming_word0() + BEI_FRAME_CYCLES;
      tx_srst_at(word0 + offset_cycles, 1'b1);
      tx_srst_at(apb_done_cycle + random.range(3, 2 * BEI_FRAME_CYCLES), 1'b0);
      wait_cycle(cycle + random.range(BEI_FRAME_CYCLES, 3 * BEI_FRAME_CYCLES));
    end

    report.note("BEI: PRBS_GEN_EN and LINE_LOOPBACK written around the frame boundary");
    for (int k = 0; k < 8; k++) begin
      bit prbs;
      bit loopback;
      prbs = k % 2 == 0;
      loopback = k % 2 == 1 || k == 4;
      word0 = coming_word0() + BEI_FRAME_CYCLES;
      line_cfg_at(word0 - 13 + k % 2, prbs, loopback);
      word0 += random.range(1, 3) * BEI_FRAME_CYCLES;
      line_cfg_at(word0 - 12 - (k / 2) % 2, 1'b0, 1'b0);
      wait_cycle(cycle + 2 * BEI_FRAME_CYCLES);
    end

    report.note("BEI: saturation, also of a returned value");
    count_mode = COUNTS_HIGH;
    wait_cycle(cycle + 6 * BEI_FRAME_CYCLES);
    word0 = coming_word0() + BEI_FRAME_CYCLES;
    tx_srst_at(word0 - 3, 1'b1);
    tx_srst_at(apb_done_cycle + 3, 1'b0);
    wait_cycle(cycle + 4 * BEI_FRAME_CYCLES);
    word0 = coming_word0() + BEI_FRAME_CYCLES;
    line_cfg_at(word0 - 13, 1'b1, 1'b0);
    line_cfg_at(word0 + BEI_FRAME_CYCLES - 13, 1'b0, 1'b0);
    wait_cycle(cycle + 4 * BEI_FRAME_CYCLES);
    count_mode = COUNTS_LOW;
    wait_cycle(cycle + 4 * BEI_FRAME_CYCLES);

    report.note("BEI: a long transmit reset with counts under it, then random requests");
    tx_srst_at(cycle + 5, 1'b1);
    count_mode = COUNTS_HIGH;
    wait_cycle(cycle + 3 * BEI_FRAME_CYCLES);
    count_mode = COUNTS_LOW;
    tx_srst_at(cycle + 5, 1'b0);
    while (bei_takes.size() < BEI_FRAMES) begin
      wait_cycle(cycle + random.range(1, 2 * BEI_FRAME_CYCLES));
      case (random.below(4))
        0: begin
          tx_srst_at(cycle + 2, 1'b1);
          tx_srst_at(cycle + random.range(2, 3 * BEI_FRAME_CYCLES), 1'b0);
        end
        1: line_cfg_at(cycle + 2, random.percent(50), random.percent(50));
        2: line_cfg_at(cycle + 2, 1'b0, 1'b0);
        default: count_mode = count_mode_e'(random.range(COUNTS_NONE, COUNTS_HIGH));
      endcase
    end
    line_cfg_at(cycle + 2, 1'b0, 1'b0);
    count_mode = COUNTS_LOW;
    wait_cycle(cycle + 4 * BEI_FRAME_CYCLES);
    bei_running = 1'b0;
  endtask

  function automatic bit in_tx_srst(int at);
    foreach (srst_set[i]) begin
      int last;
      last = i < srst_clear.size() ? srst_clear[i] : 32'h7FFF_FFFF;
      if (at >= srst_set[i] + 1 && at <= last) return 1'b1;
    end
    return 1'b0;
  endfunction

  // PRBS_GEN_EN or LINE_LOOPBACK in use for the frame with word 0 in word0
  function automatic bit line_settings_block(int word0);
    bit block;
    block = 1'b0;
    foreach (line_writes[i]) begin
      if (line_writes[i].done < word0 - 12) begin
        block = line_writes[i].prbs_gen_en || line_writes[i].line_loopback;
      end
    end
    return block;
  endfunction

  // Expected BEI of every frame sent, from the counts and the rule for sending
  task automatic check_bei_takes();
    int last_sent;
    int sent;
    int held_by_srst;
    int held_by_settings;
    int saturated;
    int count_in_take;
    int srst_at_word0_edge[2];
    longint sum;
    last_sent = -1;
    sent = 0;
    held_by_srst = 0;
    held_by_settings = 0;
    saturated = 0;
    count_in_take = 0;
    srst_at_word0_edge = '{0, 0};
    foreach (bei_takes[n]) begin
      int take;
      int last;
      int word0;
      bit srst_hit;
      logic [OH_BEI_W-1:0] expected;
      take = bei_takes[n].take;
      last = take - 1;
      word0 = take + 7;
      srst_hit = 1'b0;
      for (int c = last; c <= word0; c++) srst_hit |= in_tx_srst(c);
      foreach (srst_set[i]) begin
        if (srst_set[i] == word0 - 1) srst_at_word0_edge[0]++;
        if (srst_set[i] == word0) srst_at_word0_edge[1]++;
      end
      if (bei_counts.exists(take) && bei_counts[take] != 0) count_in_take++;
      if (srst_hit) begin
        held_by_srst++;
        continue;
      end
      if (line_settings_block(word0)) begin
        held_by_settings++;
        continue;
      end
      sum = 0;
      foreach (bei_counts[d]) begin
        if (d > last_sent && d <= last) sum += bei_counts[d];
      end
      expected = sum > longint'(BEI_MAX) ? BEI_MAX : OH_BEI_W'(sum);
      if (expected == BEI_MAX) saturated++;
      report.check(bei_takes[n].value == expected, $sformatf(
                   "BEI of the frame taken in %0d: %0d, expected %0d (counts from %0d to %0d)",
                   take, bei_takes[n].value, expected, last_sent + 1, last));
      last_sent = last;
      sent++;
    end
    report.note($sformatf(
                "BEI: %0d frames sent and checked, %0d held by TX_SRST, %0d by line settings, %0d saturated, %0d with a count in the take cycle",
                sent, held_by_srst, held_by_settings, saturated, count_in_take));
    report.check(sent > 100 && held_by_srst > 7 && held_by_settings > 6 && saturated > 2 &&
                 count_in_take > 10, "BEI: a case of the rule was not reached");
    report.check(srst_at_word0_edge[0] > 0 && srst_at_word0_edge[1] > 0,
                 "BEI: TX_SRST did not start in the word 0 cycle or the one after");
  endtask

  // Check that ctl_tx_srst follows the CTRL writes, a cycle late, because a
  // write is recorded in the cycle after it completes
  task automatic watch_tx_srst();
    bit srst_before;
    srst_before = 1'b0;
    while (bei_running) begin
      @(negedge clk);
      report.check(srst_before == in_tx_srst(cycle - 1), $sformatf(
                   "ctl_tx_srst %b in %0d against the CTRL writes", srst_before, cycle - 1));
      srst_before = ctl_tx_srst;
    end
  endtask

  task automatic test_bei_sum();
    report.note("BEI sum against the counts offered, the take and the frames sent");
    count_mode = COUNTS_NONE;
    bei_running = 1'b1;
    fork
      drive_transmit();
      bei_requests();
      watch_tx_srst();
    join
    check_bei_takes();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ctl_regs";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    report = new("tb_ctl");
    random = new(seed);
    report.note($sformatf("test %s, seed %0d", test_name, seed));
    reset_dut();
    case (test_name)
      "ctl_regs": test_regs();
      "ctl_counters": test_counters();
      "ctl_irq": test_irq();
      "ctl_bei_sum": test_bei_sum();
      default: $fatal(1, "tb_ctl: unknown test %s", test_name);
    endcase
    report.finish();
  end

endmodule
