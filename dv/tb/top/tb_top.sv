// Arcata-FEC top-level testbench

module tb_top;

  timeunit 1ns; timeprecision 10ps;

  import acf_tb_pkg::CLOCK_PERIOD;
  import acf_tb_mon_pkg::*;
  import acf_tb_top_tests_pkg::*;

  acf_tb_if vif ();

  acf_top dut (
      .clk(vif.clk),
      .rst_n(vif.rst_n),
      .paddr(vif.paddr),
      .psel(vif.psel),
      .penable(vif.penable),
      .pwrite(vif.pwrite),
      .pwdata(vif.pwdata),
      .pstrb(vif.pstrb),
      .pprot(vif.pprot),
      .prdata(vif.prdata),
      .pready(vif.pready),
      .pslverr(vif.pslverr),
      .irq(vif.irq),
      .s_client_tvalid(vif.s_client_tvalid),
      .s_client_tready(vif.s_client_tready),
      .s_client_tdata(vif.s_client_tdata),
      .s_client_tdest(vif.s_client_tdest),
      .m_client_tvalid(vif.m_client_tvalid),
      .m_client_tdata(vif.m_client_tdata),
      .m_client_tdest(vif.m_client_tdest),
      .m_client_tuser(vif.m_client_tuser),
      .s_gcc_tvalid(vif.s_gcc_tvalid),
      .s_gcc_tready(vif.s_gcc_tready),
      .s_gcc_tdata(vif.s_gcc_tdata),
      .m_gcc_tvalid(vif.m_gcc_tvalid),
      .m_gcc_tready(vif.m_gcc_tready),
      .m_gcc_tdata(vif.m_gcc_tdata),
      .tx_line_data(vif.tx_line_data),
      .rx_line_data(vif.rx_line_data)
  );

  // Leave out the probes of the control unit when make gls swaps in its
  // netlist, which has no counter or interrupt flops by name
