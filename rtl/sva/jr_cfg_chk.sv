// Register unit checker

module jr_cfg_chk
  import jr_pkg::*;
#(
    parameter int unsigned NUM_CORE_COLS = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic      [   PhaseWidth-1:0] bx_phase_i,
    input logic                          reg_write_i,
    input logic                          reg_read_i,
    input logic      [ LatencyWidth-1:0] latency_i,
    input logic      [   PhaseWidth-1:0] window_phase_i,
    input logic      [   PhaseWidth-1:0] cal_phase_i,
    input logic      [NUM_CORE_COLS-1:0] pixcfg_shift_i,
    input logic      [CorePixelCols-1:0] pixcfg_data_i,
    input logic                          pixcfg_recirculate_i,
    input logic                          svc_valid_i,
    input svc_word_t                     svc_i,
    input logic                          svc_ready_i,
    input logic                          mon_clear_i,
    input logic                          pixcfg_write_i,
    input logic                          pixcfg_busy_i
);

  localparam logic [PhaseWidth-1:0] MaxPhase = PhaseWidth'(PhasesPerBc - 1);

  // Service word handshake
  svc_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      svc_valid_i && !svc_ready_i |=> svc_valid_i && $stable(
      svc_i
  ));

  svc_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      svc_valid_i |-> svc_i.kind == SVC_REG_READ);

  // A request is a write or a read
  request_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reg_write_i && reg_read_i));

  // Clamped fields stay in range
  latency_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(latency_i) >= LatencyMin);

  phase_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (window_phase_i <= MaxPhase) && (cal_phase_i <= MaxPhase));

  // Monitor clear is a single pulse
  mon_clear_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mon_clear_i |=> !mon_clear_i);

  // A configuration write never meets queued steps
  pixcfg_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pixcfg_write_i |-> !pixcfg_busy_i);

  // Shift control changes only as a BC starts
  pixcfg_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      {pixcfg_shift_i, pixcfg_data_i, pixcfg_recirculate_i}
  ) |-> bx_phase_i == '0);

endmodule

bind jr_cfg jr_cfg_chk #(
    .NUM_CORE_COLS(NUM_CORE_COLS)
) u_jr_cfg_chk (
    .clk_i               (clk_480_i),
    .rst_ni              (rst_480_ni),
    .bx_phase_i          (bx_phase_i),
    .reg_write_i         (cmd_cfg_reg_i.write),
    .reg_read_i          (cmd_cfg_reg_i.read),
    .latency_i           (cfg_periph_o.latency),
    .window_phase_i      (cfg_periph_o.window_phase),
    .cal_phase_i         (cfg_periph_o.cal_phase),
    .pixcfg_shift_i      (u_pixcfg.shift_q),
    .pixcfg_data_i       (u_pixcfg.data_q),
    .pixcfg_recirculate_i(u_pixcfg.recirculate_q),
    .svc_valid_i         (cfg_out_svc_valid_o),
    .svc_i               (cfg_out_svc_o),
    .svc_ready_i         (out_cfg_svc_ready_i),
    .mon_clear_i         (cfg_mon_clear_o),
    .pixcfg_write_i      (pixcfg_write),
    .pixcfg_busy_i       (pixcfg_busy)
);
