// Bunch-crossing timer

module jr_bx_timer
  import jr_pkg::*;
(
    input  logic                  clk_bx_i,
    input  logic                  clk_480_i,
    input  logic                  rst_480_ni,
    output logic                  bx_valid_o,
    output logic [PhaseWidth-1:0] bx_phase_o,
    output logic                  bx_start_o,
    output logic [   TsWidth-1:0] bx_ts_o
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  // The toggle changes at clk_bx edge n and is first seen by clk_480 edge 12 n + 1, so the cycle
  // in which the two samples differ is phase 1.
  localparam logic [PhaseWidth-1:0] PhaseAfterDetect = PhaseWidth'(2);

  typedef struct packed {
    logic                  valid;
    logic [PhaseWidth-1:0] phase;
  } phase_state_t;

  localparam int unsigned PhaseStateWidth = $bits(phase_state_t);

  logic                       bx_rst_n;
  logic                       fast_rst_n;
  logic                       bx_toggle_q;
  logic                       toggle_sample_q;
  logic                       toggle_last_q;
  logic                       toggle_edge;
  phase_state_t               phase_state;
  phase_state_t               phase_state_d;
  logic                       start_q;
  logic                       ts_enable;
  logic         [TsWidth-1:0] ts;

  // Reset the toggle from the periphery reset, so phase search ignores the matrix reset
  jr_reset_sync u_bx_reset_sync (
      .clk_i (clk_bx_i),
      .rst_ni(rst_480_ni),
      .rst_no(bx_rst_n)
  );

  // Release the fast-clock flops one cycle after the toggle's synchronizer. The top level
  // releases rst_480_ni one cycle ahead of the periphery, so these flops leave reset with it.
  jr_reset_sync #(
      .Stages(1)
  ) u_fast_reset_sync (
      .clk_i (clk_480_i),
      .rst_ni(rst_480_ni),
      .rst_no(fast_rst_n)
  );

  // Toggle once per BC
  always_ff @(posedge clk_bx_i or negedge bx_rst_n) begin
    if (!bx_rst_n) begin
      bx_toggle_q <= 1'b0;
    end else begin
      bx_toggle_q <= ~bx_toggle_q;
    end
  end

  // Sample the toggle on the fast clock, a timed single-cycle crossing
  always_ff @(posedge clk_480_i or negedge fast_rst_n) begin
    if (!fast_rst_n) begin
      toggle_sample_q <= 1'b0;
      toggle_last_q   <= 1'b0;
    end else begin
      toggle_sample_q <= bx_toggle_q;
      toggle_last_q   <= toggle_sample_q;
    end
  end

  assign toggle_edge = toggle_sample_q ^ toggle_last_q;

  // Count phases from the first toggle edge after reset. The phase then runs free, because the
  // two clocks stay aligned, so an upset in the single toggle path cannot move it.
  always_comb begin
    phase_state_d.valid = phase_state.valid | toggle_edge;
    if (toggle_edge && !phase_state.valid) begin
      phase_state_d.phase = PhaseAfterDetect;
    end else if (phase_state.phase == LastPhase) begin
      phase_state_d.phase = '0;
    end else begin
      phase_state_d.phase = phase_state.phase + 1'b1;
    end
  end

  jr_tmr_reg #(
      .Width     (PhaseStateWidth),
      .ResetValue('0)
  ) u_phase (
      .clk_i   (clk_480_i),
      .rst_ni  (fast_rst_n),
      .enable_i(1'b1),
      .data_i  (phase_state_d),
      .data_o  (phase_state)
  );

  always_ff @(posedge clk_480_i or negedge fast_rst_n) begin
    if (!fast_rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= ts_enable;
    end
  end

  // Advance the timestamp as each BC starts
  assign ts_enable = phase_state_d.valid && (phase_state_d.phase == '0);

  jr_tmr_reg #(
      .Width     (TsWidth),
      .ResetValue('0)
  ) u_ts (
      .clk_i   (clk_480_i),
      .rst_ni  (fast_rst_n),
      .enable_i(ts_enable),
      .data_i  (ts + 1'b1),
      .data_o  (ts)
  );

  assign bx_valid_o = phase_state.valid;
  assign bx_phase_o = phase_state.phase;
  assign bx_start_o = start_q;
  assign bx_ts_o    = ts;

endmodule
