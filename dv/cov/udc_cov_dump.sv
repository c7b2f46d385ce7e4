// Writes the coverage counters of its model when the model is finalized.
module udc_cov_dump;

  import "DPI-C" context function void udc_cov_write();

  final udc_cov_write();

endmodule
