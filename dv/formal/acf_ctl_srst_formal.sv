// Control RX_SRST prediction proof harness

module acf_ctl_srst_formal
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_PROT_W-1:0] pprot
);

  logic pready;
  logic ctl_rx_srst_next;

  // Leave the other ports open. The proof drives an open input freely, and the status inputs
  // never reach the property.
  acf_ctl dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .ctl_rx_srst_next(ctl_rx_srst_next)
  );

  // Start in reset, then let the reset fall and release in any cycle
  logic past_reset_q = 1'b0;

  always_ff @(posedge clk) past_reset_q <= 1'b1;

  always_comb if (!past_reset_q) assume (!rst_n);

  // Follow the APB transfer, idle before the first cycle
  logic                  setup_q = 1'b0;
  logic                  waiting_q = 1'b0;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic                  pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [APB_STRB_W-1:0] pstrb_q;

  always_ff @(posedge clk) begin
    setup_q   <= psel & ~penable;
    waiting_q <= psel & penable & ~pready;
    paddr_q   <= paddr;
    pwrite_q  <= pwrite;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
  end

  // Keep to the APB4 transfer rules
  always_comb if (penable) assume (psel);
  always_comb if (setup_q || waiting_q) assume (psel && penable);
  always_comb if (setup_q || waiting_q) assume (paddr == paddr_q && pwrite == pwrite_q);
  always_comb if (setup_q || waiting_q) assume (pwdata == pwdata_q && pstrb == pstrb_q);
  always_comb if (!setup_q && !waiting_q) assume (!penable);

  // Check RX_SRST of the next cycle, also in reset
  logic srst_next_ok;

  assign srst_next_ok = ctl_rx_srst_next == dut.u_regs.ctrl_next.rx_srst;

  always_comb assert (srst_next_ok);

endmodule
