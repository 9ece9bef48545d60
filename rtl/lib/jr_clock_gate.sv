// Clock gate model

`ifndef JR_SYNTH_ASAP7
module jr_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  logic enable_latch;

  // Hold the enable while the clock is high, so the gated clock cannot glitch
  always_latch begin
    if (!clk_i) begin
      enable_latch = enable_i | test_enable_i;
    end
  end

  assign clk_o = clk_i & enable_latch;

endmodule
`endif
