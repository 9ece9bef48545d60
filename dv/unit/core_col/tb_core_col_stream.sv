// Core column testbench, streaming cases

module tb_core_col_stream;

  tb_core_col #(
      .TRIGGERED_TESTS(1'b0),
      .STREAM_TESTS   (1'b1)
  ) u_tb ();

endmodule
