rtl/pkg/acf_pkg.sv
rtl/ctl/acf_ctl_pkg.sv
rtl/line/acf_line_stage.sv
