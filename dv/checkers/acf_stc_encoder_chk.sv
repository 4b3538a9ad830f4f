// Staircase encoder checker

module acf_stc_encoder_chk
  import acf_pkg::*;
  import acf_stc_encoder_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       tx_srst,
    input tx_info_t   framer_encoder_info,
    input line_word_t encoder_line_word
);

  logic [ROW_PAR_W-1:0] parity_even;
  logic [ROW_PAR_W-1:0] parity_odd;
  logic [INFO_W-1:0]    sent_info;

  assign parity_even = encoder_line_word.data[ROW_INFO_W+:ROW_PAR_W];
  assign parity_odd = encoder_line_word.data[ROW_W+ROW_INFO_W+:ROW_PAR_W];
  assign sent_info = {
    encoder_line_word.data[ROW_W+:ROW_INFO_W], encoder_line_word.data[0+:ROW_INFO_W]
  };

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) encoder_line_word.valid |-> $past(
      framer_encoder_info.valid, ENC_LAT
  ) && encoder_line_word.word == $past(
      framer_encoder_info.word, ENC_LAT
  ) && encoder_line_word.sof == $past(
      framer_encoder_info.sof, ENC_LAT
  ))
  else $error("line word does not follow its information word by %0d cycles", ENC_LAT);

  a_info_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      encoder_line_word.valid |-> sent_info == $past(
      framer_encoder_info.info, ENC_LAT
  ))
  else $error("information bits changed by the encoder");

  a_bypass_zero_parity :
  assert property (@(posedge clk) disable iff (!rst_n) encoder_line_word.valid && $past(
      framer_encoder_info.mode.fec_bypass, ENC_LAT
  ) |-> parity_even == '0 && parity_odd == '0)
  else $error("parity sent in FEC bypass");

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) tx_srst |=> !encoder_line_word.valid)
  else $error("line word while the transmit path is in reset");

endmodule
