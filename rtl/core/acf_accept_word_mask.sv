// Forward word mask of one flip-map column

module acf_accept_word_mask
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
(
    input  logic [2*MAX_FLIPS-1:0]                   passed,
    input  logic [2*MAX_FLIPS-1:0][FM_SEG_BIT_W-1:0] bit_index,
    output logic                                     word_any,
    output logic [   FM_SEG_W-1:0]                   word_mask
);

  // Set the bit of every accepted flip of the lane pair
  always_comb begin
    word_any  = |passed;
    word_mask = '0;
    for (int slot = 0; slot < 2 * MAX_FLIPS; slot++) begin
      for (int position = 0; position < FM_SEG_W; position++) begin
        word_mask[position] = word_mask[position]
            | (passed[slot] && bit_index[slot] == FM_SEG_BIT_W'(position));
      end
    end
  end

endmodule
