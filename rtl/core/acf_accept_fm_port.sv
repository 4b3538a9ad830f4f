// Flip-map queue port of the acceptance cycle

module acf_accept_fm_port
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter  int unsigned LANE_COUNT = LANES,
    localparam int unsigned CHUNK_W    = $clog2(FM_SEG_W / LANE_COUNT)
) (
    input  logic                                  valid,
    input  logic                                  merge,
    // The lead flip is looked up by the acceptance cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  fm_group_t                             group,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  lead_accepted,
    input  logic                                  word_any,
    input  logic      [FM_SEG_W-1:0]              word_mask,
    input  logic      [         1:0][CHUNK_W-1:0] chunk,
    output fm_port_t                              port
);

  // Take the forward word whole, or place the backward lanes at this cycle's columns
  always_comb begin
    port.merge = merge;
    port.addr  = group.addr;
    if (group.forward) begin
      port.valid = valid && group.valid && word_any;
      port.mask  = word_mask;
    end else begin
      port.valid = valid && group.valid && lead_accepted;
      for (int position = 0; position < FM_SEG_W; position++) begin
        port.mask[position] = group.lanes[position%LANE_COUNT]
            && chunk[group.odd_row] == CHUNK_W'(position / LANE_COUNT);
      end
    end
  end

endmodule
