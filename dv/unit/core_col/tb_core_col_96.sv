// Core column testbench, full column height

module tb_core_col_96;

  tb_core_col #(
      .NUM_REGION_ROWS(96),
      .CHAIN_TESTS    (1'b0),
      .STREAM_TESTS   (1'b1)
  ) u_tb ();

endmodule
