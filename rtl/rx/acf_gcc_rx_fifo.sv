// Receive GCC FIFO

module acf_gcc_rx_fifo
  import acf_overhead_pkg::*;
#(
    parameter int unsigned DEPTH = GCC_RX_FIFO_DEPTH
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  srst,
    input  logic                  write_valid,
    input  logic [GCC_BYTE_W-1:0] write_data,
    output logic                  write_drop,
    output logic                  m_gcc_tvalid,
    output logic [GCC_BYTE_W-1:0] m_gcc_tdata,
    input  logic                  m_gcc_tready
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = ADDR_W + 1;

  // The pointers wrap at a power of two
  if (DEPTH < 2 || DEPTH != (1 << ADDR_W)) begin : g_depth_check
    $error("acf_gcc_rx_fifo expects a depth that is a power of two");
  end

  logic [  DEPTH-1:0][GCC_BYTE_W-1:0] storage_q;
  logic [ ADDR_W-1:0]                 write_pointer_q;
  logic [ ADDR_W-1:0]                 read_pointer_q;
  logic [LEVEL_W-1:0]                 stored_q;
  logic [LEVEL_W-1:0]                 level;
  logic                               full;
  logic                               push;
  logic                               take;
  logic                               load;

  // Count the byte on m_gcc as part of the level
  assign level = stored_q + LEVEL_W'(m_gcc_tvalid);
  assign full = level == LEVEL_W'(DEPTH);

  // A read in the same cycle does not make room for the write
  assign push = write_valid & ~full & ~srst;
  assign write_drop = write_valid & full & ~srst;

  assign take = m_gcc_tvalid & m_gcc_tready;
  assign load = (stored_q != '0) & (~m_gcc_tvalid | take) & ~srst;

  // Store bytes
  always_ff @(posedge clk) begin
    for (int n = 0; n < DEPTH; n++) begin
      if (push && write_pointer_q == ADDR_W'(n)) begin
        storage_q[n] <= write_data;
      end
    end
  end

  // Track pointers and fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      stored_q <= '0;
    end else if (srst) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      stored_q <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (load) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      stored_q <= stored_q + LEVEL_W'(push) - LEVEL_W'(load);
    end
  end

  // Hold an offered byte through a soft reset until it is taken
  logic offered_q;
  logic fresh_q;
  logic withdraw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= load;
    end
  end

  // Drop a byte loaded at the edge on which the soft reset starts. It would
  // first show in a reset cycle, and no byte may be offered new in reset.
  assign withdraw = srst & fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else if (load) begin
      offered_q <= 1'b1;
    end else if (take || withdraw) begin
      offered_q <= 1'b0;
    end
  end

  assign m_gcc_tvalid = offered_q & ~withdraw;

  always_ff @(posedge clk) begin
    if (load) begin
      m_gcc_tdata <= storage_q[read_pointer_q];
    end
  end

endmodule
