// Normalized cubic root table

module acf_cubic_root_rom
  import acf_gf_pkg::*;
(
    input  gf_t          rom_addr,
    output cubic_roots_t rom_data
);

  localparam cubic_table_t TABLE = cubic_table();

  assign rom_data = TABLE[rom_addr];

endmodule
