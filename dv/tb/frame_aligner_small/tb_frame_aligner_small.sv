// Frame aligner testbench at a reduced search

module tb_frame_aligner_small;

  // Search the offsets of the reduced layout
  tb_frame_aligner #(
      .OFFSETS(128)
  ) bench ();

endmodule
