// One-port RAM wrapper

module acf_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ram_en,
    input  logic              ram_we,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata
);

  localparam int unsigned TILE_DEPTH = 256;
  localparam int unsigned TILE_WIDTH = 256;
  localparam int unsigned TILE_ADDR_W = 8;

  // Map larger arrays to the PDK macros in synthesis
`ifdef ACF_ASAP7_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
    localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned PAD_WIDTH = TILE_COLS * TILE_WIDTH;
    localparam int unsigned PAD_ADDR_W = ADDR_W + TILE_ADDR_W;

    logic [PAD_WIDTH-1:0] tile_wdata;
    logic [TILE_ROWS-1:0][PAD_WIDTH-1:0] tile_rdata;
    logic [ROW_SEL_W-1:0] row_sel;
    logic [ROW_SEL_W-1:0] row_sel_q1;
    logic [PAD_ADDR_W-1:0] pad_addr;
    logic [TILE_ADDR_W-1:0] tile_addr;

    // The tile word is the low address bits
    if (TILE_DEPTH != (1 << TILE_ADDR_W)) begin : g_tile_check
      $error("acf_ram_sp expects a tile depth of 2^TILE_ADDR_W words");
    end

    // Split the address into tile row and word
    always_comb begin
      tile_wdata = '0;
      tile_wdata[WIDTH-1:0] = ram_wdata;
      pad_addr = PAD_ADDR_W'(ram_addr);
      tile_addr = pad_addr[TILE_ADDR_W-1:0];
      row_sel = ROW_SEL_W'(pad_addr[PAD_ADDR_W-1:TILE_ADDR_W]);
    end

    // Remember which tile row answers the read
    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        row_sel_q1 <= row_sel;
      end
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(ram_en && (row_sel == ROW_SEL_W'(row))),
            .we_in(ram_we),
            .addr_in(tile_addr),
            .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign ram_rdata = tile_rdata[row_sel_q1][WIDTH-1:0];
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // Write or read one word
    always_ff @(posedge clk) begin
      if (ram_en) begin
        if (ram_we) begin
          mem[ram_addr] <= ram_wdata;
        end else begin
          ram_rdata <= mem[ram_addr];
        end
      end
    end
  end

endmodule
