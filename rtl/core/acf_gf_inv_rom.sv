// GF(2^11) inverse table

module acf_gf_inv_rom
  import acf_gf_pkg::*;
(
    input  gf_t rom_addr,
    output gf_t rom_data
);

  localparam inv_table_t TABLE = inv_table();

  assign rom_data = TABLE[rom_addr];

endmodule
