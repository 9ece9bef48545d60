// Jigsaw-ROC top level

module jr_top
  import jr_pkg::*;
  import jr_trig_pkg::*;
  import jr_evb_pkg::LossReportWidth;
#(
    parameter int unsigned NUM_CORE_COLS = 2,
    parameter int unsigned NUM_REGION_ROWS = 8,
    parameter int unsigned NUM_ENTRIES = DefaultNumEntries,
    parameter int unsigned NUM_SLOT_ROWS = DefaultNumSlotRows,
    localparam int unsigned NumPixCols = NUM_CORE_COLS * CorePixelCols,
    localparam int unsigned NumPixRows = NUM_REGION_ROWS * RegionPixelRows
) (
    input  logic                                                    clk_bx_i,
    input  logic                                                    clk_480_i,
    input  logic                                                    rst_bx_ni,
    input  logic                                                    rst_480_ni,
    input  logic [   NumPixCols-1:0][NumPixRows-1:0]                pix_disc_i,
    output logic [   NumPixCols-1:0][NumPixRows-1:0][TrimWidth-1:0] pix_trim_o,
    output logic [   NumPixCols-1:0][NumPixRows-1:0]                pix_inj_en_o,
    output logic                                                    cal_strobe_o,
    output logic [              9:0]                                cal_amp_o,
    input  logic                                                    cmd_i,
    output logic [     NumLanes-1:0][ LaneWidth-1:0]                lane_data_o,
    output logic [NumHitOrLines-1:0]                                hit_or_o,
    output logic                                                    busy_o
);

  localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1);

  // Reset synchronizers
  logic rst_bx_n;
  logic rst_480_n;
  logic rst_480_timer_n;
  logic joint_rst_n;
  logic joint_rst_bx_n;
  logic matrix_out_of_reset_480;
  logic periph_out_of_reset_bx;
  logic periph_valid_bx;
  logic periph_running_bx;
  (* keep = "true" *)
  logic rst_cfg_bx_n;
  logic periph_released_bx;
  logic [ColBcastStages-1:0] periph_release_bx_d;
  logic [ColBcastStages-1:0] periph_release_bx_q;
  logic matrix_in_reset_480;
  logic periph_in_reset_bx;
  logic bx_valid;
  logic periph_released_480;

  jr_reset_sync u_rst_bx_sync (
      .clk_i (clk_bx_i),
      .rst_ni(rst_bx_ni),
      .rst_no(rst_bx_n)
  );

  jr_reset_sync u_rst_480_sync (
      .clk_i (clk_480_i),
      .rst_ni(rst_480_ni),
      .rst_no(rst_480_n)
  );

  // Release the BC timer one clk_480 cycle ahead of the rest of the periphery. Its clk_bx
  // synchronizer then restarts the toggle at the same clk_bx edge whatever the phase in which
  // rst_480_ni rises, so a rise in phase 11 does not delay the matrix by one BC. The timer
  // re-times the reset for its own clk_480 flops.
  jr_reset_sync #(
      .Stages(1)
  ) u_rst_480_timer_sync (
      .clk_i (clk_480_i),
      .rst_ni(rst_480_ni),
      .rst_no(rst_480_timer_n)
  );

  // Show each domain the reset state of the other
  jr_sync #(
      .Width (1),
      .Stages(2)
  ) u_matrix_state_sync (
      .clk_i (clk_480_i),
      .rst_ni(rst_480_n),
      .data_i(rst_bx_n),
      .data_o(matrix_out_of_reset_480)
  );

  // Clear the periphery state seen by the matrix only when both domains are in reset. A matrix
  // reset alone leaves it running, as the periphery and the column delay line go on through it,
  // so the matrix takes reads and triggers again as soon as it leaves reset. A glitch of the
  // gate, as one reset rises while the other falls, is harmless, because the periphery is then
  // entering or leaving reset and bx_valid is low.
  assign joint_rst_n = rst_bx_ni || rst_480_ni;

  jr_reset_sync u_rst_joint_sync (
      .clk_i (clk_bx_i),
      .rst_ni(joint_rst_n),
      .rst_no(joint_rst_bx_n)
  );

  // Show the matrix a periphery reset within two BCs, and its end only once the
  // BC phase is found and the first broadcast word with a running timestamp has
  // passed the column delay line
  jr_sync #(
      .Width (1),
      .Stages(1)
  ) u_periph_state_sync (
      .clk_i (clk_bx_i),
      .rst_ni(joint_rst_bx_n),
      .data_i(bx_valid),
      .data_o(periph_valid_bx)
  );

  // Take the second synchronizer stage twice. One flop is data for the matrix, the other
  // clears the matrix configuration copy and the pixel configuration drivers of jr_cfg, so
  // that they change with a clk_bx edge. The clear keeps a flop and a net of its own, as no
  // logic may sit on an asynchronous clear.
  always_ff @(posedge clk_bx_i or negedge joint_rst_bx_n) begin
    if (!joint_rst_bx_n) begin
      periph_running_bx <= 1'b0;
    end else begin
      periph_running_bx <= periph_valid_bx;
    end
  end

  always_ff @(posedge clk_bx_i or negedge joint_rst_bx_n) begin
    if (!joint_rst_bx_n) begin
      rst_cfg_bx_n <= 1'b0;
    end else begin
      rst_cfg_bx_n <= periph_valid_bx;
    end
  end

  // Clear the whole release chain while the synchronized state shows the periphery in reset. A
  // plain shift of bx_valid would carry a reset shorter than the delay line through as a second
  // short pulse, and the matrix would see the periphery running between the two.
  assign periph_release_bx_d = periph_running_bx ? {periph_release_bx_q[ColBcastStages-2:0], 1'b1}
      : '0;

  always_ff @(posedge clk_bx_i or negedge joint_rst_bx_n) begin
    if (!joint_rst_bx_n) begin
      periph_release_bx_q <= '0;
    end else begin
      periph_release_bx_q <= periph_release_bx_d;
    end
  end

  assign periph_released_bx = periph_release_bx_q[ColBcastStages-1];

  assign periph_out_of_reset_bx = periph_running_bx && periph_released_bx;

  assign matrix_in_reset_480 = !matrix_out_of_reset_480;
  assign periph_in_reset_bx = !periph_out_of_reset_bx;

  // Count no column report until the matrix has seen the periphery leave reset. After a reset
  // shorter than the report path, the reports of hits written before it would otherwise still
  // arrive once the phase is found again.
  jr_sync #(
      .Width (1),
      .Stages(2)
  ) u_report_enable_sync (
      .clk_i (clk_480_i),
      .rst_ni(rst_480_n),
      .data_i(periph_released_bx),
      .data_o(periph_released_480)
  );

  // Periphery signals
  logic          [     PhaseWidth-1:0]                     bx_phase;
  logic                                                    bx_start;
  logic          [        TsWidth-1:0]                     bx_ts;

  cmd_trig_t                                               cmd_trig_trigger;
  logic                                                    cmd_trig_read_valid;
  logic          [       TagWidth-1:0]                     cmd_trig_read_tag;
  logic                                                    cmd_trig_bcr;
  reg_req_t                                                cmd_cfg_reg;
  logic                                                    cmd_cal_valid;
  logic          [                1:0]                     cmd_cal_mode;
  logic                                                    cmd_cfg_locked;
  logic                                                    cmd_cfg_bad_frame;
  logic                                                    cmd_cfg_lock_loss;

  periph_cfg_t                                             cfg_periph;
  matrix_cfg_t                                             cfg_col_matrix_cfg;
  pixcfg_ctrl_t                                            cfg_col_pixcfg          [NUM_CORE_COLS];
  logic          [  CorePixelCols-1:0]                     col_cfg_tail            [NUM_CORE_COLS];
  logic                                                    cfg_out_svc_valid;
  svc_word_t                                               cfg_out_svc;
  logic                                                    out_cfg_svc_ready;
  logic          [   CoreColWidth-1:0]                     cfg_mon_sel_column;
  logic          [                2:0]                     cfg_mon_sel_counter;
  logic          [               31:0]                     mon_cfg_value;
  logic                                                    cfg_mon_clear;

  logic          [    PhasesPerBc-1:0]                     cal_trig_inject_samples;

  bcast_t                                                  trig_col_bcast;
  logic                                                    trig_evb_desc_valid;
  read_desc_t                                              trig_evb_desc;
  logic                                                    evb_trig_desc_ready;
  logic                                                    evb_trig_issue_ok;
  logic                                                    evb_trig_tag_free_valid;
  logic          [       TagWidth-1:0]                     evb_trig_tag_free_tag;
  logic          [                2:0]                     trig_cfg_accepted;
  logic          [                2:0]                     trig_cfg_refused;
  logic          [                2:0]                     trig_cfg_ignored;
  logic                                                    trig_cfg_streaming;
  logic          [   LatencyWidth-1:0]                     trig_cfg_latency;
  stream_write_t                                           cfg_trig_stream_write;
  logic                                                    trig_cfg_timeout;
  logic                                                    trig_cfg_read_unknown;
  logic                                                    trig_cfg_read_dropped;
  logic          [         TagWidth:0]                     trig_cfg_tags_pending;

  logic          [  NUM_CORE_COLS-1:0]                     col_evb_beat_valid;
  col_beat_t     [  NUM_CORE_COLS-1:0]                     col_evb_beat;
  logic          [  NUM_CORE_COLS-1:0][ColCreditWidth-1:0] evb_col_credit;
  logic                                                    evb_cfg_event_sent;
  logic                                                    out_evb_busy;
  logic                                                    out_cfg_busy;
  logic                                                    enc_out_valid;
  block_t                                                  enc_out_block;
  logic                                                    out_enc_ready;
  logic                                                    evb_mon_loss_valid;
  logic          [   CoreColWidth-1:0]                     evb_mon_loss_column;
  loss_cause_e                                             evb_mon_loss_cause;
  logic          [LossReportWidth-1:0]                     evb_mon_loss_count;

  logic                                                    mon_out_svc_valid;
  svc_word_t                                               mon_out_svc;
  logic                                                    out_mon_svc_ready;

  col_report_t   [  NUM_CORE_COLS-1:0]                     col_mon_report;
  col_report_t   [  NUM_CORE_COLS-1:0]                     col_mon_report_counted;
  logic          [  NUM_CORE_COLS-1:0][OccupancyWidth-1:0] col_mon_occupancy;
  logic          [  NUM_CORE_COLS-1:0][ NumHitOrLines-1:0] col_mon_hit_or;

  // BC phase and timestamp
  jr_bx_timer u_bx_timer (
      .clk_bx_i  (clk_bx_i),
      .clk_480_i (clk_480_i),
      .rst_480_ni(rst_480_timer_n),
      .bx_valid_o(bx_valid),
      .bx_phase_o(bx_phase),
      .bx_start_o(bx_start),
      .bx_ts_o   (bx_ts)
  );

  // Command decoder
  jr_cmd u_cmd (
      .clk_480_i            (clk_480_i),
      .rst_480_ni           (rst_480_n),
      .cmd_i                (cmd_i),
      .bx_valid_i           (bx_valid),
      .bx_phase_i           (bx_phase),
      .cmd_trig_trigger_o   (cmd_trig_trigger),
      .cmd_trig_read_valid_o(cmd_trig_read_valid),
      .cmd_trig_read_tag_o  (cmd_trig_read_tag),
      .cmd_trig_bcr_o       (cmd_trig_bcr),
      .cmd_cfg_reg_o        (cmd_cfg_reg),
      .cmd_cal_valid_o      (cmd_cal_valid),
      .cmd_cal_mode_o       (cmd_cal_mode),
      .cmd_cfg_locked_o     (cmd_cfg_locked),
      .cmd_cfg_bad_frame_o  (cmd_cfg_bad_frame),
      .cmd_cfg_lock_loss_o  (cmd_cfg_lock_loss)
  );

  // Registers and pixel configuration
  jr_cfg #(
      .NUM_CORE_COLS(NUM_CORE_COLS)
  ) u_cfg (
      .clk_480_i              (clk_480_i),
      .rst_480_ni             (rst_480_n),
      .rst_periph_bx_ni       (rst_cfg_bx_n),
      .bx_valid_i             (bx_valid),
      .bx_phase_i             (bx_phase),
      .cmd_cfg_reg_i          (cmd_cfg_reg),
      .cmd_cfg_locked_i       (cmd_cfg_locked),
      .cmd_cfg_bad_frame_i    (cmd_cfg_bad_frame),
      .cmd_cfg_lock_loss_i    (cmd_cfg_lock_loss),
      .trig_cfg_accepted_i    (trig_cfg_accepted),
      .trig_cfg_refused_i     (trig_cfg_refused),
      .trig_cfg_ignored_i     (trig_cfg_ignored),
      .trig_cfg_timeout_i     (trig_cfg_timeout),
      .trig_cfg_read_unknown_i(trig_cfg_read_unknown),
      .trig_cfg_read_dropped_i(trig_cfg_read_dropped),
      .trig_cfg_tags_pending_i(trig_cfg_tags_pending),
      .trig_cfg_streaming_i   (trig_cfg_streaming),
      .trig_cfg_latency_i     (trig_cfg_latency),
      .cfg_trig_stream_write_o(cfg_trig_stream_write),
      .evb_cfg_event_sent_i   (evb_cfg_event_sent),
      .out_cfg_busy_i         (out_cfg_busy),
      .matrix_in_reset_i      (matrix_in_reset_480),
      .cfg_periph_o           (cfg_periph),
      .cfg_col_matrix_cfg_o   (cfg_col_matrix_cfg),
      .cfg_col_pixcfg_o       (cfg_col_pixcfg),
      .col_cfg_tail_i         (col_cfg_tail),
      .cfg_out_svc_valid_o    (cfg_out_svc_valid),
      .cfg_out_svc_o          (cfg_out_svc),
      .out_cfg_svc_ready_i    (out_cfg_svc_ready),
      .cfg_mon_sel_column_o   (cfg_mon_sel_column),
      .cfg_mon_sel_counter_o  (cfg_mon_sel_counter),
      .mon_cfg_value_i        (mon_cfg_value),
      .cfg_mon_clear_o        (cfg_mon_clear)
  );

  // Injection
  jr_cal u_cal (
      .clk_480_i                (clk_480_i),
      .rst_480_ni               (rst_480_n),
      .bx_valid_i               (bx_valid),
      .bx_phase_i               (bx_phase),
      .cmd_cal_valid_i          (cmd_cal_valid),
      .cmd_cal_mode_i           (cmd_cal_mode),
      .cfg_cal_delay_i          (cfg_periph.cal_delay),
      .cfg_cal_phase_i          (cfg_periph.cal_phase),
      .cfg_cal_width_i          (cfg_periph.cal_width),
      .cfg_cal_amp_i            (cfg_periph.cal_amp),
      .cal_trig_inject_samples_o(cal_trig_inject_samples),
      .cal_strobe_o             (cal_strobe_o),
      .cal_amp_o                (cal_amp_o)
  );

  // Tags, read queue and broadcast
  jr_trig u_trig (
      .clk_480_i                (clk_480_i),
      .rst_480_ni               (rst_480_n),
      .bx_valid_i               (bx_valid),
      .bx_phase_i               (bx_phase),
      .bx_ts_i                  (bx_ts),
      .cfg_trig_stream_enable_i (cfg_periph.stream_enable),
      .cfg_trig_stream_write_i  (cfg_trig_stream_write),
      .cfg_trig_tag_timeout_i   (cfg_periph.tag_timeout),
      .matrix_in_reset_i        (matrix_in_reset_480),
      .cmd_trig_trigger_i       (cmd_trig_trigger),
      .cmd_trig_read_valid_i    (cmd_trig_read_valid),
      .cmd_trig_read_tag_i      (cmd_trig_read_tag),
      .cmd_trig_bcr_i           (cmd_trig_bcr),
      .cal_trig_inject_samples_i(cal_trig_inject_samples),
      .trig_col_bcast_o         (trig_col_bcast),
      .trig_evb_desc_valid_o    (trig_evb_desc_valid),
      .trig_evb_desc_o          (trig_evb_desc),
      .evb_trig_desc_ready_i    (evb_trig_desc_ready),
      .evb_trig_issue_ok_i      (evb_trig_issue_ok),
      .evb_trig_tag_free_valid_i(evb_trig_tag_free_valid),
      .evb_trig_tag_free_tag_i  (evb_trig_tag_free_tag),
      .trig_cfg_accepted_o      (trig_cfg_accepted),
      .trig_cfg_refused_o       (trig_cfg_refused),
      .trig_cfg_ignored_o       (trig_cfg_ignored),
      .trig_cfg_timeout_o       (trig_cfg_timeout),
      .trig_cfg_read_unknown_o  (trig_cfg_read_unknown),
      .trig_cfg_read_dropped_o  (trig_cfg_read_dropped),
      .trig_cfg_tags_pending_o  (trig_cfg_tags_pending),
      .trig_cfg_streaming_o     (trig_cfg_streaming),
      .trig_cfg_latency_o       (trig_cfg_latency)
  );

  // Matrix
  for (genvar col = 0; col < NUM_CORE_COLS; col++) begin : gen_col
    jr_core_col #(
        .NUM_REGION_ROWS(NUM_REGION_ROWS),
        .NUM_ENTRIES    (NUM_ENTRIES),
        .NUM_SLOT_ROWS  (NUM_SLOT_ROWS)
    ) u_core_col (
        .clk_bx_i            (clk_bx_i),
        .clk_480_i           (clk_480_i),
        .rst_bx_ni           (rst_bx_n),
        .periph_rst_i        (periph_in_reset_bx),
        .pix_disc_i          (pix_disc_i[col*CorePixelCols+:CorePixelCols]),
        .pix_trim_o          (pix_trim_o[col*CorePixelCols+:CorePixelCols]),
        .pix_inj_en_o        (pix_inj_en_o[col*CorePixelCols+:CorePixelCols]),
        .bcast_i             (trig_col_bcast),
        .cfg_i               (cfg_col_matrix_cfg),
        .col_evb_beat_valid_o(col_evb_beat_valid[col]),
        .col_evb_beat_o      (col_evb_beat[col]),
        .evb_col_credit_i    (evb_col_credit[col]),
        .col_mon_report_o    (col_mon_report[col]),
        .col_mon_occupancy_o (col_mon_occupancy[col]),
        .col_mon_hit_or_o    (col_mon_hit_or[col]),
        .cfg_col_pixcfg_i    (cfg_col_pixcfg[col]),
        .col_cfg_tail_o      (col_cfg_tail[col])
    );
  end

  // Event builder and encoder
  jr_evb #(
      .NUM_CORE_COLS(NUM_CORE_COLS)
  ) u_evb (
      .clk_480_i                (clk_480_i),
      .rst_ni                   (rst_480_n),
      .bx_phase_i               (bx_phase),
      .bx_start_i               (bx_start),
      .cfg_i                    (cfg_periph),
      .matrix_in_reset_i        (matrix_in_reset_480),
      .col_evb_beat_valid_i     (col_evb_beat_valid),
      .col_evb_beat_i           (col_evb_beat),
      .evb_col_credit_o         (evb_col_credit),
      .trig_evb_desc_valid_i    (trig_evb_desc_valid),
      .trig_evb_desc_i          (trig_evb_desc),
      .evb_trig_desc_ready_o    (evb_trig_desc_ready),
      .evb_trig_issue_ok_o      (evb_trig_issue_ok),
      .evb_trig_tag_free_valid_o(evb_trig_tag_free_valid),
      .evb_trig_tag_free_tag_o  (evb_trig_tag_free_tag),
      .evb_cfg_event_sent_o     (evb_cfg_event_sent),
      .out_evb_busy_i           (out_evb_busy),
      .enc_out_valid_o          (enc_out_valid),
      .enc_out_block_o          (enc_out_block),
      .out_enc_ready_i          (out_enc_ready),
      .evb_mon_loss_valid_o     (evb_mon_loss_valid),
      .evb_mon_loss_column_o    (evb_mon_loss_column),
      .evb_mon_loss_cause_o     (evb_mon_loss_cause),
      .evb_mon_loss_count_o     (evb_mon_loss_count)
  );

  // Output lanes
  jr_out u_out (
      .clk_480_i          (clk_480_i),
      .rst_ni             (rst_480_n),
      .cfg_i              (cfg_periph),
      .enc_out_valid_i    (enc_out_valid),
      .enc_out_block_i    (enc_out_block),
      .out_enc_ready_o    (out_enc_ready),
      .out_evb_busy_o     (out_evb_busy),
      .out_cfg_busy_o     (out_cfg_busy),
      .busy_o             (busy_o),
      .cfg_out_svc_valid_i(cfg_out_svc_valid),
      .cfg_out_svc_i      (cfg_out_svc),
      .out_cfg_svc_ready_o(out_cfg_svc_ready),
      .mon_out_svc_valid_i(mon_out_svc_valid),
      .mon_out_svc_i      (mon_out_svc),
      .out_mon_svc_ready_o(out_mon_svc_ready),
      .lane_data_o        (lane_data_o)
  );

  // Gate the column reports
  assign col_mon_report_counted = periph_released_480 ? col_mon_report : '0;

  // Counters, histogram and hit-OR
  jr_mon #(
      .NUM_CORE_COLS(NUM_CORE_COLS),
      .NUM_ENTRIES  (NUM_ENTRIES)
  ) u_mon (
      .clk_480_i            (clk_480_i),
      .rst_ni               (rst_480_n),
      .bx_phase_i           (bx_phase),
      .bx_start_i           (bx_start),
      .cfg_i                (cfg_periph),
      .col_mon_report_i     (col_mon_report_counted),
      .col_mon_occupancy_i  (col_mon_occupancy),
      .col_mon_hit_or_i     (col_mon_hit_or),
      .evb_mon_loss_valid_i (evb_mon_loss_valid),
      .evb_mon_loss_column_i(evb_mon_loss_column),
      .evb_mon_loss_cause_i (evb_mon_loss_cause),
      .evb_mon_loss_count_i (evb_mon_loss_count),
      .cfg_mon_sel_column_i (cfg_mon_sel_column),
      .cfg_mon_sel_counter_i(cfg_mon_sel_counter),
      .mon_cfg_value_o      (mon_cfg_value),
      .cfg_mon_clear_i      (cfg_mon_clear),
      .mon_out_svc_valid_o  (mon_out_svc_valid),
      .mon_out_svc_o        (mon_out_svc),
      .out_mon_svc_ready_i  (out_mon_svc_ready),
      .hit_or_o             (hit_or_o)
  );

endmodule
