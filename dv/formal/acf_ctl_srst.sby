# Unbounded proof by PDR that the registered RX_SRST of the next cycle equals
# the next value of CTRL.RX_SRST in every cycle, with an APB4 master and a
# reset that can fall and release in any cycle. The ports of acf_ctl that the
# property does not use are left open, so their warnings are turned off.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -Wno-unconnected-input-port -Wno-unconnected-output-port --top acf_ctl_srst_formal acf_pkg.sv acf_ctl_pkg.sv acf_reset_stage.sv acf_apb_regs.sv acf_shadow.sv acf_mode_seq.sv acf_counter.sv acf_counters.sv acf_pre_fec.sv acf_irq.sv acf_rx_mon.sv acf_bei_sum.sv acf_ctl.sv acf_ctl_srst_formal.sv
prep -top acf_ctl_srst_formal
async2sync

[files]
../../rtl/pkg/acf_pkg.sv
../../rtl/ctl/acf_ctl_pkg.sv
../../rtl/common/acf_reset_stage.sv
../../rtl/ctl/acf_apb_regs.sv
../../rtl/ctl/acf_shadow.sv
../../rtl/ctl/acf_mode_seq.sv
../../rtl/ctl/acf_counter.sv
../../rtl/ctl/acf_counters.sv
../../rtl/ctl/acf_pre_fec.sv
../../rtl/ctl/acf_irq.sv
../../rtl/ctl/acf_rx_mon.sv
../../rtl/ctl/acf_bei_sum.sv
../../rtl/ctl/acf_ctl.sv
acf_ctl_srst_formal.sv
