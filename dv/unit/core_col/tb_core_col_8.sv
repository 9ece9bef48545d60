// Core column testbench, half segment

module tb_core_col_8;

  tb_core_col #(
      .NUM_REGION_ROWS(8),
      .STREAM_TESTS   (1'b1)
  ) u_tb ();

endmodule
