-f rtl/ctl/acf_ctl.f
dv/tb/common/acf_unit_tb_pkg.sv
dv/checkers/acf_ctl_chk.sv
dv/tb/ctl/acf_regs_dpi.c
dv/tb/ctl/tb_ctl.sv
