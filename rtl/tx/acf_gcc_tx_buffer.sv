// Transmit GCC double buffer

module acf_gcc_tx_buffer
  import acf_pkg::*;
  import acf_overhead_pkg::*;
#(
    parameter int unsigned BYTES = GCC_BYTES_PER_FRAME
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   srst,
    input  logic                                   s_gcc_tvalid,
    input  logic [ GCC_BYTE_W-1:0]                 s_gcc_tdata,
    output logic                                   s_gcc_tready,
    input  logic                                   frame_snapshot,
    output logic [      BYTES-1:0][GCC_BYTE_W-1:0] frame_bytes_q1,
    output logic [GCC_COUNT_W-1:0]                 frame_count_q1
);

  logic [      BYTES-1:0][GCC_BYTE_W-1:0] fill_bytes_q;
  logic [GCC_COUNT_W-1:0]                 fill_count_q;
  logic [GCC_COUNT_W-1:0]                 fill_base;
  logic [GCC_COUNT_W-1:0]                 fill_count_next;
  logic                                   full_q;
  logic                                   accept;

  if (BYTES < 1 || BYTES > GCC_BYTES_PER_FRAME) begin : g_size_check
    $error("acf_gcc_tx_buffer holds at most the bytes of one frame");
  end

  // Accept while the fill side has room, from one cycle after reset
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= ~srst;
    end
  end

  assign s_gcc_tready = running_q & ~srst & ~full_q;
  assign accept = s_gcc_tvalid & s_gcc_tready;

  // Restart the fill side at a snapshot
  assign fill_base = frame_snapshot ? '0 : fill_count_q;
  assign fill_count_next = fill_base + GCC_COUNT_W'(accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q <= '0;
      full_q <= 1'b0;
    end else if (srst) begin
      fill_count_q <= '0;
      full_q <= 1'b0;
    end else begin
      fill_count_q <= fill_count_next;
      full_q <= fill_count_next == GCC_COUNT_W'(BYTES);
    end
  end

  // Write the accepted byte
  always_ff @(posedge clk) begin
    for (int n = 0; n < BYTES; n++) begin
      if (accept && fill_base == GCC_COUNT_W'(n)) begin
        fill_bytes_q[n] <= s_gcc_tdata;
      end
    end
  end

  // Hand the fill side to the frame, unused bytes as zeros
  always_ff @(posedge clk) begin
    if (frame_snapshot) begin
      for (int n = 0; n < BYTES; n++) begin
        frame_bytes_q1[n] <= (GCC_COUNT_W'(n) < fill_count_q) ? fill_bytes_q[n] : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q1 <= '0;
    end else if (srst) begin
      frame_count_q1 <= '0;
    end else if (frame_snapshot) begin
      frame_count_q1 <= fill_count_q;
    end
  end

endmodule
