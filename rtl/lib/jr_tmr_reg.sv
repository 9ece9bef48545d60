// Triplicated register with voting

module jr_tmr_reg #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic [Width-1:0] copy_a;
  logic [Width-1:0] copy_b;
  logic [Width-1:0] copy_c;
  logic [Width-1:0] voted;

  // Keep three copies apart
  (* keep = "true", dont_touch = "true" *)
  jr_tmr_copy #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_copy_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (enable_i),
      .data_i   (data_i),
      .other_a_i(copy_b),
      .other_b_i(copy_c),
      .data_o   (copy_a)
  );

  (* keep = "true", dont_touch = "true" *)
  jr_tmr_copy #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_copy_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (enable_i),
      .data_i   (data_i),
      .other_a_i(copy_a),
      .other_b_i(copy_c),
      .data_o   (copy_b)
  );

  (* keep = "true", dont_touch = "true" *)
  jr_tmr_copy #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_copy_c (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (enable_i),
      .data_i   (data_i),
      .other_a_i(copy_a),
      .other_b_i(copy_b),
      .data_o   (copy_c)
  );

  // Vote bit by bit for the outputs
  assign voted  = (copy_a & copy_b) | (copy_b & copy_c) | (copy_a & copy_c);


  assign data_o = voted;

endmodule
