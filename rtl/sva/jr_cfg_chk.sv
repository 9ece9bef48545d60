// Register unit checker

module jr_cfg_chk
  import jr_pkg::*;
#(
    parameter int unsigned NUM_CORE_COLS = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            rst_periph_bx_ni,
    input logic                            bx_valid_i,
    input logic        [   PhaseWidth-1:0] bx_phase_i,
    input logic                            reg_write_i,
    input logic                            reg_read_i,
    input logic        [ LatencyWidth-1:0] latency_i,
    input logic        [ LatencyWidth-1:0] latency_force_i,
    input logic                            latency_write_i,
    input logic                            entry_write_i,
    input logic        [ LatencyWidth-1:0] write_latency_i,
    input logic                            stream_enable_i,
    input logic        [   PhaseWidth-1:0] window_phase_i,
    input logic        [   PhaseWidth-1:0] cal_phase_i,
    input matrix_cfg_t                     matrix_cfg_i,
    input logic        [NUM_CORE_COLS-1:0] pixcfg_shift_i,
    input logic        [CorePixelCols-1:0] pixcfg_data_i,
    input logic                            pixcfg_recirculate_i,
    input logic        [NUM_CORE_COLS-1:0] pixcfg_shift_hold_i,
    input logic        [CorePixelCols-1:0] pixcfg_data_hold_i,
    input logic                            pixcfg_recirculate_hold_i,
    input logic        [   PhaseWidth-1:0] pixcfg_drive_phase_i,
    input logic        [ RegDataWidth-1:0] pixcfg_read_data_i,
    input logic                            svc_valid_i,
    input svc_word_t                       svc_i,
    input logic                            svc_ready_i,
    input logic                            mon_clear_i,
    input logic                            pixcfg_write_i,
    input logic                            pixcfg_busy_i
);

  localparam logic [PhaseWidth-1:0] MaxPhase = PhaseWidth'(PhasesPerBc - 1);
  localparam logic [PhaseWidth-1:0] TailPhase = PhaseWidth'(10);

  logic bc_last;
  logic drive_last;
  logic tail_capture;

  assign bc_last = bx_valid_i && (bx_phase_i == MaxPhase);
  assign drive_last = (pixcfg_drive_phase_i == MaxPhase);
  assign tail_capture = bx_valid_i && (bx_phase_i == TailPhase);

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

  latency_force_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(latency_force_i) >= LatencyMin);

  // A write that may change the latency in force is a write, one kind at a time, and only with
  // STREAM_CTRL.enable clear
  stream_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      latency_write_i || entry_write_i
      |-> reg_write_i && !stream_enable_i
          && !(latency_write_i && entry_write_i));

  stream_write_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      latency_write_i || entry_write_i
      |-> 32'(write_latency_i) >= LatencyMin);

  phase_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (window_phase_i <= MaxPhase) && (cal_phase_i <= MaxPhase));

  // Monitor clear is a single pulse
  mon_clear_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mon_clear_i |=> !mon_clear_i);

  // A configuration write never meets queued steps
  pixcfg_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pixcfg_write_i |-> !pixcfg_busy_i);

  // The matrix-facing registers load only in the last cycle of a BC, which the multicycle
  // constraints rely on. They are cleared only by the clk_bx flop that shows the matrix the
  // periphery in reset, so these hold through a periphery reset until that clear.
  matrix_copy_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_periph_bx_ni) !bc_last |=> $stable(
      matrix_cfg_i
  ));

  // The step drive counts its own phases, so that a step ends with its BC after the BC timer has
  // stopped. While the timer runs the two agree. The clear is sampled with the count, because it
  // is released at a clock edge.
  pixcfg_drive_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bx_valid_i && rst_periph_bx_ni |-> pixcfg_drive_phase_i == bx_phase_i);

  pixcfg_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_periph_bx_ni)
      !bc_last && !drive_last |=> $stable(
      {pixcfg_shift_i, pixcfg_data_i, pixcfg_recirculate_i}
  ));

  pixcfg_hold_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_periph_bx_ni)
      !bc_last && !drive_last |=> $stable(
      {pixcfg_shift_hold_i, pixcfg_data_hold_i, pixcfg_recirculate_hold_i}
  ));

  // Only a step that starts loads the data. A step cannot start once the timer has stopped.
  pixcfg_data_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_periph_bx_ni) !bc_last |=> $stable(
      {pixcfg_data_i, pixcfg_recirculate_i, pixcfg_data_hold_i, pixcfg_recirculate_hold_i}
  ));

  // Column drivers and hold copies agree
  pixcfg_copies_a :
  assert property (@(posedge clk_i) disable iff (!rst_periph_bx_ni)
      (pixcfg_shift_i == pixcfg_shift_hold_i) && (pixcfg_data_i == pixcfg_data_hold_i)
      && (pixcfg_recirculate_i == pixcfg_recirculate_hold_i));

  // Tails are captured only at the end of their phase
  pixcfg_tail_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tail_capture |=> $stable(
      pixcfg_read_data_i
  ));

endmodule

bind jr_cfg jr_cfg_chk #(
    .NUM_CORE_COLS(NUM_CORE_COLS)
) u_jr_cfg_chk (
    .clk_i                    (clk_480_i),
    .rst_ni                   (rst_480_ni),
    .rst_periph_bx_ni         (rst_periph_bx_ni),
    .bx_valid_i               (bx_valid_i),
    .bx_phase_i               (bx_phase_i),
    .reg_write_i              (cmd_cfg_reg_i.write),
    .reg_read_i               (cmd_cfg_reg_i.read),
    .latency_i                (cfg_periph_o.latency),
    .latency_force_i          (trig_cfg_latency_i),
    .latency_write_i          (cfg_trig_stream_write_o.latency_write),
    .entry_write_i            (cfg_trig_stream_write_o.entry_write),
    .write_latency_i          (cfg_trig_stream_write_o.latency),
    .stream_enable_i          (cfg_periph_o.stream_enable),
    .window_phase_i           (cfg_periph_o.window_phase),
    .cal_phase_i              (cfg_periph_o.cal_phase),
    .matrix_cfg_i             (cfg_col_matrix_cfg_o),
    .pixcfg_shift_i           (u_pixcfg.pixcfg_col_shift_q),
    .pixcfg_data_i            (u_pixcfg.pixcfg_col_data_q),
    .pixcfg_recirculate_i     (u_pixcfg.pixcfg_col_recirculate_q),
    .pixcfg_shift_hold_i      (u_pixcfg.shift_hold_q),
    .pixcfg_data_hold_i       (u_pixcfg.data_hold_q),
    .pixcfg_recirculate_hold_i(u_pixcfg.recirculate_hold_q),
    .pixcfg_drive_phase_i     (u_pixcfg.drive_phase_q),
    .pixcfg_read_data_i       (u_pixcfg.read_data_q),
    .svc_valid_i              (cfg_out_svc_valid_o),
    .svc_i                    (cfg_out_svc_o),
    .svc_ready_i              (out_cfg_svc_ready_i),
    .mon_clear_i              (cfg_mon_clear_o),
    .pixcfg_write_i           (pixcfg_write),
    .pixcfg_busy_i            (pixcfg_busy)
);
