// Monitoring unit testbench, small array

module tb_jr_mon_small;

  // Nine columns leave one column in the second counter bank, eight bins fill one bank
  tb_jr_mon #(
      .NUM_CORE_COLS(9),
      .NUM_ENTRIES  (7)
  ) u_bench ();

endmodule
