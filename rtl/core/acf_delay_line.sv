// Row-pair delay line

module acf_delay_line
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            delay_flush_early,
    // The pointer counts row pairs itself, so the word index is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_word_t                      align_window_pair,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            align_window_primer,
    input  logic                            delay_read_early,
    input  logic       [DL_ENTRY_IDX_W-1:0] delay_read_entry_early,
    output logic       [    DL_ENTRY_W-1:0] delay_read_data,
    output logic       [      DL_BANKS-1:0] delay_buffer_valid,
    output logic       [      DL_BANKS-1:0] delay_buffer_load
);

  logic [DL_PTR_W-1:0] pointer_q;
  logic [DL_PTR_W-1:0] pointer;
  logic [LINE_W-1:0] even_pair_q;
  logic [DL_BANKS-1:0][DL_ADDR_W-1:0] buffer_addr_q;
  logic [DL_BANKS-1:0][DL_ENTRY_W-1:0] buffer_data_q;
  logic [DL_BANKS-1:0] bank_read;
  logic [DL_BANKS-1:0] bank_write;
  logic [DL_BANKS-1:0][DL_ENTRY_W-1:0] bank_rdata;
  logic read_bank_q1;
  logic flush_q;
  logic read_q;
  logic [DL_ENTRY_IDX_W-1:0] read_entry_q;

  // Register the flush and the read next to their loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q      <= 1'b0;
      read_q       <= 1'b0;
      read_entry_q <= '0;
    end else begin
      flush_q      <= delay_flush_early;
      read_q       <= delay_read_early;
      read_entry_q <= delay_read_entry_early;
    end
  end

  // Restart the pointer at row pair 0 of the primer
  assign pointer = (align_window_primer && align_window_pair.sof) ? '0 : pointer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (align_window_pair.valid) begin
      pointer_q <= pointer + 1'b1;
    end
  end

  // Keep the even row pair until its odd partner arrives
  always_ff @(posedge clk) begin
    if (align_window_pair.valid && !pointer[0]) begin
      even_pair_q <= align_window_pair.data;
    end
  end

  // Load the write buffer of the entry's bank
  for (genvar bank = 0; bank < DL_BANKS; bank++) begin : g_bank
    assign delay_buffer_load[bank] = align_window_pair.valid && pointer[0]
        && pointer[1] == 1'(bank);
    assign bank_read[bank] = read_q && read_entry_q[0] == 1'(bank);
    assign bank_write[bank] = delay_buffer_valid[bank] && !bank_read[bank];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        delay_buffer_valid[bank] <= 1'b0;
      end else if (flush_q) begin
        delay_buffer_valid[bank] <= 1'b0;
      end else if (delay_buffer_load[bank]) begin
        delay_buffer_valid[bank] <= 1'b1;
      end else if (bank_write[bank]) begin
        delay_buffer_valid[bank] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (delay_buffer_load[bank]) begin
        buffer_addr_q[bank] <= pointer[DL_PTR_W-1:2];
        buffer_data_q[bank] <= {align_window_pair.data, even_pair_q};
      end
    end

    acf_ram_sp #(
        .DEPTH(DL_BANK_DEPTH),
        .WIDTH(DL_ENTRY_W)
    ) u_ram (
        .clk      (clk),
        .ram_en   (bank_read[bank] || bank_write[bank]),
        .ram_we   (!bank_read[bank]),
        .ram_addr (bank_read[bank] ? read_entry_q[DL_ENTRY_IDX_W-1:1] : buffer_addr_q[bank]),
        .ram_wdata(buffer_data_q[bank]),
        .ram_rdata(bank_rdata[bank])
    );
  end

  // Return the entry of the bank that was read
  always_ff @(posedge clk) begin
    if (read_q) read_bank_q1 <= read_entry_q[0];
  end

  assign delay_read_data = bank_rdata[read_bank_q1];

endmodule
