// Trigger, tag and read control

module jr_trig
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input  logic                             clk_480_i,
    input  logic                             rst_480_ni,
    input  logic                             bx_valid_i,
    input  logic          [  PhaseWidth-1:0] bx_phase_i,
    input  logic          [     TsWidth-1:0] bx_ts_i,
    input  logic                             cfg_trig_stream_enable_i,
    input  stream_write_t                    cfg_trig_stream_write_i,
    input  logic          [            15:0] cfg_trig_tag_timeout_i,
    input  logic                             matrix_in_reset_i,
    input  cmd_trig_t                        cmd_trig_trigger_i,
    input  logic                             cmd_trig_read_valid_i,
    input  logic          [    TagWidth-1:0] cmd_trig_read_tag_i,
    input  logic                             cmd_trig_bcr_i,
    input  logic          [ PhasesPerBc-1:0] cal_trig_inject_samples_i,
    output bcast_t                           trig_col_bcast_o,
    output logic                             trig_evb_desc_valid_o,
    output read_desc_t                       trig_evb_desc_o,
    input  logic                             evb_trig_desc_ready_i,
    input  logic                             evb_trig_issue_ok_i,
    input  logic                             evb_trig_tag_free_valid_i,
    input  logic          [    TagWidth-1:0] evb_trig_tag_free_tag_i,
    output logic          [             2:0] trig_cfg_accepted_o,
    output logic          [             2:0] trig_cfg_refused_o,
    output logic          [             2:0] trig_cfg_ignored_o,
    output logic                             trig_cfg_timeout_o,
    output logic                             trig_cfg_read_unknown_o,
    output logic                             trig_cfg_read_dropped_o,
    output logic          [      TagWidth:0] trig_cfg_tags_pending_o,
    output logic                             trig_cfg_streaming_o,
    output logic          [LatencyWidth-1:0] trig_cfg_latency_o
);

  // The matrix sees the periphery running 2 + ColBcastStages BCs after the BC phase is found
  // (synchronizer and column delay line), and then handles windows RegionWindowDelay BCs old.
  // Its first window is flagged too, because a pulse still high from the blanked windows makes
  // an edge in it.
  localparam int unsigned StartFlagBcs = 2 + ColBcastStages - RegionWindowDelay + 1;
  localparam int unsigned StartReadBcs = 2 + ColBcastStages;
  localparam int unsigned StartCountWidth = $clog2(StartReadBcs + 1);
  localparam logic [StartCountWidth-1:0] StartFlagEnd = StartCountWidth'(StartFlagBcs);
  localparam logic [StartCountWidth-1:0] StartReadEnd = StartCountWidth'(StartReadBcs);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  logic           [   BcCountWidth-1:0] bcast_bc_count;
  logic                                 table_queue_push_valid;
  read_entry_t                          table_queue_push;
  logic                                 queue_table_other_full;
  logic                                 table_bcast_positions_valid;
  trig_position_t [ FramePositions-1:0] table_bcast_positions;
  logic                                 bcast_table_bcid_valid;
  logic           [       TagWidth-1:0] bcast_table_bcid_tag;
  logic           [      BcidWidth-1:0] bcast_table_bcid;
  logic                                 bcast_table_matrix_reset;
  logic           [       TagWidth-1:0] queue_table_lookup_tag;
  logic           [   BcCountWidth-1:0] table_queue_start;
  logic           [      BcidWidth-1:0] table_queue_bcid;
  logic                                 table_queue_matrix_reset;
  logic                                 queue_bcast_read_valid;
  logic           [       TagWidth-1:0] queue_bcast_read_tag;
  logic           [StartCountWidth-1:0] start_count_q;
  logic           [StartCountWidth-1:0] start_count_d;
  logic                                 start_count_enable;
  logic                                 start_flag;
  logic                                 start_hold;
  logic                                 matrix_flag;
  logic                                 matrix_hold;
  logic           [   LatencyWidth-1:0] stream_latency;
  logic           [ FrameCodeWidth-1:0] stream_frame_code;
  stream_trig_t                         stream_bcast_trig;
  frame_take_t                          stream_take;
  logic                                 stream_table_start_valid;
  logic                                 stream_table_refresh_valid;
  logic                                 stream_table_read_valid;
  logic           [       TagWidth-1:0] stream_table_tag;
  logic                                 stream_accepted;
  logic                                 stream_refused;
  logic           [        NumTags-1:0] table_stream_free;
  logic           [ FramePositions-1:0] bcast_table_stream_bcs;
  logic           [      BcidWidth-1:0] bcast_stream_bcid;
  logic                                 bcast_table_bcid_write;
  logic           [    BeatTsWidth-1:0] bcast_table_first_ts;
  logic                                 table_queue_stream;
  logic           [ FrameCodeWidth-1:0] table_queue_frame_code;
  logic           [    BeatTsWidth-1:0] table_queue_first_ts;
  logic           [                2:0] table_cfg_accepted;
  logic           [                2:0] table_cfg_refused;

  // Count the first BCs after a periphery reset, in which the matrix still sees the periphery
  // in reset until the first broadcast word with a running timestamp has passed the column
  // delay line
  assign start_count_enable = bx_valid_i && (bx_phase_i == LastPhase)
      && (start_count_q != StartReadEnd);
  assign start_count_d = start_count_q + 1'b1;

  jr_tmr_reg #(
      .Width     (StartCountWidth),
      .ResetValue('0)
  ) u_start_count (
      .clk_i   (clk_480_i),
      .rst_ni  (rst_480_ni),
      .enable_i(start_count_enable),
      .data_i  (start_count_d),
      .data_o  (start_count_q)
  );

  // Flag the windows of those BCs like windows of a matrix reset, and hold reads until the
  // matrix takes them
  assign start_flag  = (start_count_q < StartFlagEnd);
  assign start_hold  = (start_count_q != StartReadEnd);
  assign matrix_flag = matrix_in_reset_i || start_flag;
  assign matrix_hold = matrix_in_reset_i || start_hold;

  // Streaming mode
  jr_trig_stream u_stream (
      .clk_i                       (clk_480_i),
      .rst_ni                      (rst_480_ni),
      .bx_valid_i                  (bx_valid_i),
      .bx_phase_i                  (bx_phase_i),
      .cfg_stream_enable_i         (cfg_trig_stream_enable_i),
      .cfg_stream_write_i          (cfg_trig_stream_write_i),
      .bcast_stream_bcid_i         (bcast_stream_bcid),
      .table_stream_free_i         (table_stream_free),
      .stream_latency_o            (stream_latency),
      .stream_frame_code_o         (stream_frame_code),
      .stream_streaming_o          (trig_cfg_streaming_o),
      .stream_bcast_trig_o         (stream_bcast_trig),
      .stream_take_o               (stream_take),
      .stream_table_start_valid_o  (stream_table_start_valid),
      .stream_table_refresh_valid_o(stream_table_refresh_valid),
      .stream_table_read_valid_o   (stream_table_read_valid),
      .stream_table_tag_o          (stream_table_tag),
      .stream_cfg_accepted_o       (stream_accepted),
      .stream_cfg_refused_o        (stream_refused)
  );

  assign trig_cfg_latency_o  = stream_latency;

  // Frames are counted in phase 2, trigger positions in phase 11
  assign trig_cfg_accepted_o = table_cfg_accepted + 3'(stream_accepted);
  assign trig_cfg_refused_o  = table_cfg_refused + 3'(stream_refused);

  // Tag table, trigger acceptance and timeouts
  jr_trig_table u_table (
      .clk_i                        (clk_480_i),
      .rst_ni                       (rst_480_ni),
      .bx_valid_i                   (bx_valid_i),
      .bx_phase_i                   (bx_phase_i),
      .bcast_table_bc_count_i       (bcast_bc_count),
      .cfg_table_tag_timeout_i      (cfg_trig_tag_timeout_i),
      .matrix_in_reset_i            (matrix_in_reset_i),
      .cmd_table_trigger_i          (cmd_trig_trigger_i),
      .bcast_table_stream_bcs_i     (bcast_table_stream_bcs),
      .stream_table_take_i          (stream_take),
      .stream_table_start_valid_i   (stream_table_start_valid),
      .stream_table_refresh_valid_i (stream_table_refresh_valid),
      .stream_table_read_valid_i    (stream_table_read_valid),
      .stream_table_tag_i           (stream_table_tag),
      .stream_table_frame_code_i    (stream_frame_code),
      .table_stream_free_o          (table_stream_free),
      .cmd_table_read_valid_i       (cmd_trig_read_valid_i),
      .cmd_table_read_tag_i         (cmd_trig_read_tag_i),
      .queue_table_other_full_i     (queue_table_other_full),
      .table_queue_push_valid_o     (table_queue_push_valid),
      .table_queue_push_o           (table_queue_push),
      .table_bcast_positions_valid_o(table_bcast_positions_valid),
      .table_bcast_positions_o      (table_bcast_positions),
      .bcast_table_bcid_valid_i     (bcast_table_bcid_valid),
      .bcast_table_bcid_write_i     (bcast_table_bcid_write),
      .bcast_table_bcid_tag_i       (bcast_table_bcid_tag),
      .bcast_table_bcid_i           (bcast_table_bcid),
      .bcast_table_first_ts_i       (bcast_table_first_ts),
      .bcast_table_matrix_reset_i   (bcast_table_matrix_reset),
      .queue_table_lookup_tag_i     (queue_table_lookup_tag),
      .table_queue_start_o          (table_queue_start),
      .table_queue_bcid_o           (table_queue_bcid),
      .table_queue_matrix_reset_o   (table_queue_matrix_reset),
      .table_queue_stream_o         (table_queue_stream),
      .table_queue_frame_code_o     (table_queue_frame_code),
      .table_queue_first_ts_o       (table_queue_first_ts),
      .evb_trig_tag_free_valid_i    (evb_trig_tag_free_valid_i),
      .evb_trig_tag_free_tag_i      (evb_trig_tag_free_tag_i),
      .table_cfg_accepted_o         (table_cfg_accepted),
      .table_cfg_refused_o          (table_cfg_refused),
      .table_cfg_ignored_o          (trig_cfg_ignored_o),
      .table_cfg_timeout_o          (trig_cfg_timeout_o),
      .table_cfg_read_unknown_o     (trig_cfg_read_unknown_o),
      .table_cfg_read_dropped_o     (trig_cfg_read_dropped_o),
      .table_cfg_tags_pending_o     (trig_cfg_tags_pending_o)
  );

  // Read queue and issue to the columns
  jr_trig_queue u_queue (
      .clk_i                     (clk_480_i),
      .rst_ni                    (rst_480_ni),
      .bx_valid_i                (bx_valid_i),
      .bx_phase_i                (bx_phase_i),
      .bcast_queue_bc_count_i    (bcast_bc_count),
      .matrix_in_reset_i         (matrix_hold),
      .table_queue_push_valid_i  (table_queue_push_valid),
      .table_queue_push_i        (table_queue_push),
      .queue_table_other_full_o  (queue_table_other_full),
      .queue_table_lookup_tag_o  (queue_table_lookup_tag),
      .table_queue_start_i       (table_queue_start),
      .table_queue_bcid_i        (table_queue_bcid),
      .table_queue_matrix_reset_i(table_queue_matrix_reset),
      .table_queue_stream_i      (table_queue_stream),
      .table_queue_frame_code_i  (table_queue_frame_code),
      .table_queue_first_ts_i    (table_queue_first_ts),
      .trig_evb_desc_valid_o     (trig_evb_desc_valid_o),
      .trig_evb_desc_o           (trig_evb_desc_o),
      .evb_trig_desc_ready_i     (evb_trig_desc_ready_i),
      .evb_trig_issue_ok_i       (evb_trig_issue_ok_i),
      .queue_bcast_read_valid_o  (queue_bcast_read_valid),
      .queue_bcast_read_tag_o    (queue_bcast_read_tag)
  );

  // Broadcast word, BC counter and BCID
  jr_trig_bcast u_bcast (
      .clk_i                        (clk_480_i),
      .rst_ni                       (rst_480_ni),
      .bx_valid_i                   (bx_valid_i),
      .bx_phase_i                   (bx_phase_i),
      .bx_ts_i                      (bx_ts_i),
      .cfg_bcast_latency_i          (stream_latency),
      .matrix_in_reset_i            (matrix_flag),
      .cmd_bcast_bcr_i              (cmd_trig_bcr_i),
      .table_bcast_positions_valid_i(table_bcast_positions_valid),
      .table_bcast_positions_i      (table_bcast_positions),
      .stream_bcast_trig_i          (stream_bcast_trig),
      .stream_bcast_take_i          (stream_take),
      .bcast_table_stream_bcs_o     (bcast_table_stream_bcs),
      .bcast_stream_bcid_o          (bcast_stream_bcid),
      .queue_bcast_read_valid_i     (queue_bcast_read_valid),
      .queue_bcast_read_tag_i       (queue_bcast_read_tag),
      .cal_trig_inject_samples_i    (cal_trig_inject_samples_i),
      .bcast_bc_count_o             (bcast_bc_count),
      .bcast_table_bcid_valid_o     (bcast_table_bcid_valid),
      .bcast_table_bcid_write_o     (bcast_table_bcid_write),
      .bcast_table_bcid_tag_o       (bcast_table_bcid_tag),
      .bcast_table_bcid_o           (bcast_table_bcid),
      .bcast_table_first_ts_o       (bcast_table_first_ts),
      .bcast_table_matrix_reset_o   (bcast_table_matrix_reset),
      .trig_col_bcast_o             (trig_col_bcast_o)
  );

endmodule
