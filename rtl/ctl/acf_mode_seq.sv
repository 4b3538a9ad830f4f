// Transmit mode sequencer

module acf_mode_seq
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tx_reset,
    input  logic                  tx_frame_end,
    input  logic     [CHAN_W-1:0] cfg_chan,
    input  logic                  fec_bypass,
    output tx_mode_t              mode
);

  localparam logic [ANN_LEFT_W-1:0] ANN_START = ANN_LEFT_W'(ANN_FRAMES);
  localparam logic [ANN_LEFT_W-1:0] ANN_LAST = ANN_LEFT_W'(1);

  logic                  update;
  logic [    CHAN_W-1:0] cur_chan_q;
  logic [    CHAN_W-1:0] cur_chan_next;
  logic                  ann_valid_q;
  logic                  ann_valid_next;
  logic [    CHAN_W-1:0] ann_chan_q;
  logic [    CHAN_W-1:0] ann_chan_next;
  logic [ANN_LEFT_W-1:0] ann_left_q;
  logic [ANN_LEFT_W-1:0] ann_left_next;

  assign update = tx_frame_end | tx_reset;

  // Step the announcement at the frame boundary
  // The register value is compared, not its shadow, because it is the value the
  // CHAN shadow takes at this same edge and the first announcing frame starts now.
  always_comb begin
    cur_chan_next  = cur_chan_q;
    ann_valid_next = ann_valid_q;
    ann_chan_next  = ann_chan_q;
    ann_left_next  = ann_left_q;

    if (tx_reset) begin
      if (cfg_chan != CHAN_RSVD) begin
        cur_chan_next = cfg_chan;
      end
      ann_valid_next = 1'b0;
      ann_chan_next  = CHAN_1X400;
      ann_left_next  = '0;
    end else if (ann_valid_q) begin
      if (ann_left_q == ANN_LAST) begin
        cur_chan_next  = ann_chan_q;
        ann_valid_next = 1'b0;
        ann_chan_next  = CHAN_1X400;
        ann_left_next  = '0;
      end else begin
        ann_left_next = ann_left_q - ANN_LEFT_W'(1);
      end
    end else if (cfg_chan != cur_chan_q && cfg_chan != CHAN_RSVD) begin
      ann_valid_next = 1'b1;
      ann_chan_next  = cfg_chan;
      ann_left_next  = ANN_START;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_chan_q  <= CHAN_1X400;
      ann_valid_q <= 1'b0;
      ann_chan_q  <= CHAN_1X400;
      ann_left_q  <= '0;
    end else if (update) begin
      cur_chan_q  <= cur_chan_next;
      ann_valid_q <= ann_valid_next;
      ann_chan_q  <= ann_chan_next;
      ann_left_q  <= ann_left_next;
    end
  end

  assign mode.fec_bypass = fec_bypass;
  assign mode.cur_chan   = cur_chan_q;
  assign mode.ann_valid  = ann_valid_q;
  assign mode.ann_chan   = ann_chan_q;
  assign mode.ann_left   = ann_left_q;

endmodule
