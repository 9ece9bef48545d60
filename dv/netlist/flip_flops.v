// Flip-flop models for Verilator

// Replace the kit's table-based flip-flops in Verilator builds. Verilator
// evaluates those as blocking code in its active region, so a flip-flop can take
// the new output of another one at the same edge. These models update with
// nonblocking assignments, and keep the kit's ports and SETN over RESETN.

module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  reg value;

  always @(posedge CLK) value <= D;

  assign QN = ~value;
endmodule

module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output QN;
  input D, RESETN, SETN, CLK;
  reg value;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) value <= 1'b1;
    else if (!RESETN) value <= 1'b0;
    else value <= D;
  end

  assign QN = ~value;
endmodule
