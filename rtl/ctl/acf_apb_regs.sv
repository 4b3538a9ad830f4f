// APB register file

module acf_apb_regs
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      ready_rst_n,
    input  logic                                      ready,
    input  logic        [APB_ADDR_W-1:0]              paddr,
    input  logic                                      psel,
    input  logic                                      penable,
    input  logic                                      pwrite,
    input  logic        [APB_DATA_W-1:0]              pwdata,
    input  logic        [APB_STRB_W-1:0]              pstrb,
    output logic        [APB_DATA_W-1:0]              prdata,
    output logic                                      pready,
    output logic                                      pslverr,
    input  logic        [     IRQ_W-1:0]              irq_status,
    input  logic        [     IRQ_W-1:0]              irq_mask,
    input  status_reg_t                               status,
    input  logic        [   COUNT_W-1:0]              pre_fec,
    input  logic        [  COUNTERS-1:0][COUNT_W-1:0] counter_value,
    output logic        [  COUNTERS-1:0]              counter_clear,
    output logic                                      tx_srst,
    output logic                                      rx_srst,
    output logic                                      rx_srst_next,
    output cfg_regs_t                                 cfg,
    output logic                                      rx_cfg_write,
    output logic        [       W_W-1:0]              rx_cfg_w_next,
    output logic                                      irq_mask_write,
    output logic        [     IRQ_W-1:0]              irq_mask_data,
    output logic        [     IRQ_W-1:0]              irq_clear
);

  logic                                        access_phase;
  logic                                        write_access;
  logic                                        read_access;
  logic      [REG_INDEX_W-1:0]                 access_index;
  logic                                        access_mapped;
  ctrl_reg_t                                   ctrl_q;
  ctrl_reg_t                                   ctrl_next;
  cfg_regs_t                                   cfg_q;
  cfg_regs_t                                   cfg_next;
  logic                                        ctrl_write_ahead;
  // Only RX_SRST of the merged word is used
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_reg_t                                   ctrl_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        rx_srst_ahead;
  logic                                        rx_srst_next_q;
  logic      [  REG_WORDS-1:0][APB_DATA_W-1:0] read_data;

  // Decode the address held through the access phase
  assign access_phase  = psel & penable & ready;
  assign access_index  = paddr[REG_BYTE_OFFSET_W+:REG_INDEX_W];
  assign access_mapped = reg_mapped(paddr);

  assign write_access  = access_phase & pwrite & access_mapped;
  assign read_access   = access_phase & ~pwrite & access_mapped;

  function automatic logic written(input reg_index_e index);
    return write_access && (access_index == index);
  endfunction

  // Merge write data into the addressed register
  always_comb begin
    ctrl_next = ctrl_q;
    if (written(REG_CTRL)) begin
      ctrl_next = ctrl_reg_t'(byte_merge(ctrl_q, pwdata, pstrb));
      ctrl_next.rsvd = '0;
    end

    cfg_next = cfg_q;
    if (written(REG_TX_CFG)) begin
      cfg_next.tx_cfg = tx_cfg_reg_t'(byte_merge(cfg_q.tx_cfg, pwdata, pstrb));
      cfg_next.tx_cfg.rsvd = '0;
    end
    if (written(REG_RX_CFG)) begin
      cfg_next.rx_cfg = rx_cfg_reg_t'(byte_merge(cfg_q.rx_cfg, pwdata, pstrb));
      cfg_next.rx_cfg.rsvd = '0;
    end
    if (written(REG_ALIGN_CFG)) begin
      cfg_next.align_cfg = align_cfg_reg_t'(byte_merge(cfg_q.align_cfg, pwdata, pstrb));
      cfg_next.align_cfg.rsvd_high = '0;
      cfg_next.align_cfg.rsvd_mid = '0;
      cfg_next.align_cfg.rsvd_low = '0;
    end
    if (written(REG_LINE_CFG)) begin
      cfg_next.line_cfg = line_cfg_reg_t'(byte_merge(cfg_q.line_cfg, pwdata, pstrb));
      cfg_next.line_cfg.rsvd = '0;
    end
    if (written(REG_ERR_GAP)) begin
      cfg_next.err_gap = err_gap_reg_t'(byte_merge(cfg_q.err_gap, pwdata, pstrb));
      cfg_next.err_gap.rsvd = '0;
    end
    if (written(REG_ERR_BURST)) begin
      cfg_next.err_burst = err_burst_reg_t'(byte_merge(cfg_q.err_burst, pwdata, pstrb));
      cfg_next.err_burst.rsvd = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else if (written(REG_CTRL)) begin
      ctrl_q <= ctrl_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_REGS_RESET;
    end else if (write_access) begin
      cfg_q <= cfg_next;
    end
  end

  // Pass interrupt writes to the status and mask
  assign irq_clear      = written(REG_IRQ_STATUS) ? IRQ_W'(byte_merge('0, pwdata, pstrb)) : '0;
  assign irq_mask_write = written(REG_IRQ_MASK);
  assign irq_mask_data  = IRQ_W'(byte_merge(APB_DATA_W'(irq_mask), pwdata, pstrb));

  // Collect read data
  always_comb begin
    read_data = '0;
    read_data[REG_ID] = BLOCK_ID;
    read_data[REG_CTRL] = ctrl_q;
    read_data[REG_TX_CFG] = cfg_q.tx_cfg;
    read_data[REG_RX_CFG] = cfg_q.rx_cfg;
    read_data[REG_ALIGN_CFG] = cfg_q.align_cfg;
    read_data[REG_LINE_CFG] = cfg_q.line_cfg;
    read_data[REG_ERR_GAP] = cfg_q.err_gap;
    read_data[REG_ERR_BURST] = cfg_q.err_burst;
    read_data[REG_IRQ_STATUS] = APB_DATA_W'(irq_status);
    read_data[REG_IRQ_MASK] = APB_DATA_W'(irq_mask);
    read_data[REG_STATUS] = status;
    read_data[REG_PRE_FEC] = pre_fec;
    for (int c = 0; c < COUNTERS; c++) begin
      read_data[counter_reg(counter_e'(c))] = counter_value[c];
    end
  end

  assign prdata  = read_access ? read_data[access_index] : '0;
  assign pready  = ready;
  assign pslverr = access_phase & ~access_mapped;

  // Clear counters on read
  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      counter_clear[c] = read_access && (access_index == counter_reg(counter_e'(c)));
    end
  end

  // Predict RX_SRST of the cycle after next. APB4 holds the address, direction and data from
  // the setup phase to completion, so a CTRL write that completes in the next cycle is seen now
  // in its setup phase or in a waiting access phase, and no CTRL write completes in this one.
  assign ctrl_write_ahead = psel & pwrite & access_mapped & (access_index == REG_CTRL)
      & (~penable | ~ready);
  assign ctrl_ahead = ctrl_reg_t'(byte_merge(ctrl_q, pwdata, pstrb));
  assign rx_srst_ahead = ctrl_write_ahead ? ctrl_ahead.rx_srst : ctrl_next.rx_srst;

  // Show RX_SRST a cycle ahead to the decoding core from a flop. Reset it with pready and not
  // with the registers, so that it already captures in the last cycle with pready low, from
  // which an access held through the reset completes.
  always_ff @(posedge clk or negedge ready_rst_n) begin
    if (!ready_rst_n) begin
      rx_srst_next_q <= 1'b0;
    end else begin
      rx_srst_next_q <= rx_srst_ahead;
    end
  end

  assign tx_srst       = ctrl_q.tx_srst;
  assign rx_srst       = ctrl_q.rx_srst;
  assign rx_srst_next  = rx_srst_next_q;
  assign cfg           = cfg_q;
  assign rx_cfg_write  = written(REG_RX_CFG);
  assign rx_cfg_w_next = cfg_next.rx_cfg.w;

endmodule
