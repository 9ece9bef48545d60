// Triplicated register checker

module jr_tmr_reg_chk #(
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] copy_a,
    input logic [Width-1:0] copy_b,
    input logic [Width-1:0] copy_c
);

  logic copies_agree;

  assign copies_agree = (copy_a == copy_b) && (copy_b == copy_c);

  // A copy that disagrees is corrected at the next edge
  upset_corrected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !copies_agree |=> copies_agree);

  // Two copies never disagree with the third at once
  single_upset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (copy_a == copy_b) || (copy_b == copy_c) || (copy_a == copy_c));

endmodule

bind jr_tmr_reg jr_tmr_reg_chk #(
    .Width(Width)
) u_jr_tmr_reg_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .copy_a(copy_a),
    .copy_b(copy_b),
    .copy_c(copy_c)
);
