-f dv/tb/frame_aligner/files.f
dv/tb/frame_aligner_small/tb_frame_aligner_small.sv
