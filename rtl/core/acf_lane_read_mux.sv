// Lane read mux

module acf_lane_read_mux
  import acf_pkg::*;
  import acf_core_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              sched_core_flush_early,
    input  logic                              issue_valid,
    input  logic [ISSUE_IDX_W-1:0]            issue_index,
    input  logic [  SET_SEL_W-1:0]            issue_mem,
    input  syn_t [   SET_MEMS-1:0][LANES-1:0] mem_read_data,
    output logic                              lane_in_valid_q1,
    output logic [ISSUE_IDX_W-1:0]            lane_in_issue_q1,
    output syn_t [      LANES-1:0]            lane_in_syn_q1
);

  syn_t [LANES-1:0] selected;
  logic flush_q;

  // Register the core flush next to its loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sched_core_flush_early;
    end
  end

  // Select the decoded set
  always_comb begin
    selected = '0;
    for (int mem = 0; mem < SET_MEMS; mem++) begin
      if (issue_mem == SET_SEL_W'(mem)) selected = mem_read_data[mem];
    end
  end

  // Register the lane inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_in_valid_q1 <= 1'b0;
    end else begin
      lane_in_valid_q1 <= issue_valid & ~flush_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      lane_in_issue_q1 <= issue_index;
      lane_in_syn_q1   <= selected;
    end
  end

endmodule
