// Monitor and control checker

module acf_ctl_chk
  import acf_pkg::*;
  import acf_ctl_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic         [    APB_ADDR_W-1:0] paddr,
    input logic                              psel,
    input logic                              penable,
    input logic                              pwrite,
    input logic         [    APB_DATA_W-1:0] prdata,
    input logic                              pready,
    input logic                              pslverr,
    input logic                              irq,
    input logic         [         IRQ_W-1:0] irq_status,
    input logic         [         IRQ_W-1:0] irq_mask,
    input logic                              ctl_tx_srst,
    input logic                              ctl_rx_srst,
    input logic                              ctl_rx_srst_next,
    input logic                              ctrl_next_rx_srst,
    input logic                              client_ctl_frame_end,
    input tx_mode_t                          ctl_client_mode,
    input logic                              ctl_line_prbs_gen_en,
    input logic                              ctl_line_err_ratio_en,
    input logic         [     ERR_GAP_W-1:0] ctl_line_err_gap,
    input logic                              ctl_line_err_burst_en,
    input logic         [   BURST_POS_W-1:0] ctl_line_burst_pos,
    input logic         [   BURST_POS_W-1:0] ctl_line_burst_len,
    input logic         [    WORD_IDX_W-1:0] ctl_line_burst_word,
    input logic                              ctl_line_loopback,
    input align_state_e                      align_ctl_state,
    input logic                              align_ctl_in_frame,
    input logic                              deframer_ctl_frame_start,
    input logic                              deframer_ctl_lomf,
    input logic         [ ALIGN_FIELD_W-1:0] ctl_align_limit,
    input logic         [ ALIGN_FIELD_W-1:0] ctl_align_n_lock,
    input logic         [ ALIGN_FIELD_W-1:0] ctl_align_n_loss,
    input logic         [           W_W-1:0] ctl_core_w,
    input logic         [           W_W-1:0] ctl_core_w_loaded,
    input logic         [           W_W-1:0] shadow_w_loaded,
    input logic                              ctl_window_fec_bypass,
    input logic                              ctl_deframer_fec_bypass,
    input logic                              ctl_line_prbs_chk_en,
    input logic                              ctl_client_loopback,
    input logic                              core_ctl_uncorr_valid,
    input logic         [UNCORR_COUNT_W-1:0] core_ctl_uncorr_count,
    input logic                              framer_ctl_bei_take,
    input logic                              ctl_framer_bdi,
    input logic         [      OH_BEI_W-1:0] ctl_framer_bei
);

  // The take marker follows the take in T(f) - 7, so word 0 of the frame is on
  // the line six cycles after it, and the line stage takes the settings for
  // the frame four cycles after it
  localparam int BEI_LAST_AGE = 6;
  localparam int BEI_SETTINGS_AGE = 4;
  localparam longint BEI_MAX = 65535;

  logic                          access;
  logic                          tx_boundary;
  logic                          rx_boundary;
  logic                          rx_out_of_frame;
  logic                          bdi_cause;
  logic                          seq_step;
  logic                          ann_counting;
  logic                          ann_ending;
  logic [            CHAN_W-1:0] cur_chan;
  logic                          ann_valid;
  logic [            CHAN_W-1:0] ann_chan;
  logic [        ANN_LEFT_W-1:0] ann_left;
  logic [$bits(tx_shadow_t)-1:0] tx_outputs;
  logic [$bits(rx_shadow_t)-1:0] rx_outputs;

  // Keep the mapped words apart from the package decode, so that a fault in it is caught
  function automatic logic mapped(input logic [APB_ADDR_W-1:0] addr);
    return addr[1:0] == 2'b00 && addr < APB_ADDR_W'('h080)
        && addr != APB_ADDR_W'('h02C) && addr != APB_ADDR_W'('h058) && addr != APB_ADDR_W'('h05C);
  endfunction

  assign access = psel & penable & pready;
  assign tx_boundary = client_ctl_frame_end | ctl_tx_srst;
  assign rx_boundary = deframer_ctl_frame_start | ~align_ctl_in_frame | ctl_rx_srst;
  assign rx_out_of_frame = (align_ctl_state == ALIGN_HUNT) | (align_ctl_state == ALIGN_PRESYNC);
  assign bdi_cause = rx_out_of_frame | deframer_ctl_lomf | ctl_rx_srst;
  assign cur_chan = ctl_client_mode.cur_chan;
  assign ann_valid = ctl_client_mode.ann_valid;
  assign ann_chan = ctl_client_mode.ann_chan;
  assign ann_left = ctl_client_mode.ann_left;

  assign seq_step = client_ctl_frame_end & ~ctl_tx_srst;
  assign ann_counting = seq_step & ann_valid & (ann_left > ANN_LEFT_W'(1));
  assign ann_ending = seq_step & ann_valid & (ann_left == ANN_LEFT_W'(1));

  assign tx_outputs = {
    ctl_client_mode.fec_bypass,
    ctl_line_prbs_gen_en,
    ctl_line_loopback,
    ctl_line_err_ratio_en,
    ctl_line_err_burst_en,
    ctl_line_err_gap,
    ctl_line_burst_pos,
    ctl_line_burst_len,
    ctl_line_burst_word
  };

  assign rx_outputs = {
    ctl_align_limit,
    ctl_align_n_lock,
    ctl_align_n_loss,
    ctl_core_w,
    ctl_window_fec_bypass,
    ctl_line_prbs_chk_en,
    ctl_client_loopback
  };

  // Model of the BEI sum, kept as plain counts and saturated only when compared
  longint                bei_count;
  longint                bei_unsent_q;
  longint                bei_added_q;
  longint                bei_taken;
  longint                bei_taken_q;
  longint                bei_returned;
  int                    bei_age;
  int                    bei_age_q;
  logic                  bei_flying;
  logic                  bei_flying_q;
  logic                  bei_blocked;
  logic                  bei_blocked_q;
  logic                  bei_frame_end;
  logic   [OH_BEI_W-1:0] bei_model;
  logic   [OH_BEI_W-1:0] bei_taken_sum;
  logic                  bei_reset_seen;
  logic                  bei_reset_seen_q;

  function automatic logic [OH_BEI_W-1:0] bei_saturate(input longint value);
    return value > BEI_MAX ? OH_BEI_W'(BEI_MAX) : OH_BEI_W'(value);
  endfunction

  // Follow each taken frame to its word 0 and decide whether it is sent
  always_comb begin
    bei_count = core_ctl_uncorr_valid ? longint'(core_ctl_uncorr_count) : 0;
    bei_flying = framer_ctl_bei_take || bei_flying_q;
    bei_age = framer_ctl_bei_take ? 0 : bei_age_q;
    bei_taken = framer_ctl_bei_take ? bei_unsent_q - bei_added_q : bei_taken_q;
    bei_blocked = bei_flying && ((bei_blocked_q && !framer_ctl_bei_take) || ctl_tx_srst ||
        (bei_age == BEI_SETTINGS_AGE && (ctl_line_prbs_gen_en || ctl_line_loopback)));
    bei_reset_seen = bei_flying && ((bei_reset_seen_q && !framer_ctl_bei_take) || ctl_tx_srst);
    bei_frame_end = bei_flying && bei_age == BEI_LAST_AGE;
    bei_returned = (bei_frame_end && bei_blocked) ? bei_taken : 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bei_unsent_q     <= 0;
      bei_added_q      <= 0;
      bei_taken_q      <= 0;
      bei_age_q        <= 0;
      bei_flying_q     <= 1'b0;
      bei_blocked_q    <= 1'b0;
      bei_reset_seen_q <= 1'b0;
    end else begin
      bei_unsent_q <= (framer_ctl_bei_take ? bei_added_q : bei_unsent_q) + bei_count + bei_returned;
      bei_added_q <= bei_count + bei_returned;
      bei_taken_q <= bei_taken;
      bei_age_q <= bei_flying ? bei_age + 1 : 0;
      bei_flying_q <= bei_flying && !bei_frame_end;
      bei_blocked_q <= bei_blocked;
      bei_reset_seen_q <= bei_reset_seen;
    end
  end

  assign bei_model = bei_saturate(bei_unsent_q);
  assign bei_taken_sum = bei_saturate(bei_taken);

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  // The checker samples the asynchronous reset to disable its properties.
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Master side of APB4, relied on by the address decode in the access phase
  a_apb_enable_after_setup :
  assert property (psel && penable && !$past(psel && penable) |-> $past(psel && !penable));

  a_apb_request_stable :
  assert property (access |-> $stable(paddr) && $stable(pwrite));

  // RX_SRST shown a cycle ahead to the decoding core
  a_rx_srst_next :
  assert property (ctl_rx_srst == $past(ctl_rx_srst_next));

  // RX_SRST predicted from the APB setup phase, which needs a legal APB4 master
  a_rx_srst_next_predicted :
  assert property (ctl_rx_srst_next == ctrl_next_rx_srst);

  // W that the shadow loads, from which the decoding core forms the W of the next cycle
  a_core_w_loaded :
  assert property (ctl_core_w_loaded == shadow_w_loaded);

  a_core_w_next :
  assert property (ctl_core_w == $past(rx_boundary ? ctl_core_w_loaded : ctl_core_w));

  // Slave side of APB4
  a_apb_ready :
  assert property (pready);

  a_apb_error_in_access :
  assert property (pslverr |-> access);

  a_apb_error_unmapped :
  assert property (access |-> pslverr == !mapped(paddr));

  a_apb_read_data_idle :
  assert property (!(access && !pwrite && !pslverr) |-> prdata == '0);

  // Interrupt request
  a_irq_level :
  assert property (irq == ((irq_status & irq_mask) != '0));

  // Announcement sequence
  a_ann_start :
  assert property ($rose(ann_valid) |-> $past(seq_step) && ann_left == ANN_LEFT_W'(ANN_FRAMES));

  a_ann_count :
  assert property (ann_counting |=> ann_left == $past(ann_left) - ANN_LEFT_W'(1));

  a_ann_hold :
  assert property (ann_counting |=> ann_valid && $stable(ann_chan) && $stable(cur_chan));

  a_ann_switch :
  assert property (ann_ending |=> !ann_valid && cur_chan == $past(ann_chan));

  a_ann_fields :
  assert property (ann_valid |-> ann_left != '0 && ann_chan != CHAN_RSVD && ann_chan != cur_chan);

  a_ann_idle :
  assert property (!ann_valid |-> ann_left == '0);

  a_cur_chan_legal :
  assert property (cur_chan != CHAN_RSVD);

  a_cur_chan_at_boundary :
  assert property (!$stable(cur_chan) |-> $past(tx_boundary));

  a_mode_at_boundary :
  assert property (!$stable(ctl_client_mode) |-> $past(tx_boundary));

  // Shadow timing and limits
  a_tx_shadow_at_boundary :
  assert property (!$stable(tx_outputs) |-> $past(tx_boundary));

  a_rx_shadow_at_boundary :
  assert property (!$stable(rx_outputs) |-> $past(rx_boundary));

  a_rx_w_range :
  assert property (ctl_core_w >= W_W'(W_MIN) && ctl_core_w <= W_W'(W_MAX));

  a_rx_limit_range :
  assert property (ctl_align_limit <= ALIGN_FIELD_W'(ALIGN_LIMIT_MAX));

  a_rx_counts_nonzero :
  assert property (ctl_align_n_lock != '0 && ctl_align_n_loss != '0);

  a_tx_gap_range :
  assert property (ctl_line_err_gap >= ERR_GAP_W'(ERR_GAP_MIN));

  a_rx_bypass_pair :
  assert property (ctl_window_fec_bypass == ctl_deframer_fec_bypass);

  // Backward indications
  a_framer_bdi :
  assert property (##1 ctl_framer_bdi == $past(bdi_cause));

  // BEI sum and its take
  a_bei_take_outside_reset :
  assert property (framer_ctl_bei_take |-> !$past(ctl_tx_srst) && !$past(ctl_tx_srst, 2));

  a_bei_take_one_in_flight :
  assert property (framer_ctl_bei_take |-> !bei_flying_q);

  a_bei_sum_drops_at_take :
  assert property (ctl_framer_bei < $past(ctl_framer_bei) |-> $past(framer_ctl_bei_take));

  a_bei_sum_saturates :
  assert property (!framer_ctl_bei_take && (longint'(ctl_framer_bei) + bei_count > BEI_MAX)
                   |=> ctl_framer_bei == '1);

  a_bei_sum_model :
  assert property (!bei_flying_q |-> ctl_framer_bei == bei_model);

  a_bei_return :
  assert property (bei_frame_end && bei_blocked && !framer_ctl_bei_take |=> ctl_framer_bei >= $past(
      bei_taken_sum
  ));

  // Frames not sent, counts in the take cycle and saturated takes
  c_bei_return_reset :
  cover property (bei_frame_end && bei_reset_seen && bei_taken != 0);

  c_bei_return_settings :
  cover property (bei_frame_end && bei_blocked && !bei_reset_seen && bei_taken != 0);

  c_bei_count_at_take :
  cover property (framer_ctl_bei_take && $past(
      core_ctl_uncorr_valid
  ) && $past(
      core_ctl_uncorr_count
  ) != '0);

  c_bei_saturated_take :
  cover property (framer_ctl_bei_take && $past(ctl_framer_bei) == '1);

  // Receive limits loaded while the receiver hunts
  c_limit_load_out_of_frame :
  cover property ($changed(ctl_align_limit) && !$past(align_ctl_in_frame));

endmodule

bind acf_ctl acf_ctl_chk u_acf_ctl_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .irq_status(u_irq.irq_status),
    .irq_mask(u_irq.irq_mask),
    .ctl_tx_srst(ctl_tx_srst),
    .ctl_rx_srst(ctl_rx_srst),
    .ctl_rx_srst_next(ctl_rx_srst_next),
    .ctrl_next_rx_srst(u_regs.ctrl_next.rx_srst),
    .client_ctl_frame_end(client_ctl_frame_end),
    .ctl_client_mode(ctl_client_mode),
    .ctl_line_prbs_gen_en(ctl_line_prbs_gen_en),
    .ctl_line_err_ratio_en(ctl_line_err_ratio_en),
    .ctl_line_err_gap(ctl_line_err_gap),
    .ctl_line_err_burst_en(ctl_line_err_burst_en),
    .ctl_line_burst_pos(ctl_line_burst_pos),
    .ctl_line_burst_len(ctl_line_burst_len),
    .ctl_line_burst_word(ctl_line_burst_word),
    .ctl_line_loopback(ctl_line_loopback),
    .align_ctl_state(align_ctl_state),
    .align_ctl_in_frame(align_ctl_in_frame),
    .deframer_ctl_frame_start(deframer_ctl_frame_start),
    .deframer_ctl_lomf(deframer_ctl_lomf),
    .ctl_align_limit(ctl_align_limit),
    .ctl_align_n_lock(ctl_align_n_lock),
    .ctl_align_n_loss(ctl_align_n_loss),
    .ctl_core_w(ctl_core_w),
    .ctl_core_w_loaded(ctl_core_w_loaded),
    .shadow_w_loaded(u_shadow.rx_shadow_loaded.w),
    .ctl_window_fec_bypass(ctl_window_fec_bypass),
    .ctl_deframer_fec_bypass(ctl_deframer_fec_bypass),
    .ctl_line_prbs_chk_en(ctl_line_prbs_chk_en),
    .ctl_client_loopback(ctl_client_loopback),
    .core_ctl_uncorr_valid(core_ctl_uncorr_valid),
    .core_ctl_uncorr_count(core_ctl_uncorr_count),
    .framer_ctl_bei_take(framer_ctl_bei_take),
    .ctl_framer_bdi(ctl_framer_bdi),
    .ctl_framer_bei(ctl_framer_bei)
);
