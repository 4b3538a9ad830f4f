-f rtl/rx/acf_syn_gen.f
dv/model/acf_model_pkg.sv
dv/tb/common/acf_unit_tb_pkg.sv
dv/tb/common/acf_unit_clock.sv
dv/checkers/acf_syn_gen_chk.sv
dv/tb/syn_gen/acf_syn_gen_bind.sv
dv/tb/syn_gen/tb_syn_gen.sv
