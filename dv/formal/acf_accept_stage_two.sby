# Proof by k-induction at 2 lanes that the registers of the second request
# stage agree with the ranks of the checker's placement. The first stage is cut
# free under the invariant that acf_accept_stage_one proves.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D ACCEPT_STAGE_TWO --top acf_accept_formal acf_pkg.sv acf_core_pkg.sv acf_upd_path_pkg.sv acf_accept_word_mask.sv acf_accept_syn_mux.sv acf_accept_fm_mux.sv acf_accept_fm_port.sv acf_accept_group.sv acf_accept_rank.sv acf_accept.sv acf_accept_pipe.sv acf_accept_chk.sv acf_accept_formal.sv
prep -top acf_accept_formal
cutpoint w:u_accept_pipe.group_rank_valid_q1 w:u_accept_pipe.group_rank_parity_q1 w:u_accept_pipe.group_rank_closing_q1 w:u_accept_pipe.group_rank_forward_addr_q1 w:u_accept_pipe.group_rank_order_q1 w:u_accept_pipe.group_rank_flip_q1
async2sync

[files]
${ACF_SMALL_PKG}/acf_pkg.sv
${ACF_SMALL_PKG}/acf_core_pkg.sv
${ACF_SMALL_PKG}/acf_upd_path_pkg.sv
../../rtl/core/acf_accept_word_mask.sv
../../rtl/core/acf_accept_syn_mux.sv
../../rtl/core/acf_accept_fm_mux.sv
../../rtl/core/acf_accept_fm_port.sv
../../rtl/core/acf_accept_group.sv
../../rtl/core/acf_accept_rank.sv
../../rtl/core/acf_accept.sv
../../rtl/core/acf_accept_pipe.sv
../checkers/acf_accept_chk.sv
acf_accept_formal.sv
