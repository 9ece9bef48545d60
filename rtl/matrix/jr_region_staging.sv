// Region staging rows

module jr_region_staging
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            periph_rst_i,
    input  logic         [       TsWidth-1:0]               bcast_ts_i,
    input  region_trig_t                                    bcast_trig_i,
    input  tot_mode_e                                       cfg_tot_mode_i,
    input  logic         [      TotWidth-1:0]               cfg_tot_knee_i,
    input  logic                                            cfg_toa_enable_i,
    input  logic         [       TsWidth-1:0]               region_staging_window_i,
    input  logic                                            seg_region_read_valid_i,
    input  logic         [      TagWidth-1:0]               seg_region_read_tag_i,
    input  logic         [  RegionPixels-1:0]               tot_staging_edge_i,
    input  logic         [  RegionPixels-1:0]               tot_staging_measuring_i,
    input  logic         [  RegionPixels-1:0][TotWidth-1:0] tot_staging_value_i,
    input  logic         [  RegionPixels-1:0][ToaWidth-1:0] window_staging_toa_i,
    output tot_mode_e    [  RegionPixels-1:0]               staging_tot_mode_o,
    output logic         [  RegionPixels-1:0][TotWidth-1:0] staging_tot_knee_o,
    output row_retire_t                                     staging_lbuf_retire_o,
    output logic         [  RegionPixels-1:0][TotWidth-1:0] staging_compress_tot_o,
    output logic         [  RegionPixels-1:0][ToaWidth-1:0] staging_compress_toa_o,
    output logic                                            staging_region_pend_o,
    output logic         [NumStagingRows-1:0]               staging_lbuf_read_rows_o,
    output logic         [NumStagingRows-1:0][ TsWidth-1:0] staging_lbuf_row_labels_o,
    output logic                                            staging_region_busy_o,
    output logic         [ HitCountWidth-1:0]               staging_region_lost_o
);

  typedef struct packed {
    logic                                  valid;
    row_trig_e                             trig;
    logic [TagWidth-1:0]                   tag;
    logic [TsWidth-1:0]                    label;
    tot_mode_e                             mode;
    logic [TotWidth-1:0]                   knee;
    logic                                  toa_enable;
    logic [RegionPixels-1:0]               hitmap;
    logic [RegionPixels-1:0]               measuring;
    logic [RegionPixels-1:0][TotWidth-1:0] tot;
    logic [RegionPixels-1:0][ToaWidth-1:0] toa;
  } row_t;

  row_t      [NumStagingRows-1:0]                     row_q;
  row_t      [NumStagingRows-1:0]                     row_d;
  logic      [NumStagingRows-1:0]                     row_enable;
  logic      [NumStagingRows-1:0][NumStagingRows-1:0] row_older_q;
  logic      [NumStagingRows-1:0][NumStagingRows-1:0] row_older_d;
  logic                                               row_older_enable;
  logic      [NumStagingRows-1:0]                     row_match;
  row_trig_e [NumStagingRows-1:0]                     row_trig;
  logic      [NumStagingRows-1:0][      TagWidth-1:0] row_tag;
  logic      [NumStagingRows-1:0][       TsWidth-1:0] row_age;
  logic      [NumStagingRows-1:0][       TsWidth-1:0] row_label;
  logic      [NumStagingRows-1:0]                     row_triggered;
  logic      [NumStagingRows-1:0]                     row_read;
  logic      [NumStagingRows-1:0]                     row_ready;
  logic      [NumStagingRows-1:0]                     row_leave;
  logic      [NumStagingRows-1:0]                     row_free;
  logic      [NumStagingRows-1:0]                     row_allocate;
  logic                                               edge_any;
  logic                                               staging_full;
  logic      [ HitCountWidth-1:0]                     edge_count;
  tot_mode_e                                          allocate_mode;
  logic      [      TotWidth-1:0]                     allocate_knee;

  // Match the trigger, then expire what stays open
  always_comb begin
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      row_match[row] = bcast_trig_i.valid && row_q[row].valid && (row_q[row].trig == ROW_OPEN)
          && (row_q[row].label == bcast_trig_i.label);
      row_age[row] = bcast_ts_i - row_q[row].label;
      row_trig[row] = row_q[row].trig;
      row_tag[row] = row_q[row].tag;
      if (row_match[row]) begin
        row_trig[row] = bcast_trig_i.discard ? ROW_REFUSED : ROW_TRIGGERED;
        row_tag[row]  = bcast_trig_i.tag;
      end
      if (row_q[row].valid && (row_trig[row] == ROW_OPEN)
          && (row_age[row] > region_staging_window_i)) begin
        row_trig[row] = ROW_EXPIRED;
      end
    end
  end

  // Pick the oldest ready row
  always_comb begin
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      row_ready[row] = row_q[row].valid && (row_q[row].measuring == '0);
    end
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      row_leave[row] = row_ready[row];
      for (int unsigned other = 0; other < NumStagingRows; other++) begin
        if (other != row && row_ready[other] && row_older_q[other][row]) begin
          row_leave[row] = 1'b0;
        end
      end
    end
  end

  // Hand the leaving row to the latency buffer
  always_comb begin
    staging_lbuf_retire_o  = '0;
    staging_compress_tot_o = '0;
    staging_compress_toa_o = '0;
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      if (row_leave[row]) begin
        staging_lbuf_retire_o.valid = 1'b1;
        staging_lbuf_retire_o.trig = row_trig[row];
        staging_lbuf_retire_o.tag = row_tag[row];
        staging_lbuf_retire_o.label = row_q[row].label;
        staging_lbuf_retire_o.layout.tot = (row_q[row].mode != TOT_BINARY);
        staging_lbuf_retire_o.layout.toa = row_q[row].toa_enable;
        staging_lbuf_retire_o.hitmap = row_q[row].hitmap;
        staging_compress_tot_o = row_q[row].tot;
        staging_compress_toa_o = row_q[row].toa;
      end
    end
  end

  // Take the lowest free row for this window's edges
  assign edge_any = |tot_staging_edge_i;

  always_comb begin
    row_allocate = '0;
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      row_free[row] = !row_q[row].valid || row_leave[row];
    end
    for (int unsigned row = NumStagingRows; row > 0; row--) begin
      if (row_free[row-1]) begin
        row_allocate = '0;
        row_allocate[row-1] = edge_any && !periph_rst_i;
      end
    end
  end

  // Lose every edge of a window that finds no free row
  assign staging_full = edge_any && !periph_rst_i && (row_free == '0);
  assign edge_count = hit_count(tot_staging_edge_i);
  assign staging_region_lost_o = staging_full ? edge_count : '0;

  // Normalize the mode and knee of a new row
  always_comb begin
    case (cfg_tot_mode_i)
      TOT_LINEAR: allocate_mode = TOT_LINEAR;
      TOT_DUAL: allocate_mode = TOT_DUAL;
      default: allocate_mode = TOT_BINARY;
    endcase
    allocate_knee = (cfg_tot_knee_i == '0) ? TotWidth'(1) : cfg_tot_knee_i;
  end

  // Next row state
  always_comb begin
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      row_d[row] = row_q[row];
      row_enable[row] = row_q[row].valid || row_allocate[row];
      if (periph_rst_i) begin
        row_d[row] = '0;
      end else if (row_allocate[row]) begin
        row_d[row].valid = 1'b1;
        row_d[row].trig = ROW_OPEN;
        row_d[row].tag = '0;
        row_d[row].label = bcast_ts_i;
        row_d[row].mode = allocate_mode;
        row_d[row].knee = allocate_knee;
        row_d[row].toa_enable = cfg_toa_enable_i;
        row_d[row].hitmap = tot_staging_edge_i;
        row_d[row].measuring = tot_staging_edge_i & tot_staging_measuring_i;
        for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
          row_d[row].tot[pixel] = tot_staging_edge_i[pixel] ? tot_staging_value_i[pixel] : '0;
          row_d[row].toa[pixel] = tot_staging_edge_i[pixel] ? window_staging_toa_i[pixel] : '0;
        end
      end else if (row_leave[row]) begin
        row_d[row] = '0;
      end else begin
        row_d[row].trig = row_trig[row];
        row_d[row].tag = row_tag[row];
        row_d[row].measuring = row_q[row].measuring & tot_staging_measuring_i;
        for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
          if (row_q[row].measuring[pixel]) begin
            row_d[row].tot[pixel] = tot_staging_value_i[pixel];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else begin
      for (int unsigned row = 0; row < NumStagingRows; row++) begin
        if (row_enable[row]) begin
          row_q[row] <= row_d[row];
        end
      end
    end
  end

  // Order rows by allocation
  always_comb begin
    row_older_d = row_older_q;
    row_older_enable = |row_allocate;
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      if (row_allocate[row]) begin
        for (int unsigned other = 0; other < NumStagingRows; other++) begin
          row_older_d[other][row] = (other != row);
          row_older_d[row][other] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_older_q <= '0;
    end else if (row_older_enable) begin
      row_older_q <= row_older_d;
    end
  end

  // Give each measuring pixel the mode of its row
  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      staging_tot_mode_o[pixel] = allocate_mode;
      staging_tot_knee_o[pixel] = allocate_knee;
      for (int unsigned row = 0; row < NumStagingRows; row++) begin
        if (row_q[row].valid && row_q[row].measuring[pixel]) begin
          staging_tot_mode_o[pixel] = row_q[row].mode;
          staging_tot_knee_o[pixel] = row_q[row].knee;
        end
      end
    end
  end

  // Report rows that hold the read tag, with their labels for the read order
  always_comb begin
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      row_label[row] = row_q[row].label;
      row_triggered[row] = row_q[row].valid && (row_q[row].trig == ROW_TRIGGERED);
      row_read[row] = seg_region_read_valid_i && !periph_rst_i && row_triggered[row]
          && (row_q[row].tag == seg_region_read_tag_i);
    end
  end

  assign staging_region_pend_o = |row_read;
  assign staging_lbuf_read_rows_o = row_read;
  assign staging_lbuf_row_labels_o = row_label;

  always_comb begin
    staging_region_busy_o = 1'b0;
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      staging_region_busy_o |= row_q[row].valid;
    end
  end

endmodule
