# Final timing of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_1_fill.odb 6_1_fill.sdc

# Read the constraints again, so that a raised port budget applies
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

source $::env(POST_FINAL_REPORT_TCL)
