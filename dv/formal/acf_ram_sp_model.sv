// Narrow RAM model for proofs

module acf_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned LIVE_W = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ram_en,
    input  logic              ram_we,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata
);

  // Store the checked low bits and read any value above them. The bank's data
  // path works bit by bit, so a proof on the low bits covers every bit.
  logic [LIVE_W-1:0] mem[DEPTH];
  logic [LIVE_W-1:0] live_rdata;
  logic [WIDTH-LIVE_W-1:0] free_rdata;

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem[ram_addr] <= ram_wdata[LIVE_W-1:0];
      end else begin
        live_rdata <= mem[ram_addr];
      end
    end
  end

  assign ram_rdata = {free_rdata, live_rdata};

endmodule
