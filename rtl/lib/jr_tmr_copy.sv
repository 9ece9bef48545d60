// Triplicated register copy

(* keep_hierarchy = "yes", dont_touch = "true" *)
module jr_tmr_copy #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  logic [Width-1:0] data_i,
    input  logic [Width-1:0] other_a_i,
    input  logic [Width-1:0] other_b_i,
    output logic [Width-1:0] data_o
);

  (* keep = "true", dont_touch = "true" *)
  logic [Width-1:0] value_q;
  logic [Width-1:0] voted;
  logic [Width-1:0] next_value;

  // Vote with the other two copies. Each copy has a voter of its own, so a glitch in one voter
  // at a clock edge reaches one copy only and is outvoted in the next cycle.
  assign voted = (value_q & other_a_i) | (other_a_i & other_b_i) | (value_q & other_b_i);
  assign next_value = enable_i ? data_i : voted;

  // Reload every cycle, so an upset is corrected at the next edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= ResetValue;
    end else begin
      value_q <= next_value;
    end
  end

  assign data_o = value_q;

endmodule
