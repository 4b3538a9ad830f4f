// One-hot decode

module acf_onehot_decode #(
    parameter  int unsigned INDEX_W = 8,
    parameter  int unsigned WIDTH   = 1 << INDEX_W,
    localparam int unsigned LOW_W   = INDEX_W / 2,
    localparam int unsigned HIGH_W  = INDEX_W - LOW_W
) (
    input  logic [INDEX_W-1:0] index,
    output logic [  WIDTH-1:0] onehot
);

  logic [ (1<<LOW_W)-1:0] low;
  logic [(1<<HIGH_W)-1:0] high;

  // Decode each half of the index on its own, then AND one line of each
  always_comb begin
    for (int value = 0; value < (1 << LOW_W); value++) begin
      low[value] = index[LOW_W-1:0] == LOW_W'(value);
    end
    for (int value = 0; value < (1 << HIGH_W); value++) begin
      high[value] = index[INDEX_W-1:LOW_W] == HIGH_W'(value);
    end
    for (int position = 0; position < WIDTH; position++) begin
      logic [INDEX_W-1:0] bits;
      bits = INDEX_W'(position);
      onehot[position] = high[bits[INDEX_W-1:LOW_W]] && low[bits[LOW_W-1:0]];
    end
  end

endmodule
