// Interrupt status and request

module acf_irq
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      uncorr_valid,
    input  logic [UNCORR_COUNT_W-1:0]                 uncorr_count,
    input  logic [   DEFER_INC_W-1:0]                 deferred,
    input  logic [      CHANNELS-1:0]                 underrun,
    input  logic [      CHANNELS-1:0][DROP_INC_W-1:0] drop_count,
    input  logic                                      gcc_drop,
    input  logic                                      lof_event,
    input  logic                                      lomf,
    input  logic                                      rx_bdi,
    input  logic                                      bei_valid,
    input  logic [      OH_BEI_W-1:0]                 bei,
    input  logic                                      mode_mismatch,
    input  logic [    PRBS_INC_W-1:0]                 prbs_err,
    input  logic [         IRQ_W-1:0]                 irq_clear,
    input  logic                                      irq_mask_write,
    input  logic [         IRQ_W-1:0]                 irq_mask_data,
    output logic [         IRQ_W-1:0]                 irq_mask,
    output logic [         IRQ_W-1:0]                 irq_status,
    output logic                                      irq
);

  logic             lomf_q;
  logic             rx_bdi_q;
  logic             drop_seen;
  logic [IRQ_W-1:0] events;
  logic [IRQ_W-1:0] status_q;
  logic [IRQ_W-1:0] status_next;
  logic [IRQ_W-1:0] mask_q;
  logic [IRQ_W-1:0] mask_next;
  logic             irq_q;

  // Keep the last levels for edge detection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lomf_q   <= 1'b0;
      rx_bdi_q <= 1'b0;
    end else begin
      lomf_q   <= lomf;
      rx_bdi_q <= rx_bdi;
    end
  end

  // Form the events
  always_comb begin
    drop_seen = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      drop_seen = drop_seen | (drop_count[c] != '0);
    end

    events                    = '0;
    events[IRQ_UNCORR]        = uncorr_valid & (uncorr_count != '0);
    events[IRQ_DEFER]         = (deferred != '0);
    events[IRQ_UNDERRUN]      = (underrun != '0);
    events[IRQ_TX_DROP]       = drop_seen;
    events[IRQ_GCC_DROP]      = gcc_drop;
    events[IRQ_LOF]           = lof_event;
    events[IRQ_LOMF]          = lomf & ~lomf_q;
    events[IRQ_BDI]           = rx_bdi & ~rx_bdi_q;
    events[IRQ_BEI]           = bei_valid & (bei != '0);
    events[IRQ_MODE_MISMATCH] = mode_mismatch;
    events[IRQ_PRBS_ERR]      = (prbs_err != '0);
  end

  // Let an event win over a clearing write
  assign status_next = events | (status_q & ~irq_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if ((events != '0) || (irq_clear != '0)) begin
      status_q <= status_next;
    end
  end

  // Hold the mask
  assign mask_next = irq_mask_write ? irq_mask_data : mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (irq_mask_write) begin
      mask_q <= mask_next;
    end
  end

  // Register the request from the next status and mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (status_next & mask_next) != '0;
    end
  end

  assign irq_status = status_q;
  assign irq_mask   = mask_q;
  assign irq        = irq_q;

endmodule