`ifndef ACF_GLS_CTL
  logic [31:0] deposit_value;

  // Gather the per-channel counters, which sit in a generate loop
  logic [3:0][31:0] underrun_value;
  logic [3:0][31:0] underrun_increment;
  logic [3:0][31:0] tx_drop_value;
  logic [3:0][31:0] tx_drop_increment;
  for (genvar c = 0; c < 4; c++) begin : g_channel_probe
    assign underrun_value[c] = dut.u_ctl.u_counters.g_channel[c].u_underrun.value_q;
    assign underrun_increment[c] = 32'(dut.u_ctl.u_counters.g_channel[c].u_underrun.increment);
    assign tx_drop_value[c] = dut.u_ctl.u_counters.g_channel[c].u_tx_drop.value_q;
    assign tx_drop_increment[c] = 32'(dut.u_ctl.u_counters.g_channel[c].u_tx_drop.increment);
  end

  // Copy the counter flops and the interrupt state
  always @(negedge vif.clk) begin
    #(CLOCK_PERIOD * 7 / 32);
    mon_probe.value[MON_CORR_ONES] = dut.u_ctl.u_counters.u_corr_ones.value_q;
    mon_probe.value[MON_CORR_ZEROS] = dut.u_ctl.u_counters.u_corr_zeros.value_q;
    mon_probe.value[MON_UNCORR] = dut.u_ctl.u_counters.u_uncorr.value_q;
    mon_probe.value[MON_DEFERRED] = dut.u_ctl.u_counters.u_deferred.value_q;
    mon_probe.value[MON_LOF_EVENTS] = dut.u_ctl.u_counters.u_lof_events.value_q;
    mon_probe.value[MON_GCC_DROP] = dut.u_ctl.u_counters.u_gcc_drop.value_q;
    mon_probe.value[MON_BEI_ACC] = dut.u_ctl.u_counters.u_bei_acc.value_q;
    mon_probe.value[MON_PRBS_ERR] = dut.u_ctl.u_counters.u_prbs_err.value_q;
    mon_probe.value[MON_RX_FRAMES] = dut.u_ctl.u_counters.u_rx_frames.value_q;
    mon_probe.increment[MON_CORR_ONES] = longint'(dut.u_ctl.u_counters.u_corr_ones.increment);
    mon_probe.increment[MON_CORR_ZEROS] = longint'(dut.u_ctl.u_counters.u_corr_zeros.increment);
    mon_probe.increment[MON_UNCORR] = longint'(dut.u_ctl.u_counters.u_uncorr.increment);
    mon_probe.increment[MON_DEFERRED] = longint'(dut.u_ctl.u_counters.u_deferred.increment);
    mon_probe.increment[MON_LOF_EVENTS] = longint'(dut.u_ctl.u_counters.u_lof_events.increment);
    mon_probe.increment[MON_GCC_DROP] = longint'(dut.u_ctl.u_counters.u_gcc_drop.increment);
    mon_probe.increment[MON_BEI_ACC] = longint'(dut.u_ctl.u_counters.u_bei_acc.increment);
    mon_probe.increment[MON_PRBS_ERR] = longint'(dut.u_ctl.u_counters.u_prbs_err.increment);
    mon_probe.increment[MON_RX_FRAMES] = longint'(dut.u_ctl.u_counters.u_rx_frames.increment);
    for (int c = 0; c < 4; c++) begin
      mon_probe.value[MON_UNDERRUN_FIRST+c] = underrun_value[c];
      mon_probe.increment[MON_UNDERRUN_FIRST+c] = longint'(underrun_increment[c]);
      mon_probe.value[MON_TX_DROP_FIRST+c] = tx_drop_value[c];
      mon_probe.increment[MON_TX_DROP_FIRST+c] = longint'(tx_drop_increment[c]);
    end
    mon_probe.irq_status = dut.u_ctl.u_irq.status_q;
  end

  // Deposit a counter value that a monitor test asks for. This is test stimulus,
  // because saturation cannot be reached by traffic in simulation.
  always @(negedge vif.clk) begin
    #(CLOCK_PERIOD / 8);
    if (mon_probe.deposit_request) begin
      deposit_value = mon_probe.deposit_value;
      case (mon_probe.deposit_index)
        MON_CORR_ONES: force dut.u_ctl.u_counters.u_corr_ones.value_q = deposit_value;
        MON_CORR_ZEROS: force dut.u_ctl.u_counters.u_corr_zeros.value_q = deposit_value;
        MON_UNCORR: force dut.u_ctl.u_counters.u_uncorr.value_q = deposit_value;
        MON_DEFERRED: force dut.u_ctl.u_counters.u_deferred.value_q = deposit_value;
        MON_LOF_EVENTS: force dut.u_ctl.u_counters.u_lof_events.value_q = deposit_value;
        MON_GCC_DROP: force dut.u_ctl.u_counters.u_gcc_drop.value_q = deposit_value;
        MON_BEI_ACC: force dut.u_ctl.u_counters.u_bei_acc.value_q = deposit_value;
        MON_PRBS_ERR: force dut.u_ctl.u_counters.u_prbs_err.value_q = deposit_value;
        MON_RX_FRAMES: force dut.u_ctl.u_counters.u_rx_frames.value_q = deposit_value;
        MON_UNDERRUN_FIRST: force dut.u_ctl.u_counters.g_channel[0].u_underrun.value_q = deposit_value;
        MON_UNDERRUN_FIRST + 1: force dut.u_ctl.u_counters.g_channel[1].u_underrun.value_q = deposit_value;
        MON_UNDERRUN_FIRST + 2: force dut.u_ctl.u_counters.g_channel[2].u_underrun.value_q = deposit_value;
        MON_UNDERRUN_FIRST + 3: force dut.u_ctl.u_counters.g_channel[3].u_underrun.value_q = deposit_value;
        MON_TX_DROP_FIRST: force dut.u_ctl.u_counters.g_channel[0].u_tx_drop.value_q = deposit_value;
        MON_TX_DROP_FIRST + 1: force dut.u_ctl.u_counters.g_channel[1].u_tx_drop.value_q = deposit_value;
        MON_TX_DROP_FIRST + 2: force dut.u_ctl.u_counters.g_channel[2].u_tx_drop.value_q = deposit_value;
        MON_TX_DROP_FIRST + 3: force dut.u_ctl.u_counters.g_channel[3].u_tx_drop.value_q = deposit_value;
        default: ;
      endcase
      #(CLOCK_PERIOD / 16);
      case (mon_probe.deposit_index)
        MON_CORR_ONES: release dut.u_ctl.u_counters.u_corr_ones.value_q;
        MON_CORR_ZEROS: release dut.u_ctl.u_counters.u_corr_zeros.value_q;
        MON_UNCORR: release dut.u_ctl.u_counters.u_uncorr.value_q;
        MON_DEFERRED: release dut.u_ctl.u_counters.u_deferred.value_q;
        MON_LOF_EVENTS: release dut.u_ctl.u_counters.u_lof_events.value_q;
        MON_GCC_DROP: release dut.u_ctl.u_counters.u_gcc_drop.value_q;
        MON_BEI_ACC: release dut.u_ctl.u_counters.u_bei_acc.value_q;
        MON_PRBS_ERR: release dut.u_ctl.u_counters.u_prbs_err.value_q;
        MON_RX_FRAMES: release dut.u_ctl.u_counters.u_rx_frames.value_q;
        MON_UNDERRUN_FIRST: release dut.u_ctl.u_counters.g_channel[0].u_underrun.value_q;
        MON_UNDERRUN_FIRST + 1: release dut.u_ctl.u_counters.g_channel[1].u_underrun.value_q;
        MON_UNDERRUN_FIRST + 2: release dut.u_ctl.u_counters.g_channel[2].u_underrun.value_q;
        MON_UNDERRUN_FIRST + 3: release dut.u_ctl.u_counters.g_channel[3].u_underrun.value_q;
        MON_TX_DROP_FIRST: release dut.u_ctl.u_counters.g_channel[0].u_tx_drop.value_q;
        MON_TX_DROP_FIRST + 1: release dut.u_ctl.u_counters.g_channel[1].u_tx_drop.value_q;
        MON_TX_DROP_FIRST + 2: release dut.u_ctl.u_counters.g_channel[2].u_tx_drop.value_q;
        MON_TX_DROP_FIRST + 3: release dut.u_ctl.u_counters.g_channel[3].u_tx_drop.value_q;
        default: ;
      endcase
      mon_probe.deposit_request = 1'b0;
    end
  end
`endif

  // Copy the checker counts
  always @(negedge vif.clk) begin
    #(CLOCK_PERIOD * 7 / 32);
    // make gls leaves out this checker with the set memory netlists, whose
    // flops it reads by name
`ifndef ACF_GLS_NO_SYN_INV
    mon_probe.syn_inv_slots = dut.u_dec_core.u_syn_inv_chk.slot_checks;
`endif
    mon_probe.timing_words = dut.u_rx_timing_chk.words_checked;
  end

  acf_tb_top_tests tests;

  initial begin
    tests = new(vif);
    fork
      tests.watchdog();
    join_none
    tests.run();
  end

endmodule
