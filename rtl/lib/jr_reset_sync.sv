// Reset synchronizer

module jr_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] stage_q;

  // Check parameters
  if (Stages < 1) begin : g_stages_check
    $error("jr_reset_sync needs at least one stage");
  end

  // Assert at once, release after the last stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= 1'b1;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign rst_no = stage_q[Stages-1];

endmodule
