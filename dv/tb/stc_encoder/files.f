-f rtl/tx/acf_stc_encoder.f
dv/model/acf_model_pkg.sv
dv/tb/common/acf_unit_tb_pkg.sv
dv/tb/common/acf_unit_clock.sv
dv/checkers/acf_stc_encoder_chk.sv
dv/tb/stc_encoder/acf_stc_encoder_bind.sv
dv/tb/stc_encoder/tb_stc_encoder.sv
