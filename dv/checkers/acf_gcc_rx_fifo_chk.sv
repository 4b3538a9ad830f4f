// Receive GCC FIFO checker

module acf_gcc_rx_fifo_chk
  import acf_overhead_pkg::*;
#(
    parameter int unsigned DEPTH = GCC_RX_FIFO_DEPTH
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      srst,
    input logic                      write_valid,
    input logic [    GCC_BYTE_W-1:0] write_data,
    input logic                      write_drop,
    input logic                      m_gcc_tvalid,
    input logic [    GCC_BYTE_W-1:0] m_gcc_tdata,
    input logic                      m_gcc_tready,
    input logic [$clog2(DEPTH):0]    fifo_level,
    input logic                      track_pick
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH) + 1;

  logic               take;
  logic               full;
  logic               accept;
  logic [LEVEL_W-1:0] level_q;

  // Count the bytes held, the offered one included, as the interface specification states
  assign take   = m_gcc_tvalid & m_gcc_tready;
  assign full   = level_q == LEVEL_W'(DEPTH);
  assign accept = write_valid & ~srst & ~full;

  // Keep only an offered byte that is not taken through a soft reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (srst) begin
      level_q <= LEVEL_W'(m_gcc_tvalid && !m_gcc_tready);
    end else begin
      level_q <= level_q + LEVEL_W'(accept) - LEVEL_W'(take);
    end
  end

  // Choose the byte to follow
  logic pick;

  acf_track_pick #(
      .SEED(16'hACE1)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .track_pick(track_pick),
      .pick      (pick)
  );

  // Follow one accepted byte and count the bytes ahead of it
  logic                  tracking_q;
  logic [   LEVEL_W-1:0] ahead_q;
  logic [GCC_BYTE_W-1:0] tracked_q;
  logic                  tracked_head;

  assign tracked_head = tracking_q && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      tracked_q  <= '0;
    end else if (srst) begin
      if (!(tracked_head && m_gcc_tvalid && !m_gcc_tready)) begin
        tracking_q <= 1'b0;
      end
    end else if (tracking_q) begin
      if (take && ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else if (take) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (accept && pick) begin
      tracking_q <= 1'b1;
      ahead_q    <= level_q - LEVEL_W'(take);
      tracked_q  <= write_data;
    end
  end

  // Remember an offer that was not taken
  logic                  waiting_q;
  logic [GCC_BYTE_W-1:0] waiting_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q      <= 1'b0;
      waiting_data_q <= '0;
    end else begin
      waiting_q      <= m_gcc_tvalid & ~m_gcc_tready;
      waiting_data_q <= m_gcc_tdata;
    end
  end

  logic drop_ok;
  logic level_ok;
  logic offer_ok;
  logic order_ok;
  logic hold_ok;
  logic srst_offer_ok;

  assign drop_ok       = write_drop == (write_valid && !srst && full);
  assign level_ok      = (srst || fifo_level == level_q) && level_q <= LEVEL_W'(DEPTH);
  assign offer_ok      = !m_gcc_tvalid || level_q != '0;
  assign order_ok      = !(tracked_head && m_gcc_tvalid) || m_gcc_tdata == tracked_q;
  assign hold_ok       = !waiting_q || (m_gcc_tvalid && m_gcc_tdata == waiting_data_q);
  assign srst_offer_ok = !(srst && m_gcc_tvalid) || waiting_q;

  // Note a held byte that must be offered in the next cycle
  logic due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= 1'b0;
    end else begin
      due_q <= !srst && level_q > LEVEL_W'(take);
    end
  end

`ifdef FORMAL
  logic past_reset_q = 1'b0;
  always_ff @(posedge clk) past_reset_q <= 1'b1;
  always_comb if (!past_reset_q) assume (!rst_n);
  always_comb if (rst_n && past_reset_q) assert (drop_ok);
  always_comb if (rst_n && past_reset_q) assert (level_ok);
  always_comb if (rst_n && past_reset_q) assert (offer_ok);
  always_comb if (rst_n && past_reset_q) assert (order_ok);
  always_comb if (rst_n && past_reset_q) assert (hold_ok);
  always_comb if (rst_n && past_reset_q) assert (srst_offer_ok);
  always_comb if (rst_n && past_reset_q && due_q) assert (m_gcc_tvalid || srst);
`else
  // A byte that finds the FIFO full is dropped, and only then
  a_drop: assert property (@(posedge clk) disable iff (!rst_n) drop_ok);
  // The level counts every byte held and never exceeds the depth
  a_level: assert property (@(posedge clk) disable iff (!rst_n) level_ok);
  // Bytes leave once each and in order
  a_offer: assert property (@(posedge clk) disable iff (!rst_n) offer_ok);
  a_order: assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  a_next: assert property (@(posedge clk) disable iff (!rst_n) due_q |-> m_gcc_tvalid || srst);
  // An offer holds its byte until taken, and no new byte is offered in a soft reset
  a_hold: assert property (@(posedge clk) disable iff (!rst_n) hold_ok);
  a_srst_offer: assert property (@(posedge clk) disable iff (!rst_n) srst_offer_ok);
`endif

endmodule
