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

  logic                  bx_rst_n;
  logic                  bx_toggle_q;
  logic                  toggle_sample_q;
  logic                  toggle_last_q;
  logic                  toggle_edge;
  logic                  valid_q;
  logic                  valid_d;
  logic [PhaseWidth-1:0] phase_q;
  logic [PhaseWidth-1:0] phase_d;
  logic                  start_q;
  logic                  ts_enable;
  logic [   TsWidth-1:0] ts_q;

  // Reset the toggle from the periphery reset, so phase search ignores the matrix reset
  jr_reset_sync u_bx_reset_sync (
      .clk_i (clk_bx_i),
      .rst_ni(rst_480_ni),
      .rst_no(bx_rst_n)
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
  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      toggle_sample_q <= 1'b0;
      toggle_last_q   <= 1'b0;
    end else begin
      toggle_sample_q <= bx_toggle_q;
      toggle_last_q   <= toggle_sample_q;
    end
  end

  assign toggle_edge = toggle_sample_q ^ toggle_last_q;

  // Count phases, realigned at every toggle edge
  always_comb begin
    valid_d = valid_q | toggle_edge;
    if (toggle_edge) begin
      phase_d = PhaseAfterDetect;
    end else if (phase_q == LastPhase) begin
      phase_d = '0;
    end else begin
      phase_d = phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      valid_q <= 1'b0;
      phase_q <= '0;
      start_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      phase_q <= phase_d;
      start_q <= valid_d && (phase_d == '0);
    end
  end

  // Advance the timestamp as each BC starts
  assign ts_enable = valid_d && (phase_d == '0);

  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      ts_q <= '0;
    end else if (ts_enable) begin
      ts_q <= ts_q + 1'b1;
    end
  end

  assign bx_valid_o = valid_q;
  assign bx_phase_o = phase_q;
  assign bx_start_o = start_q;
  assign bx_ts_o    = ts_q;

endmodule
