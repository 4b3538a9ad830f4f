// Flip-map queue port selection

module acf_accept_fm_mux
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter int unsigned FLIPS = REQS
) (
    input  logic      [    FLIPS-1:0]                pick,
    input  logic      [    FLIPS-1:0]                leader,
    input  logic      [    FLIPS-1:0][FM_ADDR_W-1:0] addr,
    input  logic      [    FLIPS-1:0]                odd_row,
    input  logic                                     word_pick,
    input  logic      [FM_ADDR_W-1:0]                forward_addr,
    output fm_group_t                                group
);

  // Collect the lanes of the picked flips and the fields of their leader
  always_comb begin
    group = '0;
    for (int index = 0; index < FLIPS; index++) begin
      logic lead_pick;
      lead_pick = pick[index] && leader[index];
      group.lanes[flip_lane(index)] = group.lanes[flip_lane(index)] | pick[index];
      group.valid = group.valid | lead_pick;
      group.lead = group.lead | ({FLIP_IDX_W{lead_pick}} & FLIP_IDX_W'(index));
      group.addr = group.addr | ({FM_ADDR_W{lead_pick}} & addr[index]);
      group.odd_row = group.odd_row | (lead_pick & odd_row[index]);
    end

    // Let the forward word take the port
    if (word_pick) begin
      group.valid   = 1'b1;
      group.forward = 1'b1;
      group.addr    = forward_addr;
    end
  end

endmodule
