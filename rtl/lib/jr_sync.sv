// Flop synchronizer

module jr_sync #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Stages = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic [Stages-1:0][Width-1:0] stage_q;

  // Check parameters
  if (Stages < 1) begin : g_stages_check
    $error("jr_sync needs at least one stage");
  end

  // Shift chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= data_i;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign data_o = stage_q[Stages-1];

endmodule
