// ASAP7 RAM macro for gate-level simulation

module fakeram7_256x256 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);
  output reg [255:0] rd_out;
  input [7:0] addr_in;
  input we_in;
  input [255:0] wd_in;
  input clk;
  input ce_in;

  reg [255:0] mem[0:255];
  integer word;

  // Replace the word on a write and hold rd_out while ce_in is low. The PDK's
  // own model ORs the write data into the old word and drives rd_out to X
  // when not enabled, which would fail every read that acf_ram_sp holds.
  // A write still returns the old word, as in the PDK's model.
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end

    // Corrupt the array and the read on an unknown enable, write or address
    if (ce_in !== 1'b0 && ce_in !== 1'b1) begin
      rd_out <= {256{1'bx}};
    end
    if (ce_in !== 1'b0 && (^{we_in, addr_in} === 1'bx)) begin
      for (word = 0; word < 256; word = word + 1) mem[word] <= {256{1'bx}};
      rd_out <= {256{1'bx}};
    end
  end

endmodule
