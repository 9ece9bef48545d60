// Calibration checker

module jr_cal_chk
  import jr_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [ PhaseWidth-1:0] bx_phase_i,
    input logic                   busy_i,
    input logic                   fire_i,
    input logic                   strobe_i,
    input logic [PhasesPerBc-1:0] samples_i
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  // One injection at a time
  fire_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i |-> !busy_i);

  // Strobe and samples only while an injection runs
  strobe_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |-> $past(busy_i));

  samples_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (samples_i != '0) |-> $past(busy_i));

  // The samples word changes only right after it is formed, a cycle before the broadcast
  samples_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      samples_i
  ) |-> bx_phase_i == LastPhase);

endmodule

bind jr_cal jr_cal_chk u_jr_cal_chk (
    .clk_i     (clk_480_i),
    .rst_ni    (rst_480_ni),
    .bx_phase_i(bx_phase_i),
    .busy_i    (busy),
    .fire_i    (fire),
    .strobe_i  (cal_strobe_o),
    .samples_i (cal_trig_inject_samples_o)
);
