// Pixel region

module jr_pix_region
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
#(
    parameter  int unsigned NUM_ENTRIES    = DefaultNumEntries,
    parameter  int unsigned NUM_SLOT_ROWS  = DefaultNumSlotRows,
    localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1)
) (
    input  logic                                                clk_bx_i,
    input  logic                                                clk_480_i,
    input  logic                                                rst_bx_ni,
    input  logic                                                periph_rst_i,
    input  logic           [   RegionPixels-1:0]                pix_disc_i,
    output logic           [   RegionPixels-1:0][TrimWidth-1:0] pix_trim_o,
    output logic           [   RegionPixels-1:0]                pix_inj_en_o,
    input  bcast_t                                              bcast_i,
    input  matrix_cfg_t                                         cfg_i,
    input  logic                                                seg_region_read_valid_i,
    input  logic           [       TagWidth-1:0]                seg_region_read_tag_i,
    output logic                                                region_seg_pend_o,
    output logic                                                region_seg_ready_o,
    output col_beat_t                                           region_seg_beat_o,
    input  logic                                                seg_region_grant_i,
    output region_report_t                                      region_col_report_o,
    output logic           [ OccupancyWidth-1:0]                region_col_occupancy_o,
    output logic           [  NumHitOrLines-1:0]                region_col_hit_or_o,
    input  logic                                                col_region_cfg_shift_i,
    input  logic           [RegionPixelCols-1:0]                col_region_cfg_chain_i,
    output logic           [RegionPixelCols-1:0]                region_col_cfg_chain_o
);

  // Age beyond which an untriggered row or entry can no longer be named
  localparam logic [TsWidth-1:0] WindowOffset = TsWidth'(TrigDelayK - RegionWindowDelay);

  pix_cfg_t       [     RegionPixels-1:0]                  cfg_pixel;
  pix_cfg_t       [     RegionPixels-1:0]                  cfg_pixel_next;
  logic           [     RegionPixels-1:0]                  cfg_window_inject_en;
  logic           [     RegionPixels-1:0]                  cfg_window_inject_en_next;
  logic           [     RegionPixels-1:0]                  cfg_window_mask;
  logic           [     RegionPixels-1:0][PhasesPerBc-1:0] sampler_window_current_q;
  logic           [     RegionPixels-1:0][PhasesPerBc-1:0] sampler_window_previous_q;
  logic                                                    region_window_blank;
  logic           [     RegionPixels-1:0]                  window_tot_rise;
  logic           [     RegionPixels-1:0]                  window_tot_last;
  logic           [     RegionPixels-1:0][   ToaWidth-1:0] window_staging_toa;
  tot_mode_e      [     RegionPixels-1:0]                  staging_tot_mode;
  logic           [     RegionPixels-1:0][   TotWidth-1:0] staging_tot_knee;
  logic           [     RegionPixels-1:0]                  tot_staging_edge;
  logic           [     RegionPixels-1:0]                  tot_staging_measuring;
  logic           [     RegionPixels-1:0][   TotWidth-1:0] tot_staging_value;
  logic           [          TsWidth-1:0]                  region_trigger_window;
  logic                                                    region_gate_enable;
  logic                                                    clk_buffer;
  region_trig_t                                            region_trig;
  row_retire_t                                             staging_lbuf_retire;
  logic           [     RegionPixels-1:0][   TotWidth-1:0] staging_compress_tot;
  logic           [     RegionPixels-1:0][   ToaWidth-1:0] staging_compress_toa;
  logic                                                    staging_region_pend;
  logic           [   NumStagingRows-1:0]                  staging_lbuf_read_rows;
  logic           [   NumStagingRows-1:0][    TsWidth-1:0] staging_lbuf_row_labels;
  logic                                                    staging_region_busy;
  logic           [    HitCountWidth-1:0]                  staging_region_lost;
  entry_slots_t                                            compress_lbuf_slots;
  logic           [    HitCountWidth-1:0]                  compress_lbuf_hits;
  logic           [SlotRowCountWidth-1:0]                  compress_lbuf_rows;
  logic                                                    lbuf_region_ready;
  col_beat_t                                               lbuf_region_beat;
  logic                                                    lbuf_region_busy;
  logic           [   OccupancyWidth-1:0]                  lbuf_region_occupancy;
  logic           [    HitCountWidth-1:0]                  lbuf_region_written;
  logic           [    HitCountWidth-1:0]                  lbuf_region_lost_buffer;
  logic           [    HitCountWidth-1:0]                  lbuf_region_lost_refused;
  region_report_t                                          region_col_report_d;
  logic           [    NumHitOrLines-1:0]                  region_col_hit_or_d;
  logic                                                    unused_bcast_read;

  // Pixel configuration
  jr_pix_cfg u_cfg (
      .clk_i                 (clk_bx_i),
      .rst_ni                (rst_bx_ni),
      .col_region_cfg_shift_i(col_region_cfg_shift_i),
      .col_region_cfg_chain_i(col_region_cfg_chain_i),
      .region_col_cfg_chain_o(region_col_cfg_chain_o),
      .cfg_pixel_o           (cfg_pixel),
      .cfg_pixel_next_o      (cfg_pixel_next)
  );

  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      pix_trim_o[pixel] = cfg_pixel[pixel].trim;
      pix_inj_en_o[pixel] = cfg_pixel[pixel].inj_en;
      cfg_window_inject_en[pixel] = cfg_pixel[pixel].inj_en;
      cfg_window_inject_en_next[pixel] = cfg_pixel_next[pixel].inj_en;
      cfg_window_mask[pixel] = cfg_pixel[pixel].mask;
    end
  end

  // Sampling and windows
  jr_pix_sampler u_sampler (
      .clk_480_i                (clk_480_i),
      .clk_bx_i                 (clk_bx_i),
      .rst_ni                   (rst_bx_ni),
      .pix_disc_i               (pix_disc_i),
      .sampler_window_current_q (sampler_window_current_q),
      .sampler_window_previous_q(sampler_window_previous_q)
  );

  // Blank every window while the chains shift or the periphery is in reset
  assign region_window_blank = col_region_cfg_shift_i || periph_rst_i;

  jr_pix_window u_window (
      .clk_i                      (clk_bx_i),
      .rst_ni                     (rst_bx_ni),
      .sampler_window_current_q   (sampler_window_current_q),
      .sampler_window_previous_q  (sampler_window_previous_q),
      .bcast_inject_samples_i     (bcast_i.inject_samples),
      .cfg_window_phase_i         (cfg_i.window_phase),
      .cfg_window_inject_en_i     (cfg_window_inject_en),
      .cfg_window_inject_en_next_i(cfg_window_inject_en_next),
      .cfg_window_mask_i          (cfg_window_mask),
      .region_window_blank_i      (region_window_blank),
      .window_tot_rise_o          (window_tot_rise),
      .window_tot_last_o          (window_tot_last),
      .window_staging_toa_o       (window_staging_toa)
  );

  // Leading edges and ToT counting
  jr_pix_tot u_tot (
      .clk_i                  (clk_bx_i),
      .rst_ni                 (rst_bx_ni),
      .window_tot_rise_i      (window_tot_rise),
      .window_tot_last_i      (window_tot_last),
      .staging_tot_mode_i     (staging_tot_mode),
      .staging_tot_knee_i     (staging_tot_knee),
      .tot_staging_edge_o     (tot_staging_edge),
      .tot_staging_measuring_o(tot_staging_measuring),
      .tot_staging_value_o    (tot_staging_value)
  );

  // Gate the buffers of an empty region. A rising step opens the gate in the BC
  // in which its window is handled, so the first hit after idle is kept.
  assign region_gate_enable = staging_region_busy || lbuf_region_busy || (window_tot_rise != '0)
      || col_region_cfg_shift_i;

  jr_clock_gate u_clock_gate (
      .clk_i        (clk_bx_i),
      .enable_i     (region_gate_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_buffer)
  );

  assign region_trigger_window = TsWidth'(cfg_i.latency) + WindowOffset;

  // Ignore triggers while the periphery is in reset
  always_comb begin
    region_trig.valid = bcast_i.trig_valid && !periph_rst_i;
    region_trig.label = bcast_i.trig_ts;
    region_trig.tag = bcast_i.trig_tag;
    region_trig.discard = bcast_i.trig_discard;
  end

  // Staging rows
  jr_region_staging u_staging (
      .clk_i                    (clk_buffer),
      .rst_ni                   (rst_bx_ni),
      .periph_rst_i             (periph_rst_i),
      .bcast_ts_i               (bcast_i.ts),
      .bcast_trig_i             (region_trig),
      .cfg_tot_mode_i           (cfg_i.tot_mode),
      .cfg_tot_knee_i           (cfg_i.tot_knee),
      .cfg_toa_enable_i         (cfg_i.toa_enable),
      .region_staging_window_i  (region_trigger_window),
      .seg_region_read_valid_i  (seg_region_read_valid_i),
      .seg_region_read_tag_i    (seg_region_read_tag_i),
      .tot_staging_edge_i       (tot_staging_edge),
      .tot_staging_measuring_i  (tot_staging_measuring),
      .tot_staging_value_i      (tot_staging_value),
      .window_staging_toa_i     (window_staging_toa),
      .staging_tot_mode_o       (staging_tot_mode),
      .staging_tot_knee_o       (staging_tot_knee),
      .staging_lbuf_retire_o    (staging_lbuf_retire),
      .staging_compress_tot_o   (staging_compress_tot),
      .staging_compress_toa_o   (staging_compress_toa),
      .staging_region_pend_o    (staging_region_pend),
      .staging_lbuf_read_rows_o (staging_lbuf_read_rows),
      .staging_lbuf_row_labels_o(staging_lbuf_row_labels),
      .staging_region_busy_o    (staging_region_busy),
      .staging_region_lost_o    (staging_region_lost)
  );

  // Compressor
  jr_region_compress u_compress (
      .staging_compress_hitmap_i(staging_lbuf_retire.hitmap),
      .staging_compress_layout_i(staging_lbuf_retire.layout),
      .staging_compress_tot_i   (staging_compress_tot),
      .staging_compress_toa_i   (staging_compress_toa),
      .compress_lbuf_slots_o    (compress_lbuf_slots),
      .compress_lbuf_hits_o     (compress_lbuf_hits),
      .compress_lbuf_rows_o     (compress_lbuf_rows)
  );

  // Latency buffer
  jr_region_lbuf #(
      .NUM_ENTRIES  (NUM_ENTRIES),
      .NUM_SLOT_ROWS(NUM_SLOT_ROWS)
  ) u_lbuf (
      .clk_i                     (clk_buffer),
      .rst_ni                    (rst_bx_ni),
      .periph_rst_i              (periph_rst_i),
      .bcast_ts_i                (bcast_i.ts),
      .bcast_trig_i              (region_trig),
      .region_lbuf_window_i      (region_trigger_window),
      .staging_lbuf_retire_i     (staging_lbuf_retire),
      .compress_lbuf_slots_i     (compress_lbuf_slots),
      .compress_lbuf_hits_i      (compress_lbuf_hits),
      .compress_lbuf_rows_i      (compress_lbuf_rows),
      .staging_lbuf_read_rows_i  (staging_lbuf_read_rows),
      .staging_lbuf_row_labels_i (staging_lbuf_row_labels),
      .seg_region_read_valid_i   (seg_region_read_valid_i),
      .seg_region_read_tag_i     (seg_region_read_tag_i),
      .seg_region_grant_i        (seg_region_grant_i),
      .lbuf_region_ready_o       (lbuf_region_ready),
      .lbuf_region_beat_o        (lbuf_region_beat),
      .lbuf_region_busy_o        (lbuf_region_busy),
      .lbuf_region_occupancy_o   (lbuf_region_occupancy),
      .lbuf_region_written_o     (lbuf_region_written),
      .lbuf_region_lost_buffer_o (lbuf_region_lost_buffer),
      .lbuf_region_lost_refused_o(lbuf_region_lost_refused)
  );

  // Read side. The broadcast read tag is the segment's, which passes its head tag. The region
  // pends while a row or entry holds the tag, and is ready when its earliest one is an entry.
  assign unused_bcast_read  = ^{bcast_i.read_valid, bcast_i.read_tag};
  assign region_seg_pend_o  = !periph_rst_i && (staging_region_pend || lbuf_region_ready);
  assign region_seg_ready_o = lbuf_region_ready;
  assign region_seg_beat_o  = lbuf_region_beat;

  // Register reports, occupancy and hit-OR on the free-running clock, so a gated
  // region reports zero rather than its last counts
  always_comb begin
    region_col_report_d.hits_written = lbuf_region_written;
    region_col_report_d.lost_staging = staging_region_lost;
    region_col_report_d.lost_buffer  = lbuf_region_lost_buffer;
    region_col_report_d.lost_refused = lbuf_region_lost_refused;
  end

  always_comb begin
    region_col_hit_or_d = '0;
    for (int unsigned row = 0; row < RegionPixelRows; row++) begin
      for (int unsigned column = 0; column < RegionPixelCols; column++) begin
        if (tot_staging_edge[row*RegionPixelCols+column]
            && cfg_pixel[row*RegionPixelCols+column].hitor_en) begin
          region_col_hit_or_d[2*(row%2)+(column%2)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      region_col_report_o <= '0;
      region_col_occupancy_o <= '0;
      region_col_hit_or_o <= '0;
    end else begin
      region_col_report_o <= region_col_report_d;
      region_col_occupancy_o <= lbuf_region_occupancy;
      region_col_hit_or_o <= region_col_hit_or_d;
    end
  end

endmodule
