// Region buffer formal harness

module tb_pix_region_formal
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES   = 4,
    parameter int unsigned NUM_SLOT_ROWS = 6,
    parameter int unsigned PIXELS_USED   = 13,
    parameter int unsigned TAGS_USED     = 2,
    parameter bit          ORDER_RULES   = 1'b0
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
    input logic                            toa_enable_i,
    input logic                            read_valid_i,
    input logic         [    TagWidth-1:0] read_tag_i,
    input logic                            grant_i
);

  localparam int unsigned SlotIndexWidth = (NUM_SLOT_ROWS > 1) ? $clog2(NUM_SLOT_ROWS) : 1;
  localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1);
  localparam int unsigned NumItems = NumStagingRows + NUM_ENTRIES;
  localparam int unsigned OwnerWidth = $clog2(EntrySlotRowsMax * NUM_ENTRIES + 1);

  // State codes of a latency buffer entry, whose type is local to jr_region_lbuf
  localparam logic [1:0] EntryFree = 2'd0;
  localparam logic [1:0] EntryWaiting = 2'd1;
  localparam logic [1:0] EntryTriggered = 2'd2;
  localparam logic [1:0] EntryUnused = 2'd3;

  logic                                                 rst_ni;
  logic                                                 started_q = 1'b0;
  logic         [         NumItems-1:0]                 match_vector;
  logic         [          TsWidth-1:0]                 ts_q;
  logic         [     LatencyWidth-1:0]                 latency_q;
  logic         [     LatencyWidth-1:0]                 latency;
  logic         [          TsWidth-1:0]                 window;
  logic         [     RegionPixels-1:0][  TotWidth-1:0] value;
  logic         [     RegionPixels-1:0][  ToaWidth-1:0] phase;
  logic         [     RegionPixels-1:0]                 edge_used;
  region_trig_t                                         trig_used;
  logic         [         TagWidth-1:0]                 read_tag_used;
  tot_mode_e    [     RegionPixels-1:0]                 staging_tot_mode;
  logic         [     RegionPixels-1:0][  TotWidth-1:0] staging_tot_knee;
  row_retire_t                                          staging_lbuf_retire;
  logic         [     RegionPixels-1:0][  TotWidth-1:0] staging_compress_tot;
  logic         [     RegionPixels-1:0][  ToaWidth-1:0] staging_compress_toa;
  logic                                                 staging_pend;
  logic         [   NumStagingRows-1:0]                 staging_read_rows;
  logic         [   NumStagingRows-1:0][   TsWidth-1:0] staging_row_labels;
  logic                                                 staging_busy;
  logic         [    HitCountWidth-1:0]                 staging_lost;
  entry_slots_t                                         compress_slots;
  logic         [    HitCountWidth-1:0]                 compress_hits;
  logic         [SlotRowCountWidth-1:0]                 compress_rows;
  logic                                                 lbuf_ready;
  col_beat_t                                            lbuf_beat;
  logic                                                 lbuf_busy;
  logic         [   OccupancyWidth-1:0]                 lbuf_occupancy;
  logic         [    HitCountWidth-1:0]                 lbuf_written;
  logic         [    HitCountWidth-1:0]                 lbuf_lost_buffer;
  logic         [    HitCountWidth-1:0]                 lbuf_lost_refused;

  logic         [   NumStagingRows-1:0]                 row_valid_q;
  logic         [   NumStagingRows-1:0]                 row_matched_q;
  logic         [   NumStagingRows-1:0]                 row_discard_q;
  logic         [   NumStagingRows-1:0][  TagWidth-1:0] row_tag_q;
  logic         [   NumStagingRows-1:0][  TagWidth-1:0] row_first_tag;
  logic         [         TagWidth-1:0]                 leaving_first_tag;

  logic         [      NUM_ENTRIES-1:0]                 shadow_valid_q;
  logic         [      NUM_ENTRIES-1:0]                 shadow_valid_d;
  logic         [      NUM_ENTRIES-1:0]                 shadow_triggered_q;
  logic         [      NUM_ENTRIES-1:0]                 shadow_triggered_d;
  logic         [      NUM_ENTRIES-1:0][   TsWidth-1:0] shadow_label_q;
  logic         [      NUM_ENTRIES-1:0][   TsWidth-1:0] shadow_label_d;
  logic         [      NUM_ENTRIES-1:0][  TagWidth-1:0] shadow_tag_q;
  logic         [      NUM_ENTRIES-1:0][  TagWidth-1:0] shadow_tag_d;
  logic         [      NUM_ENTRIES-1:0]                 shadow_early_free;
  logic         [   OccupancyWidth-1:0]                 shadow_occupancy;
  logic         [    NUM_SLOT_ROWS-1:0][OwnerWidth-1:0] slot_owners;

  logic         [         NumItems-1:0]                 item_open;
  logic         [         NumItems-1:0][   TsWidth-1:0] item_label;
  logic                                                 matched_once;
  logic                                                 expiry_in_time;
  logic                                                 expiry_bound;
  logic                                                 slots_owned;
  logic         [    NUM_SLOT_ROWS-1:0][OwnerWidth-1:0] slot_releases;
  logic                                                 slot_single_owner;
  logic                                                 slot_used_union;
  logic                                                 slot_release_once;
  logic                                                 first_tag_kept;
  logic                                                 state_known;
  logic                                                 occupancy_known;
  logic                                                 labels_distinct;
  logic                                                 rows_known;
  logic                                                 entries_known;
  logic                                                 oldest_served;
  logic         [         NumItems-1:0]                 read_item;
  logic         [         NumItems-1:0][   TsWidth-1:0] read_item_label;
  logic         [         NumItems-1:0]                 read_item_first;
  logic         [         NumItems-1:0]                 read_item_row_first;
  logic                                                 read_span_half;
  logic                                                 started_known;
  logic                                                 region_pend;
  logic         [        TAGS_USED-1:0]                 tag_held;
  logic         [        TAGS_USED-1:0]                 tag_triggered;
  logic         [        TAGS_USED-1:0]                 read_done;
  logic         [        TAGS_USED-1:0]                 read_done_q;
  logic                                                 done_empty;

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

  // Grant only a ready region
  grant_ready_m :
  assume property (@(posedge clk_i) !grant_i || (lbuf_ready && read_valid_i));

  // Keep the proof small: ToT and ToA values do not reach the properties, 13 pixels with
  // ToA still fill four slot rows, and two tags show a wrong tag being drained
  assign value = '0;
  assign phase = '0;
  assign edge_used = edge_i & RegionPixels'((1 << PIXELS_USED) - 1) & {RegionPixels{!periph_rst_i}};

  always_comb begin
    trig_used = trig_i;
    trig_used.tag = trig_i.tag & TagWidth'(TAGS_USED - 1);
  end

  assign read_tag_used = read_tag_i & TagWidth'(TAGS_USED - 1);

  assign window = TsWidth'(latency) + TsWidth'(TrigDelayK - RegionWindowDelay);

  // Buffers under test
  jr_region_staging u_staging (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .periph_rst_i             (periph_rst_i),
      .bcast_ts_i               (ts_q),
      .bcast_trig_i             (trig_used),
      .cfg_tot_mode_i           (tot_mode_i),
      .cfg_tot_knee_i           (tot_knee_i),
      .cfg_toa_enable_i         (toa_enable_i),
      .region_staging_window_i  (window),
      .seg_region_read_valid_i  (read_valid_i),
      .seg_region_read_tag_i    (read_tag_used),
      .tot_staging_edge_i       (edge_used),
      .tot_staging_measuring_i  (measuring_i),
      .tot_staging_value_i      (value),
      .window_staging_toa_i     (phase),
      .staging_tot_mode_o       (staging_tot_mode),
      .staging_tot_knee_o       (staging_tot_knee),
      .staging_lbuf_retire_o    (staging_lbuf_retire),
      .staging_compress_tot_o   (staging_compress_tot),
      .staging_compress_toa_o   (staging_compress_toa),
      .staging_region_pend_o    (staging_pend),
      .staging_lbuf_read_rows_o (staging_read_rows),
      .staging_lbuf_row_labels_o(staging_row_labels),
      .staging_region_busy_o    (staging_busy),
      .staging_region_lost_o    (staging_lost)
  );

  jr_region_compress u_compress (
      .staging_compress_hitmap_i(staging_lbuf_retire.hitmap),
      .staging_compress_layout_i(staging_lbuf_retire.layout),
      .staging_compress_tot_i   (staging_compress_tot),
      .staging_compress_toa_i   (staging_compress_toa),
      .compress_lbuf_slots_o    (compress_slots),
      .compress_lbuf_hits_o     (compress_hits),
      .compress_lbuf_rows_o     (compress_rows)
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
      .compress_lbuf_rows_i      (compress_rows),
      .staging_lbuf_read_rows_i  (staging_read_rows),
      .staging_lbuf_row_labels_i (staging_row_labels),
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

  // ---------------------------------------------------------------------------
  // Shadow of the staging rows: held, and the first trigger that named each

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q   <= '0;
      row_matched_q <= '0;
      row_discard_q <= '0;
      row_tag_q     <= '0;
    end else begin
      for (int unsigned row = 0; row < NumStagingRows; row++) begin
        if (periph_rst_i) begin
          row_valid_q[row]   <= 1'b0;
          row_matched_q[row] <= 1'b0;
        end else if (u_staging.row_allocate[row]) begin
          row_valid_q[row]   <= 1'b1;
          row_matched_q[row] <= 1'b0;
        end else if (u_staging.row_leave[row]) begin
          row_valid_q[row]   <= 1'b0;
          row_matched_q[row] <= 1'b0;
        end else if (u_staging.row_match[row] && !row_matched_q[row]) begin
          row_matched_q[row] <= 1'b1;
          row_discard_q[row] <= trig_used.discard;
          row_tag_q[row]     <= trig_used.tag;
        end
      end
    end
  end

  // Take the tag of the first trigger, which may arrive in the BC the row leaves
  always_comb begin
    leaving_first_tag = '0;
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      row_first_tag[row] = row_matched_q[row] ? row_tag_q[row] : trig_used.tag;
      if (u_staging.row_leave[row]) leaving_first_tag |= row_first_tag[row];
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of each entry from the retire port and the trigger

  always_comb begin
    shadow_valid_d     = shadow_valid_q;
    shadow_triggered_d = shadow_triggered_q;
    shadow_label_d     = shadow_label_q;
    shadow_tag_d       = shadow_tag_q;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (periph_rst_i || u_lbuf.entry_freed[entry]) begin
        shadow_valid_d[entry]     = 1'b0;
        shadow_triggered_d[entry] = 1'b0;
      end else if (u_lbuf.entry_allocate[entry]) begin
        shadow_valid_d[entry]     = 1'b1;
        shadow_triggered_d[entry] = (staging_lbuf_retire.trig == ROW_TRIGGERED);
        shadow_label_d[entry]     = staging_lbuf_retire.label;
        shadow_tag_d[entry]       = leaving_first_tag;
      end else if (u_lbuf.entry_match[entry] && !shadow_triggered_q[entry]) begin
        shadow_triggered_d[entry] = 1'b1;
        shadow_tag_d[entry]       = trig_used.tag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q     <= '0;
      shadow_triggered_q <= '0;
      shadow_label_q     <= '0;
      shadow_tag_q       <= '0;
    end else begin
      shadow_valid_q     <= shadow_valid_d;
      shadow_triggered_q <= shadow_triggered_d;
      shadow_label_q     <= shadow_label_d;
      shadow_tag_q       <= shadow_tag_d;
    end
  end

  // Count entries held after this BC
  always_comb begin
    shadow_occupancy = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      shadow_occupancy += OccupancyWidth'(shadow_valid_d[entry]);
    end
  end

  // Count the owners of each slot row
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      slot_owners[slot] = '0;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        for (int unsigned row = 0; row < EntrySlotRowsMax; row++) begin
          if (u_lbuf.entry_q[entry].state != EntryFree && u_lbuf.entry_q[entry].slot_valid[row]
              && u_lbuf.entry_q[entry].slot[row] == SlotIndexWidth'(slot)) begin
            slot_owners[slot] = slot_owners[slot] + 1'b1;
          end
        end
      end
    end
  end

  // Count the releases of each slot row by the entries freed in this BC
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      slot_releases[slot] = '0;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        for (int unsigned row = 0; row < EntrySlotRowsMax; row++) begin
          if (u_lbuf.entry_freed[entry] && u_lbuf.entry_q[entry].slot_valid[row]
              && u_lbuf.entry_q[entry].slot[row] == SlotIndexWidth'(slot)) begin
            slot_releases[slot] = slot_releases[slot] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks

  // Collect open rows and waiting entries, the only ones a trigger can name
  always_comb begin
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      item_open[row]  = u_staging.row_q[row].valid && (u_staging.row_q[row].trig == ROW_OPEN);
      item_label[row] = u_staging.row_q[row].label;
    end
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      item_open[NumStagingRows+entry]  = (u_lbuf.entry_q[entry].state == EntryWaiting);
      item_label[NumStagingRows+entry] = u_lbuf.entry_q[entry].label;
    end
  end

  always_comb begin
    expiry_bound = 1'b1;
    labels_distinct = 1'b1;
    for (int unsigned item = 0; item < NumItems; item++) begin
      if (item_open[item] && ((TsWidth'(ts_q - item_label[item]) == '0)
          || (TsWidth'(ts_q - item_label[item]) > window + 1'b1))) begin
        expiry_bound = 1'b0;
      end
      for (int unsigned other = item + 1; other < NumItems; other++) begin
        if (item_open[item] && item_open[other] && (item_label[item] == item_label[other])) begin
          labels_distinct = 1'b0;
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
  end

  always_comb begin
    slots_owned = 1'b1;
    slot_single_owner = 1'b1;
    slot_used_union = 1'b1;
    slot_release_once = 1'b1;
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      if (slot_owners[slot] != OwnerWidth'(u_lbuf.slot_used_q[slot])) slots_owned = 1'b0;
      if (slot_owners[slot] > OwnerWidth'(1)) slot_single_owner = 1'b0;
      if ((slot_owners[slot] != '0) != u_lbuf.slot_used_q[slot]) slot_used_union = 1'b0;
      if ((slot_releases[slot] > OwnerWidth'(1))
          || ((slot_releases[slot] != '0) != u_lbuf.slot_released[slot])) begin
        slot_release_once = 1'b0;
      end
    end
  end

  // Compare tags of triggered entries, a triggered leaving row and the beat with the shadow
  always_comb begin
    first_tag_kept = 1'b1;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if ((u_lbuf.entry_q[entry].state == EntryTriggered)
          && (u_lbuf.entry_q[entry].tag != shadow_tag_q[entry])) begin
        first_tag_kept = 1'b0;
      end
    end
    if (staging_lbuf_retire.valid && (staging_lbuf_retire.trig == ROW_TRIGGERED)
        && (staging_lbuf_retire.tag != leaving_first_tag)) begin
      first_tag_kept = 1'b0;
    end
    if (lbuf_ready && (lbuf_beat.tag != read_tag_used)) first_tag_kept = 1'b0;
  end

  // Compare entry states with the shadow
  always_comb begin
    state_known = ((shadow_triggered_q & ~shadow_valid_q) == '0);
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if ((u_lbuf.entry_q[entry].state == EntryUnused)
          || ((u_lbuf.entry_q[entry].state == EntryFree) == shadow_valid_q[entry])
          || ((u_lbuf.entry_q[entry].state == EntryTriggered) != shadow_triggered_q[entry])) begin
        state_known = 1'b0;
      end
    end
  end

  assign occupancy_known = (lbuf_occupancy == shadow_occupancy)
      && (32'(lbuf_occupancy) <= NUM_ENTRIES);

  // Relate each staging row to its shadow, and keep the row order strict
  always_comb begin
    rows_known = 1'b1;
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      if (u_staging.row_q[row].valid != row_valid_q[row]) rows_known = 1'b0;
      if (!row_valid_q[row] && (u_staging.row_q[row] != '0)) rows_known = 1'b0;
      case (u_staging.row_q[row].trig)
        ROW_OPEN, ROW_EXPIRED: if (row_matched_q[row]) rows_known = 1'b0;
        ROW_TRIGGERED:
        if (!row_matched_q[row] || row_discard_q[row]
            || (u_staging.row_q[row].tag != row_tag_q[row])) begin
          rows_known = 1'b0;
        end
        default: if (!row_matched_q[row] || !row_discard_q[row]) rows_known = 1'b0;
      endcase
      for (int unsigned other = 0; other < NumStagingRows; other++) begin
        if (other != row && row_valid_q[row] && row_valid_q[other]
            && (u_staging.row_older_q[row][other] == u_staging.row_older_q[other][row])) begin
          rows_known = 1'b0;
        end
      end
    end
  end

  // Relate each entry to its shadow label, and keep free entries clear
  always_comb begin
    entries_known = 1'b1;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (shadow_valid_q[entry] && (u_lbuf.entry_q[entry].label != shadow_label_q[entry])) begin
        entries_known = 1'b0;
      end
      if (!shadow_valid_q[entry] && (u_lbuf.entry_q[entry] != '0)) entries_known = 1'b0;
    end
  end

  // Collect the rows and entries of the read tag. An item comes first when no other one lies
  // in the half span before it, and the order is defined when one item comes first.
  always_comb begin
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      read_item[row] = staging_read_rows[row];
      read_item_label[row] = u_staging.row_q[row].label;
    end
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      read_item[NumStagingRows+entry] = u_lbuf.entry_read[entry];
      read_item_label[NumStagingRows+entry] = u_lbuf.entry_q[entry].label;
    end
    read_span_half = 1'b0;
    for (int unsigned item = 0; item < NumItems; item++) begin
      read_item_first[item] = read_item[item];
      read_item_row_first[item] = read_item[item];
      for (int unsigned other = 0; other < NumItems; other++) begin
        if (read_item[other] && TsWidth'(read_item_label[other] - read_item_label[item])
            >= TsWidth'(1 << (TsWidth - 1))) begin
          read_item_first[item] = 1'b0;
        end
        if (read_item[other] && (other >= NumStagingRows)
            && (TsWidth'(read_item_label[other] - read_item_label[item]) == '0
            || TsWidth'(read_item_label[other] - read_item_label[item])
            >= TsWidth'(1 << (TsWidth - 1)))) begin
          read_item_row_first[item] = 1'b0;
        end
      end
      read_span_half |= read_item_first[item];
    end
  end

  // Serve the earliest entry of the read tag, never before an earlier row of the tag, and
  // finish a started entry first
  always_comb begin
    oldest_served = (lbuf_ready == (u_lbuf.entry_select != '0));
    started_known = 1'b1;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (u_lbuf.entry_read[entry] && u_lbuf.entry_started[entry]
          && !u_lbuf.entry_select[entry]) begin
        oldest_served = 1'b0;
      end
      if (u_lbuf.entry_select[entry] && !u_lbuf.entry_started[entry] && read_span_half
          && !read_item_first[NumStagingRows+entry]) begin
        oldest_served = 1'b0;
      end
      if (u_lbuf.entry_read[entry] && (u_lbuf.entry_select == '0) && read_span_half
          && ((read_item_row_first & NumItems'((1 << NumStagingRows) - 1)) == '0)) begin
        oldest_served = 1'b0;
      end
      if (u_lbuf.entry_read[entry] && (u_lbuf.entry_select == '0)) begin
        oldest_served = oldest_served && (staging_read_rows != '0);
      end

      // A started entry is triggered, holds the slot row of its next beat, and is the only
      // started one of its tag
      if (u_lbuf.entry_started[entry]) begin
        if ((u_lbuf.entry_q[entry].state != EntryTriggered)
            || !u_lbuf.entry_q[entry].slot_valid[u_lbuf.entry_q[entry].beat]) begin
          started_known = 1'b0;
        end
        for (int unsigned other = 0; other < NUM_ENTRIES; other++) begin
          if ((other != entry) && u_lbuf.entry_started[other]
              && (u_lbuf.entry_q[other].tag == u_lbuf.entry_q[entry].tag)) begin
            started_known = 1'b0;
          end
        end
      end

      // Slot rows of an entry are valid from the first
      for (int unsigned row = 1; row < EntrySlotRowsMax; row++) begin
        if (u_lbuf.entry_q[entry].slot_valid[row] && !u_lbuf.entry_q[entry].slot_valid[row-1]) begin
          started_known = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of the region's read of a tag

  // Form the pend line as jr_pix_region does
  assign region_pend = !periph_rst_i && (staging_pend || lbuf_ready);

  // Collect the tags of triggered rows and entries, and of this BC's trigger
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS_USED; tag++) begin
      tag_held[tag] = 1'b0;
      for (int unsigned row = 0; row < NumStagingRows; row++) begin
        tag_held[tag] |= u_staging.row_q[row].valid
            && (u_staging.row_q[row].trig == ROW_TRIGGERED)
            && (u_staging.row_q[row].tag == TagWidth'(tag));
      end
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        tag_held[tag] |= (u_lbuf.entry_q[entry].state == EntryTriggered)
            && (u_lbuf.entry_q[entry].tag == TagWidth'(tag));
      end
      tag_triggered[tag] = trig_used.valid && !trig_used.discard
          && (trig_used.tag == TagWidth'(tag));
      read_done[tag] = read_valid_i && !periph_rst_i && (read_tag_used == TagWidth'(tag))
          && !region_pend;
    end
  end

  // Mark a tag done in a BC in which the segment reads it and the region does not pend, and
  // keep the mark until a trigger of the tag reaches the region
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q <= '0;
    end else begin
      read_done_q <= (read_done_q | read_done) & ~tag_triggered;
    end
  end

  assign done_empty = ((read_done_q | read_done) & tag_held) == '0;

  assign match_vector = {u_staging.row_match, u_lbuf.entry_match};
  assign matched_once = (match_vector & (match_vector - 1'b1)) == '0;
  assign expiry_in_time = (shadow_early_free == '0);

  // Each trigger names at most one row or entry
  matched_once_f :
  assert property (@(posedge clk_i) !rst_ni || matched_once);

  // No untriggered entry is freed before its trigger window has passed
  expiry_in_time_f :
  assert property (@(posedge clk_i) !rst_ni || expiry_in_time);

  // No open row or waiting entry is kept past the BC after its window
  expiry_bound_f :
  assert property (@(posedge clk_i) !rst_ni || expiry_bound);

  // Every slot row in use belongs to exactly one entry
  slots_owned_f :
  assert property (@(posedge clk_i) !rst_ni || slots_owned);

  // No slot row is held by two entries
  slot_single_owner_f :
  assert property (@(posedge clk_i) !rst_ni || slot_single_owner);

  // The slot rows in use are exactly the rows of the held entries
  slot_used_union_f :
  assert property (@(posedge clk_i) !rst_ni || slot_used_union);

  // A freed entry releases each of its slot rows once, and no other row is released
  slot_release_once_f :
  assert property (@(posedge clk_i) !rst_ni || slot_release_once);

  // A triggered row or entry keeps the tag of its first trigger, and a beat carries the read tag
  first_tag_kept_f :
  assert property (@(posedge clk_i) !rst_ni || first_tag_kept);

  // An entry is free, waiting or triggered as the shadow has it, never free and triggered
  state_known_f :
  assert property (@(posedge clk_i) !rst_ni || state_known);

  // The occupancy counts the entries held after this BC, at most the entry count
  occupancy_known_f :
  assert property (@(posedge clk_i) !rst_ni || occupancy_known);

  // A beat comes from the earliest entry of the read tag
  oldest_served_f :
  assert property (@(posedge clk_i) !rst_ni || oldest_served);

  // A region done with the read of a tag holds no triggered row or entry of it until the tag
  // is triggered again
  done_empty_f :
  assert property (@(posedge clk_i) !rst_ni || done_empty);

  // Invariants that make the proof inductive
  labels_distinct_f :
  assert property (@(posedge clk_i) !rst_ni || labels_distinct);

  started_known_f :
  assert property (@(posedge clk_i) !rst_ni || started_known);

  rows_known_f :
  assert property (@(posedge clk_i) !rst_ni || rows_known);

  entries_known_f :
  assert property (@(posedge clk_i) !rst_ni || entries_known);

  // ---------------------------------------------------------------------------
  // Read order without the priority of a started entry

  // The system keeps a tag's windows within one frame, triggered in window order, and sends no
  // trigger of a tag to the regions while their segment reads it. The segment keeps its read tag
  // until no region pends. Under these rules a started entry already comes first in its tag, so
  // the priority that the read order gives it never decides.
  if (ORDER_RULES) begin : g_order

    logic [TAGS_USED-1:0]               tag_open_q;
    logic [TAGS_USED-1:0][ TsWidth-1:0] tag_first_q;
    logic [TAGS_USED-1:0][ TsWidth-1:0] tag_last_q;
    logic                               read_kept_q;
    logic [ TagWidth-1:0]               read_kept_tag_q;
    logic                               trigger_tagged;
    logic                               trigger_in_order;
    logic                               read_kept;
    logic                               started_earliest;
    logic                               tag_span_known;
    logic                               started_read;
    logic [ NumItems-1:0]               item_triggered;
    logic [ NumItems-1:0][TagWidth-1:0] item_tag;
    logic [ NumItems-1:0][ TsWidth-1:0] item_place;

    assign trigger_tagged = trig_used.valid && !trig_used.discard && !periph_rst_i;

    // Follow each tag from its first trigger until the region is done with its read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_open_q  <= '0;
        tag_first_q <= '0;
        tag_last_q  <= '0;
      end else begin
        for (int unsigned tag = 0; tag < TAGS_USED; tag++) begin
          if (periph_rst_i || read_done[tag]) begin
            tag_open_q[tag] <= 1'b0;
          end else if (trigger_tagged && (trig_used.tag == TagWidth'(tag))) begin
            tag_open_q[tag] <= 1'b1;
            tag_last_q[tag] <= trig_used.label;
            if (!tag_open_q[tag]) tag_first_q[tag] <= trig_used.label;
          end
        end
      end
    end

    // Keep the read of the segment while the region pends
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_kept_q <= 1'b0;
        read_kept_tag_q <= '0;
      end else begin
        read_kept_q <= read_valid_i && !periph_rst_i && region_pend;
        read_kept_tag_q <= read_tag_used;
      end
    end

    assign read_kept = !read_kept_q || (read_valid_i && (read_tag_used == read_kept_tag_q));

    // Take a trigger of a tag only outside its read, after the last window of the tag and within
    // half the timestamp span of its first
    always_comb begin
      trigger_in_order = 1'b1;
      for (int unsigned tag = 0; tag < TAGS_USED; tag++) begin
        if (trigger_tagged && (trig_used.tag == TagWidth'(tag))) begin
          if (read_valid_i && (read_tag_used == TagWidth'(tag))) trigger_in_order = 1'b0;
          if (tag_open_q[tag] && ((TsWidth'(trig_used.label - tag_first_q[tag])
              <= TsWidth'(tag_last_q[tag] - tag_first_q[tag]))
              || TsWidth'(trig_used.label - tag_first_q[tag]) >= TsWidth'(1 << (TsWidth - 1))))
          begin
            trigger_in_order = 1'b0;
          end
        end
      end
    end

    read_kept_m :
    assume property (@(posedge clk_i) !rst_ni || read_kept);

    trigger_in_order_m :
    assume property (@(posedge clk_i) !rst_ni || trigger_in_order);

    // Collect the triggered rows and entries with their tags and window places
    always_comb begin
      for (int unsigned row = 0; row < NumStagingRows; row++) begin
        item_triggered[row] = u_staging.row_q[row].valid
            && (u_staging.row_q[row].trig == ROW_TRIGGERED);
        item_tag[row] = u_staging.row_q[row].tag;
        item_place[row] = u_staging.row_q[row].label;
      end
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        item_triggered[NumStagingRows+entry] = (u_lbuf.entry_q[entry].state == EntryTriggered);
        item_tag[NumStagingRows+entry] = u_lbuf.entry_q[entry].tag;
        item_place[NumStagingRows+entry] = u_lbuf.entry_q[entry].label;
      end
    end

    // Every other row and entry of a started entry's tag lies within half the span after it
    always_comb begin
      started_earliest = 1'b1;
      started_read  = 1'b1;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (u_lbuf.entry_started[entry]) begin
          if (!read_valid_i || (read_tag_used != u_lbuf.entry_q[entry].tag)) started_read = 1'b0;
          for (int unsigned item = 0; item < NumItems; item++) begin
            if ((item != NumStagingRows + entry) && item_triggered[item]
                && (item_tag[item] == u_lbuf.entry_q[entry].tag)
                && ((TsWidth'(item_place[item] - u_lbuf.entry_q[entry].label) == '0)
                || (TsWidth'(item_place[item] - u_lbuf.entry_q[entry].label)
                >= TsWidth'(1 << (TsWidth - 1))))) begin
              started_earliest = 1'b0;
            end
          end
        end
      end
    end

    // Every triggered row and entry of a tag lies between its first and last trigger, which lie
    // within half the span, and no two of them share a window
    always_comb begin
      tag_span_known = 1'b1;
      for (int unsigned tag = 0; tag < TAGS_USED; tag++) begin
        if (TsWidth'(tag_last_q[tag] - tag_first_q[tag]) >= TsWidth'(1 << (TsWidth - 1))) begin
          tag_span_known = 1'b0;
        end
      end
      for (int unsigned item = 0; item < NumItems; item++) begin
        if (item_triggered[item]) begin
          if ((32'(item_tag[item]) >= TAGS_USED) || !tag_open_q[item_tag[item]]
              || (TsWidth'(item_place[item] - tag_first_q[item_tag[item]])
              > TsWidth'(tag_last_q[item_tag[item]] - tag_first_q[item_tag[item]]))) begin
            tag_span_known = 1'b0;
          end
          for (int unsigned other = item + 1; other < NumItems; other++) begin
            if (item_triggered[other] && (item_tag[other] == item_tag[item])
                && (item_place[other] == item_place[item])) begin
              tag_span_known = 1'b0;
            end
          end
        end
      end
    end

    // A started entry comes first in its tag
    started_earliest_f :
    assert property (@(posedge clk_i) !rst_ni || started_earliest);

    // Invariants that make the proof inductive
    tag_span_known_f :
    assert property (@(posedge clk_i) !rst_ni || tag_span_known);

    started_read_f :
    assert property (@(posedge clk_i) !rst_ni || started_read);

  end

  // Reach an expiry and a match in the bound
  expired_c :
  cover property (@(posedge clk_i) rst_ni && (u_lbuf.entry_freed != '0) && (u_lbuf.entry_match == '0)
      && !periph_rst_i && (u_lbuf.entry_drained == '0));

  // Reach the last beat of a four-row entry
  four_beats_c :
  cover property (@(posedge clk_i) rst_ni && grant_i && !periph_rst_i
      && (lbuf_beat.index == BeatIndexWidth'(EntrySlotRowsMax - 1)));

  // Reach a row dropped for want of slot rows while every slot row is held
  pool_full_c :
  cover property (@(posedge clk_i) rst_ni && !periph_rst_i && (u_lbuf.slot_used_q == '1)
      && u_lbuf.entry_available && (lbuf_lost_buffer != '0));

endmodule
