rtl/pkg/acf_pkg.sv
dv/model/acf_model_pkg.sv
dv/tb/model/tb_model.sv
