# Proof by k-induction of depth 2 for one watched word at any address, on
# mask bits 0 and 1 with the other bits of the RAM model read as zero
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top acf_fm_bank_formal acf_pkg.sv acf_core_pkg.sv acf_window_mem_pkg.sv acf_ram_sp_model.sv acf_fm_bank.sv acf_fm_bank_chk.sv acf_fm_bank_formal.sv
prep -top acf_fm_bank_formal
async2sync

[files]
../../rtl/pkg/acf_pkg.sv
../../rtl/core/acf_core_pkg.sv
../../rtl/core/acf_window_mem_pkg.sv
acf_ram_sp_model.sv
../../rtl/core/acf_fm_bank.sv
../checkers/acf_fm_bank_chk.sv
acf_fm_bank_formal.sv
