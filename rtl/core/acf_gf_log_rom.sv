// Locator to codeword position table

module acf_gf_log_rom
  import acf_gf_pkg::*;
(
    input  gf_t          rom_addr,
    output locator_pos_t rom_data
);

  localparam pos_table_t TABLE = pos_table();

  assign rom_data = TABLE[rom_addr];

endmodule
