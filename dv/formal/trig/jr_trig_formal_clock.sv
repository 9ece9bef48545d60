// Reset and BC phase of the trigger proofs

module jr_trig_formal_clock
  import jr_pkg::*;
(
    input  logic                  clk_480_i,
    input  logic                  reset_i,
    output logic                  started_o,
    output logic                  rst_no,
    output logic [PhaseWidth-1:0] phase_o
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  logic                  started_q = 1'b0;
  logic [PhaseWidth-1:0] phase_q;

  // Hold reset for the first cycle, then take resets from the input
  always_ff @(posedge clk_480_i) begin
    started_q <= 1'b1;
  end

  assign rst_no = started_q && !reset_i;

  // Count phases from an arbitrary start; the BC timer keeps running through a reset
  always_ff @(posedge clk_480_i) begin
    phase_q <= (phase_q == LastPhase) ? '0 : phase_q + 1'b1;
  end

  phase_range_m :
  assume property (@(posedge clk_480_i) phase_q <= LastPhase);

  assign started_o = started_q;
  assign phase_o   = phase_q;

endmodule
