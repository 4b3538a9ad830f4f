-f rtl/core/acf_dec_lane.f
dv/model/acf_model_pkg.sv
dv/tb/common/acf_unit_tb_pkg.sv
dv/tb/common/acf_unit_clock.sv
dv/checkers/acf_dec_lane_chk.sv
dv/tb/dec_lane/acf_dec_lane_bind.sv
dv/tb/dec_lane/tb_dec_lane.sv
