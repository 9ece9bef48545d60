// Status counter

module jr_cfg_counter #(
    parameter int unsigned Width = 16,
    parameter int unsigned StepWidth = 1,
    parameter bit Saturate = 1'b1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StepWidth-1:0] step_i,
    output logic [    Width-1:0] count_o
);

  localparam logic [Width:0] CountMax = {1'b0, {Width{1'b1}}};

  logic [  Width:0] sum;
  logic [Width-1:0] count_d;
  logic [Width-1:0] count_q;

  // Add the step and stop at the top when saturating
  assign sum = {1'b0, count_q} + (Width + 1)'(step_i);

  always_comb begin
    if (Saturate && (sum > CountMax)) begin
      count_d = '1;
    end else begin
      count_d = sum[Width-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (step_i != '0) begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

endmodule
