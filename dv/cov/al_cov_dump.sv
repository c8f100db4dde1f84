// Coverage file writer, bound into the top module of every coverage build
module al_cov_dump;

  import "DPI-C" context function void al_cov_write();

  // The counters live inside the model, so we write them from the final
  // block, which runs before the testbench deletes the model.
  final al_cov_write();

endmodule
