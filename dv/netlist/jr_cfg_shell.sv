// Netlist shell of jr_cfg

module jr_cfg
  import jr_pkg::*;
  import jr_regs_pkg::*;
  import jr_trig_pkg::*;
#(
    parameter int unsigned NUM_CORE_COLS = 2
) (
    input  logic                              clk_480_i,
    input  logic                              rst_480_ni,
    input  logic                              rst_periph_bx_ni,
    input  logic                              bx_valid_i,
    input  logic          [   PhaseWidth-1:0] bx_phase_i,
    input  reg_req_t                          cmd_cfg_reg_i,
    input  logic                              cmd_cfg_locked_i,
    input  logic                              cmd_cfg_bad_frame_i,
    input  logic                              cmd_cfg_lock_loss_i,
    input  logic          [              2:0] trig_cfg_accepted_i,
    input  logic          [              2:0] trig_cfg_refused_i,
    input  logic          [              2:0] trig_cfg_ignored_i,
    input  logic                              trig_cfg_timeout_i,
    input  logic                              trig_cfg_read_unknown_i,
    input  logic                              trig_cfg_read_dropped_i,
    input  logic          [       TagWidth:0] trig_cfg_tags_pending_i,
    input  logic                              trig_cfg_streaming_i,
    input  logic          [ LatencyWidth-1:0] trig_cfg_latency_i,
    output stream_write_t                     cfg_trig_stream_write_o,
    input  logic                              evb_cfg_event_sent_i,
    input  logic                              out_cfg_busy_i,
    input  logic                              matrix_in_reset_i,
    output periph_cfg_t                       cfg_periph_o,
    output matrix_cfg_t                       cfg_col_matrix_cfg_o,
    output pixcfg_ctrl_t                      cfg_col_pixcfg_o       [NUM_CORE_COLS],
    input  logic          [CorePixelCols-1:0] col_cfg_tail_i         [NUM_CORE_COLS],
    output logic                              cfg_out_svc_valid_o,
    output svc_word_t                         cfg_out_svc_o,
    input  logic                              out_cfg_svc_ready_i,
    output logic          [ CoreColWidth-1:0] cfg_mon_sel_column_o,
    output logic          [              2:0] cfg_mon_sel_counter_o,
    input  logic          [             31:0] mon_cfg_value_i,
    output logic                              cfg_mon_clear_o
);

  localparam int unsigned PixcfgWidth = $bits(pixcfg_ctrl_t);

  logic [  NUM_CORE_COLS*PixcfgWidth-1:0] pixcfg_flat;
  logic [NUM_CORE_COLS*CorePixelCols-1:0] tail_flat;

  // Flatten the column arrays. Synthesis puts element 0 in the most significant
  // bits, as a bit-stream cast does.
  for (genvar col = 0; col < NUM_CORE_COLS; col++) begin : g_col
    assign cfg_col_pixcfg_o[col] = pixcfg_flat[(NUM_CORE_COLS-1-col)*PixcfgWidth+:PixcfgWidth];
    assign tail_flat[(NUM_CORE_COLS-1-col)*CorePixelCols+:CorePixelCols] = col_cfg_tail_i[col];
  end

  jr_cfg_netlist u_netlist (
      .clk_480_i              (clk_480_i),
      .rst_480_ni             (rst_480_ni),
      .rst_periph_bx_ni       (rst_periph_bx_ni),
      .bx_valid_i             (bx_valid_i),
      .bx_phase_i             (bx_phase_i),
      .cmd_cfg_reg_i          (cmd_cfg_reg_i),
      .cmd_cfg_locked_i       (cmd_cfg_locked_i),
      .cmd_cfg_bad_frame_i    (cmd_cfg_bad_frame_i),
      .cmd_cfg_lock_loss_i    (cmd_cfg_lock_loss_i),
      .trig_cfg_accepted_i    (trig_cfg_accepted_i),
      .trig_cfg_refused_i     (trig_cfg_refused_i),
      .trig_cfg_ignored_i     (trig_cfg_ignored_i),
      .trig_cfg_timeout_i     (trig_cfg_timeout_i),
      .trig_cfg_read_unknown_i(trig_cfg_read_unknown_i),
      .trig_cfg_read_dropped_i(trig_cfg_read_dropped_i),
      .trig_cfg_tags_pending_i(trig_cfg_tags_pending_i),
      .trig_cfg_streaming_i   (trig_cfg_streaming_i),
      .trig_cfg_latency_i     (trig_cfg_latency_i),
      .cfg_trig_stream_write_o(cfg_trig_stream_write_o),
      .evb_cfg_event_sent_i   (evb_cfg_event_sent_i),
      .out_cfg_busy_i         (out_cfg_busy_i),
      .matrix_in_reset_i      (matrix_in_reset_i),
      .cfg_periph_o           (cfg_periph_o),
      .cfg_col_matrix_cfg_o   (cfg_col_matrix_cfg_o),
      .cfg_col_pixcfg_o       (pixcfg_flat),
      .col_cfg_tail_i         (tail_flat),
      .cfg_out_svc_valid_o    (cfg_out_svc_valid_o),
      .cfg_out_svc_o          (cfg_out_svc_o),
      .out_cfg_svc_ready_i    (out_cfg_svc_ready_i),
      .cfg_mon_sel_column_o   (cfg_mon_sel_column_o),
      .cfg_mon_sel_counter_o  (cfg_mon_sel_counter_o),
      .mon_cfg_value_i        (mon_cfg_value_i),
      .cfg_mon_clear_o        (cfg_mon_clear_o)
  );

endmodule
