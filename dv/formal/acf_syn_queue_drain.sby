# Unbounded proof by PDR that the queue is empty in phase 52 of every slot,
# with groups offered only in the acceptance cycles, phases 8 to 47
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top acf_syn_queue_drain_formal acf_pkg.sv acf_gf_pkg.sv acf_core_pkg.sv acf_upd_path_pkg.sv acf_syn_queue.sv acf_syn_queue_chk.sv acf_syn_queue_formal.sv acf_syn_queue_drain_formal.sv
prep -top acf_syn_queue_drain_formal
async2sync

[files]
../../rtl/pkg/acf_pkg.sv
../../rtl/core/acf_gf_pkg.sv
../../rtl/core/acf_core_pkg.sv
../../rtl/core/acf_upd_path_pkg.sv
../../rtl/core/acf_syn_queue.sv
../checkers/acf_syn_queue_chk.sv
acf_syn_queue_formal.sv
acf_syn_queue_drain_formal.sv
