// Syndrome queue port selection

module acf_accept_syn_mux
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter int unsigned FLIPS = REQS
) (
    input  logic       [FLIPS-1:0]                      pick,
    input  logic       [FLIPS-1:0][SET_BANK_WORD_W-1:0] word,
    input  syn_t       [FLIPS-1:0]                      value,
    output syn_group_t                                  group,
    output syn_t                                        group_value
);

  // OR together the picked leaders, at most one is set
  always_comb begin
    group       = '0;
    group_value = '0;
    for (int index = 0; index < FLIPS; index++) begin
      group.valid = group.valid | pick[index];
      group.lead  = group.lead | ({FLIP_IDX_W{pick[index]}} & FLIP_IDX_W'(index));
      group.word  = group.word | ({SET_BANK_WORD_W{pick[index]}} & word[index]);
      group_value = group_value | ({$bits(syn_t) {pick[index]}} & value[index]);
    end
  end

endmodule
