// Coverage writer

module jr_coverage_writer;

  import "DPI-C" function void jr_coverage_write();

  // Write the counts from the model's final step. A C++ harness may build
  // several models in one run and never writes the counts itself, and they
  // are lost once a model is deleted.
  final begin
    jr_coverage_write();
  end

endmodule
