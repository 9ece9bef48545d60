// Triplicated register copy

(* keep_hierarchy = "yes", dont_touch = "true" *)
module jr_tmr_copy #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  (* keep = "true", dont_touch = "true" *)
  logic [Width-1:0] value_q;

  // Reload every cycle, so the voter corrects an upset at the next edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= ResetValue;
    end else begin
      value_q <= data_i;
    end
  end

  assign data_o = value_q;

endmodule
