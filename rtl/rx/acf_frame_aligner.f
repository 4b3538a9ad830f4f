rtl/pkg/acf_pkg.sv
rtl/rx/acf_frame_aligner_pkg.sv
rtl/rx/acf_marker_search.sv
rtl/rx/acf_align_fsm.sv
rtl/rx/acf_frame_aligner.sv
