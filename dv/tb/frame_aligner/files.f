-f rtl/rx/acf_frame_aligner.f
dv/tb/common/acf_unit_tb_pkg.sv
dv/checkers/acf_frame_aligner_chk.sv
dv/tb/frame_aligner/tb_frame_aligner.sv
