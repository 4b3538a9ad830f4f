# Proof by k-induction of depth 1 that the original line stage and mutant M26
# drive the same outputs in every cycle after reset, for every ERR_GAP of at
# least 100 and a transmit stream that starts at word 0 or in TX_SRST
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top acf_line_stage_miter acf_pkg.sv acf_ctl_pkg.sv acf_line_stage.sv acf_line_stage_mutant.sv acf_line_stage_miter.sv
prep -top acf_line_stage_miter
flatten
memory_map
# Merge the logic that the copies share, which also gives their flops without
# a reset the same initial value, as in a test run with one seed
opt_merge
opt_expr
opt_merge
opt_clean
async2sync

[files]
../../../rtl/pkg/acf_pkg.sv
../../../rtl/ctl/acf_ctl_pkg.sv
../../../rtl/line/acf_line_stage.sv
../../../mutant/acf_line_stage_mutant.sv
acf_line_stage_miter.sv
