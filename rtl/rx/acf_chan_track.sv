// Receive channelization tracker

module acf_chan_track
  import acf_pkg::*;
  import acf_overhead_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    srst,
    input  logic                    frame_valid,
    input  logic                    frame_first,
    input  logic [      CHAN_W-1:0] frame_cur_chan,
    input  logic                    frame_ann_valid,
    input  logic [      CHAN_W-1:0] frame_ann_chan,
    input  logic [MULTIFRAME_W-1:0] frame_ann_fc,
    input  logic [MULTIFRAME_W-1:0] frame_multiframe,
    output logic [      CHAN_W-1:0] chan_q
);

  localparam int unsigned RUN_W = $clog2(CHAN_RUN + 1);

  logic                    armed_q;
  logic [      CHAN_W-1:0] armed_chan_q;
  logic [MULTIFRAME_W-1:0] armed_fc_q;
  logic                    last_ann_valid_q;
  logic [      CHAN_W-1:0] last_ann_chan_q;
  logic [MULTIFRAME_W-1:0] last_ann_fc_q;
  logic [      CHAN_W-1:0] last_cur_q;
  logic [       RUN_W-1:0] run_q;

  logic                    cur_usable;
  logic                    ann_usable;
  logic [       RUN_W-1:0] run;
  logic                    run_adopt;
  logic                    armed_switch;
  logic                    pair_arms;
  logic [      CHAN_W-1:0] chan_next;

  assign cur_usable = frame_cur_chan != CHAN_RSVD;
  assign ann_usable = frame_ann_valid & (frame_ann_chan != CHAN_RSVD);

  // Count frames in a row with the same CUR_CHAN
  always_comb begin
    if (frame_first || frame_cur_chan != last_cur_q) begin
      run = RUN_W'(1);
    end else if (run_q == RUN_W'(CHAN_RUN)) begin
      run = run_q;
    end else begin
      run = run_q + 1'b1;
    end
  end

  // Adopt a CUR_CHAN held for CHAN_RUN frames that differs from the previous frame
  assign run_adopt = (run == RUN_W'(CHAN_RUN)) & cur_usable & (frame_cur_chan != chan_q);

  // Switch at the armed frame count, armed by earlier frames only
  assign armed_switch = armed_q & (frame_multiframe == armed_fc_q);

  // Two identical announcements in a row arm a switch
  assign pair_arms = ann_usable & last_ann_valid_q &
      (frame_ann_chan == last_ann_chan_q) & (frame_ann_fc == last_ann_fc_q);

  // Decide the channelization of this frame
  always_comb begin
    chan_next = chan_q;
    if (frame_first) begin
      if (cur_usable) begin
        chan_next = frame_cur_chan;
      end
    end else if (run_adopt) begin
      chan_next = frame_cur_chan;
    end else if (armed_switch) begin
      chan_next = armed_chan_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_q <= CHAN_1X400;
    end else if (srst) begin
      chan_q <= CHAN_1X400;
    end else if (frame_valid) begin
      chan_q <= chan_next;
    end
  end

  // Keep the history of this run of frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ann_valid_q <= 1'b0;
      last_ann_chan_q <= '0;
      last_ann_fc_q <= '0;
      last_cur_q <= '0;
      run_q <= '0;
    end else if (srst) begin
      last_ann_valid_q <= 1'b0;
      last_ann_chan_q <= '0;
      last_ann_fc_q <= '0;
      last_cur_q <= '0;
      run_q <= '0;
    end else if (frame_valid) begin
      last_ann_valid_q <= ann_usable;
      last_ann_chan_q <= frame_ann_chan;
      last_ann_fc_q <= frame_ann_fc;
      last_cur_q <= frame_cur_chan;
      run_q <= run;
    end
  end

  // Arm, and disarm at the switch or a restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      armed_chan_q <= '0;
      armed_fc_q <= '0;
    end else if (srst) begin
      armed_q <= 1'b0;
      armed_chan_q <= '0;
      armed_fc_q <= '0;
    end else if (frame_valid) begin
      if (!frame_first && pair_arms) begin
        armed_q <= 1'b1;
        armed_chan_q <= frame_ann_chan;
        armed_fc_q <= frame_ann_fc;
      end else if (frame_first || armed_switch) begin
        armed_q <= 1'b0;
      end
    end
  end

endmodule
