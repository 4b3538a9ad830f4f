# Proof by k-induction at 2 lanes that every accepted flip sets one mask bit
# of its flip-map queue and a deferred one none. The stage invariants proved
# by acf_accept_stage_one and acf_accept_stage_two are assumed, and the request
# stages are cut free under them.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D ACCEPT_MASKS --top acf_accept_formal acf_pkg.sv acf_core_pkg.sv acf_upd_path_pkg.sv acf_accept_word_mask.sv acf_accept_syn_mux.sv acf_accept_fm_mux.sv acf_accept_fm_port.sv acf_accept_group.sv acf_accept_rank.sv acf_accept.sv acf_accept_pipe.sv acf_accept_chk.sv acf_accept_formal.sv
prep -top acf_accept_formal
cutpoint w:u_accept_pipe.rank_accept_valid_q2 w:u_accept_pipe.rank_accept_flip_q2 w:u_accept_pipe.rank_accept_syn_q2 w:u_accept_pipe.rank_accept_value_q2 w:u_accept_pipe.rank_accept_fm_q2 w:u_accept_pipe.rank_accept_cs_q2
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
