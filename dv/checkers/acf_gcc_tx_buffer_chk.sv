// Transmit GCC buffer checker

module acf_gcc_tx_buffer_chk
  import acf_pkg::*;
  import acf_overhead_pkg::*;
#(
    parameter int unsigned BYTES = GCC_BYTES_PER_FRAME
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    srst,
    input logic                                    s_gcc_tvalid,
    input logic [     GCC_BYTE_W-1:0]              s_gcc_tdata,
    input logic                                    s_gcc_tready,
    input logic                                    frame_snapshot,
    input logic [          BYTES-1:0][GCC_BYTE_W-1:0] frame_bytes_q1,
    input logic [    GCC_COUNT_W-1:0]              frame_count_q1,
    input logic                                    track_pick
);

  localparam int unsigned INDEX_W = $clog2(BYTES) > 0 ? $clog2(BYTES) : 1;

  logic                   accept;
  logic                   started_q;
  logic [GCC_COUNT_W-1:0] fill_q;
  logic [GCC_COUNT_W-1:0] fill_base;
  logic [GCC_COUNT_W-1:0] count_q;
  logic                   frame_known_q;

  assign accept    = s_gcc_tvalid & s_gcc_tready;
  assign fill_base = frame_snapshot ? '0 : fill_q;

  // Count the bytes not yet assigned to a frame, and the bytes of the last frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      fill_q        <= '0;
      count_q       <= '0;
      frame_known_q <= 1'b0;
    end else begin
      started_q <= ~srst;
      if (srst) begin
        fill_q        <= '0;
        count_q       <= '0;
        frame_known_q <= 1'b0;
      end else begin
        fill_q <= fill_base + GCC_COUNT_W'(accept);
        if (frame_snapshot) begin
          count_q       <= fill_q;
          frame_known_q <= 1'b1;
        end
      end
    end
  end

  // Choose the byte to follow
  logic pick;

  acf_track_pick #(
      .SEED(16'hBEEF)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .track_pick(track_pick),
      .pick      (pick)
  );

  // Follow one accepted byte into the next frame and through it
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_FILL,
    TRACK_FRAME
  } track_state_e;

  track_state_e                  track_q;
  logic         [   INDEX_W-1:0] index_q;
  logic         [GCC_BYTE_W-1:0] tracked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q   <= TRACK_IDLE;
      index_q   <= '0;
      tracked_q <= '0;
    end else if (srst) begin
      track_q <= TRACK_IDLE;
    end else begin
      unique case (track_q)
        TRACK_IDLE: begin
          if (accept && pick) begin
            track_q   <= TRACK_FILL;
            index_q   <= INDEX_W'(fill_base);
            tracked_q <= s_gcc_tdata;
          end
        end
        TRACK_FILL: begin
          if (frame_snapshot) begin
            track_q <= TRACK_FRAME;
          end
        end
        default: begin
          if (frame_snapshot) begin
            track_q <= TRACK_IDLE;
          end
        end
      endcase
    end
  end

  // Check the ready rule, the count, the followed byte and the unused bytes
  logic ready_ok;
  logic count_ok;
  logic order_ok;
  logic zero_ok;

  assign ready_ok = s_gcc_tready == (started_q && !srst && fill_q != GCC_COUNT_W'(BYTES));
  assign count_ok = frame_count_q1 == count_q && fill_q <= GCC_COUNT_W'(BYTES);
  assign order_ok = track_q != TRACK_FRAME ||
      (GCC_COUNT_W'(index_q) < count_q && frame_bytes_q1[index_q] == tracked_q);

  always_comb begin
    zero_ok = 1'b1;
    for (int n = 0; n < BYTES; n++) begin
      if (frame_known_q && GCC_COUNT_W'(n) >= count_q && frame_bytes_q1[n] != '0) begin
        zero_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic past_reset_q = 1'b0;
  always_ff @(posedge clk) past_reset_q <= 1'b1;
  always_comb if (!past_reset_q) assume (!rst_n);
  always_comb if (rst_n && past_reset_q) assert (ready_ok);
  always_comb if (rst_n && past_reset_q) assert (count_ok);
  always_comb if (rst_n && past_reset_q) assert (order_ok);
  always_comb if (rst_n && past_reset_q) assert (zero_ok);
`else
  // Ready only with room, outside reset and from the cycle after it
  a_ready: assert property (@(posedge clk) disable iff (!rst_n) ready_ok);
  // Every byte accepted goes into the next frame once, in order, and the rest are zeros
  a_count: assert property (@(posedge clk) disable iff (!rst_n) count_ok);
  a_order: assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  a_zero: assert property (@(posedge clk) disable iff (!rst_n) zero_ok);
`endif

endmodule
