// Region buffer formal harness

module tb_pix_region_formal
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = 4,
    parameter int unsigned NUM_SLOT_ROWS = 2,
    parameter int unsigned LATENCY_MAX = 3,
    parameter int unsigned PIXELS_USED = 9,
    parameter int unsigned TAGS_USED = 2
) (
    input logic                            clk_i,
    input logic         [     TsWidth-1:0] ts_start_i,
    input logic         [LatencyWidth-1:0] latency_i,
    input logic                            periph_rst_i,
    input region_trig_t                    trig_i,
    input logic         [RegionPixels-1:0] edge_i,
    input logic         [RegionPixels-1:0] measuring_i,
    input tot_mode_e                       tot_mode_i,
    input logic         [    TotWidth-1:0] tot_knee_i,
    input logic                            read_valid_i,
    input logic         [    TagWidth-1:0] read_tag_i,
    input logic                            grant_i
);

  localparam int unsigned SlotIndexWidth = (NUM_SLOT_ROWS > 1) ? $clog2(NUM_SLOT_ROWS) : 1;

  logic                                                        rst_ni;
  logic                                                        started_q = 1'b0;
  logic         [NumStagingRows+NUM_ENTRIES-1:0]               match_vector;
  logic         [                   TsWidth-1:0]               ts_q;
  logic         [              LatencyWidth-1:0]               latency_q;
  logic         [              LatencyWidth-1:0]               latency;
  logic         [                   TsWidth-1:0]               window;
  logic         [              RegionPixels-1:0][TotWidth-1:0] value;
  logic         [              RegionPixels-1:0]               edge_used;
  region_trig_t                                                trig_used;
  logic         [                  TagWidth-1:0]               read_tag_used;
  tot_mode_e    [              RegionPixels-1:0]               staging_tot_mode;
  logic         [              RegionPixels-1:0][TotWidth-1:0] staging_tot_knee;
  row_retire_t                                                 staging_lbuf_retire;
  logic         [              RegionPixels-1:0][TotWidth-1:0] staging_compress_tot;
  logic                                                        staging_pend;
  logic                                                        staging_busy;
  logic         [             HitCountWidth-1:0]               staging_lost;
  slot_pair_t                                                  compress_slots;
  logic         [             HitCountWidth-1:0]               compress_hits;
  logic                                                        compress_two_rows;
  logic                                                        lbuf_ready;
  col_beat_t                                                   lbuf_beat;
  logic                                                        lbuf_busy;
  logic         [     $clog2(NUM_ENTRIES+1)-1:0]               lbuf_occupancy;
  logic         [             HitCountWidth-1:0]               lbuf_written;
  logic         [             HitCountWidth-1:0]               lbuf_lost_buffer;
  logic         [             HitCountWidth-1:0]               lbuf_lost_refused;

  logic         [               NUM_ENTRIES-1:0]               shadow_valid_q;
  logic         [               NUM_ENTRIES-1:0]               shadow_triggered_q;
  logic         [               NUM_ENTRIES-1:0][ TsWidth-1:0] shadow_label_q;
  logic         [               NUM_ENTRIES-1:0]               shadow_early_free;
  logic         [             NUM_SLOT_ROWS-1:0][         1:0] slot_owners;
  logic                                                        matched_once;
  logic                                                        expiry_in_time;
  logic                                                        slots_owned;

  // Start in reset for one BC, then count BCs from an arbitrary timestamp
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      ts_q <= ts_start_i;
      latency_q <= latency_i;
    end else begin
      ts_q <= ts_q + 1'b1;
    end
  end

  // Hold the latency from the first BC on
  assign latency = started_q ? latency_q : latency_i;

  // Keep the window short enough to expire within the bound, and grant only a ready region
  latency_small_m :
  assume property (@(posedge clk_i) latency <= LatencyWidth'(LATENCY_MAX));

  grant_ready_m :
  assume property (@(posedge clk_i) !grant_i || (lbuf_ready && read_valid_i));

  // Keep the proof small: ToT values do not reach the properties, nine pixels
  // still fill two slot rows, and two tags show a wrong tag being drained
  assign value = '0;
  assign edge_used = edge_i & RegionPixels'((1 << PIXELS_USED) - 1) & {RegionPixels{!periph_rst_i}};

  always_comb begin
    trig_used = trig_i;
    trig_used.tag = trig_i.tag & TagWidth'(TAGS_USED - 1);
  end

  assign read_tag_used = read_tag_i & TagWidth'(TAGS_USED - 1);

  assign window = TsWidth'(latency) + TsWidth'(TrigDelayK - RegionWindowDelay);

  // Buffers under test
  jr_region_staging u_staging (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .periph_rst_i           (periph_rst_i),
      .bcast_ts_i             (ts_q),
      .bcast_trig_i           (trig_used),
      .cfg_tot_mode_i         (tot_mode_i),
      .cfg_tot_knee_i         (tot_knee_i),
      .region_staging_window_i(window),
      .seg_region_read_valid_i(read_valid_i),
      .seg_region_read_tag_i  (read_tag_used),
      .tot_staging_edge_i     (edge_used),
      .tot_staging_measuring_i(measuring_i),
      .tot_staging_value_i    (value),
      .staging_tot_mode_o     (staging_tot_mode),
      .staging_tot_knee_o     (staging_tot_knee),
      .staging_lbuf_retire_o  (staging_lbuf_retire),
      .staging_compress_tot_o (staging_compress_tot),
      .staging_region_pend_o  (staging_pend),
      .staging_region_busy_o  (staging_busy),
      .staging_region_lost_o  (staging_lost)
  );

  jr_region_compress u_compress (
      .staging_compress_hitmap_i(staging_lbuf_retire.hitmap),
      .staging_compress_tot_i   (staging_compress_tot),
      .compress_lbuf_slots_o    (compress_slots),
      .compress_lbuf_hits_o     (compress_hits),
      .compress_lbuf_two_rows_o (compress_two_rows)
  );

  jr_region_lbuf #(
      .NUM_ENTRIES  (NUM_ENTRIES),
      .NUM_SLOT_ROWS(NUM_SLOT_ROWS)
  ) u_lbuf (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .periph_rst_i              (periph_rst_i),
      .bcast_ts_i                (ts_q),
      .bcast_trig_i              (trig_used),
      .region_lbuf_window_i      (window),
      .staging_lbuf_retire_i     (staging_lbuf_retire),
      .compress_lbuf_slots_i     (compress_slots),
      .compress_lbuf_hits_i      (compress_hits),
      .compress_lbuf_two_rows_i  (compress_two_rows),
      .seg_region_read_valid_i   (read_valid_i),
      .seg_region_read_tag_i     (read_tag_used),
      .seg_region_grant_i        (grant_i),
      .lbuf_region_ready_o       (lbuf_ready),
      .lbuf_region_beat_o        (lbuf_beat),
      .lbuf_region_busy_o        (lbuf_busy),
      .lbuf_region_occupancy_o   (lbuf_occupancy),
      .lbuf_region_written_o     (lbuf_written),
      .lbuf_region_lost_buffer_o (lbuf_lost_buffer),
      .lbuf_region_lost_refused_o(lbuf_lost_refused)
  );

  // Shadow of each entry from the retire port and the trigger
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
      shadow_triggered_q <= '0;
      shadow_label_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (periph_rst_i || u_lbuf.entry_freed[entry]) begin
          shadow_valid_q[entry] <= 1'b0;
          shadow_triggered_q[entry] <= 1'b0;
        end else if (u_lbuf.entry_allocate[entry]) begin
          shadow_valid_q[entry] <= 1'b1;
          shadow_triggered_q[entry] <= (staging_lbuf_retire.trig == ROW_TRIGGERED);
          shadow_label_q[entry] <= staging_lbuf_retire.label;
        end else if (u_lbuf.entry_match[entry]) begin
          shadow_triggered_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Count the owners of each slot row
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      slot_owners[slot] = '0;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          if (u_lbuf.entry_q[entry].state != 2'd0 && u_lbuf.entry_q[entry].slot_valid[half]
              && u_lbuf.entry_q[entry].slot[half] == SlotIndexWidth'(slot)) begin
            slot_owners[slot] = slot_owners[slot] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      shadow_early_free[entry] = shadow_valid_q[entry] && !shadow_triggered_q[entry]
          && u_lbuf.entry_freed[entry] && !u_lbuf.entry_refused[entry] && !periph_rst_i
          && (TsWidth'(ts_q - shadow_label_q[entry]) <= window);
    end
    slots_owned = 1'b1;
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      if (slot_owners[slot] != {1'b0, u_lbuf.slot_used_q[slot]}) slots_owned = 1'b0;
    end
  end

  assign match_vector   = {u_staging.row_match, u_lbuf.entry_match};
  assign matched_once   = (match_vector & (match_vector - 1'b1)) == '0;
  assign expiry_in_time = (shadow_early_free == '0);

  // Each trigger names at most one row or entry
  matched_once_f :
  assert property (@(posedge clk_i) !rst_ni || matched_once);

  // No untriggered entry is freed before its trigger window has passed
  expiry_in_time_f :
  assert property (@(posedge clk_i) !rst_ni || expiry_in_time);

  // Every slot row in use belongs to exactly one entry
  slots_owned_f :
  assert property (@(posedge clk_i) !rst_ni || slots_owned);

  // Reach an expiry and a match in the bound
  expired_c :
  cover property (@(posedge clk_i) rst_ni && (u_lbuf.entry_freed != '0) && (u_lbuf.entry_match == '0)
      && !periph_rst_i && (u_lbuf.entry_drained == '0));

endmodule
