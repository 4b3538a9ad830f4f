rtl/pkg/acf_pkg.sv
rtl/ctl/acf_ctl_pkg.sv
rtl/common/acf_reset_stage.sv
rtl/ctl/acf_apb_regs.sv
rtl/ctl/acf_shadow.sv
rtl/ctl/acf_mode_seq.sv
rtl/ctl/acf_counter.sv
rtl/ctl/acf_counters.sv
rtl/ctl/acf_pre_fec.sv
rtl/ctl/acf_irq.sv
rtl/ctl/acf_rx_mon.sv
rtl/ctl/acf_bei_sum.sv
rtl/ctl/acf_ctl.sv
