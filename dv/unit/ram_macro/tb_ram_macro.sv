// RAM wrapper test with the SRAM macro models in place of the flop arrays.
module tb_ram_macro #(
    parameter int NUM_CHAINS   = 4,
    parameter int FFT_LOG2_MAX = 9
);

  // The flop test runs unchanged; files.f defines FGR_SRAM_MACROS for the wrappers.
  tb_ram #(
      .NUM_CHAINS  (NUM_CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_ram ();

endmodule
