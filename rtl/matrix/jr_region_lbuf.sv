// Region latency buffer

module jr_region_lbuf
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
#(
    parameter  int unsigned NUM_ENTRIES    = DefaultNumEntries,
    parameter  int unsigned NUM_SLOT_ROWS  = DefaultNumSlotRows,
    localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           periph_rst_i,
    input  logic         [       TsWidth-1:0]              bcast_ts_i,
    input  region_trig_t                                   bcast_trig_i,
    input  logic         [       TsWidth-1:0]              region_lbuf_window_i,
    input  row_retire_t                                    staging_lbuf_retire_i,
    input  slot_pair_t                                     compress_lbuf_slots_i,
    input  logic         [ HitCountWidth-1:0]              compress_lbuf_hits_i,
    input  logic                                           compress_lbuf_two_rows_i,
    input  logic         [NumStagingRows-1:0]              staging_lbuf_read_rows_i,
    input  logic         [NumStagingRows-1:0][TsWidth-1:0] staging_lbuf_row_labels_i,
    input  logic                                           seg_region_read_valid_i,
    input  logic         [      TagWidth-1:0]              seg_region_read_tag_i,
    input  logic                                           seg_region_grant_i,
    output logic                                           lbuf_region_ready_o,
    output col_beat_t                                      lbuf_region_beat_o,
    output logic                                           lbuf_region_busy_o,
    output logic         [OccupancyWidth-1:0]              lbuf_region_occupancy_o,
    output logic         [ HitCountWidth-1:0]              lbuf_region_written_o,
    output logic         [ HitCountWidth-1:0]              lbuf_region_lost_buffer_o,
    output logic         [ HitCountWidth-1:0]              lbuf_region_lost_refused_o
);

  localparam int unsigned SlotIndexWidth = (NUM_SLOT_ROWS > 1) ? $clog2(NUM_SLOT_ROWS) : 1;
  localparam int unsigned EntryIndexWidth = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam int unsigned RefusedSumWidth = HitCountWidth + 1;
  localparam int unsigned NumCandidates = NUM_ENTRIES + NumStagingRows;
  localparam int unsigned ReadKeyWidth = TsWidth + 2;
  localparam logic [TsWidth-1:0] OffsetSign = TsWidth'(1) << (TsWidth - 1);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_WAITING,
    ENTRY_TRIGGERED
  } entry_state_e;

  typedef struct packed {
    entry_state_e                   state;
    logic [TagWidth-1:0]            tag;
    logic [TsWidth-1:0]             label;
    logic [RegionPixels-1:0]        hitmap;
    logic [1:0]                     slot_valid;
    logic [1:0][SlotIndexWidth-1:0] slot;
    logic                           second;
  } entry_t;

  typedef logic [SlotsPerRow-1:0][TotWidth-1:0] slot_row_t;

  entry_t    [    NUM_ENTRIES-1:0]                   entry_q;
  entry_t    [    NUM_ENTRIES-1:0]                   entry_d;
  logic      [    NUM_ENTRIES-1:0]                   entry_enable;
  logic      [    NUM_ENTRIES-1:0]                   entry_match;
  logic      [    NUM_ENTRIES-1:0]                   entry_refused;
  logic      [    NUM_ENTRIES-1:0]                   entry_expired;
  logic      [    NUM_ENTRIES-1:0]                   entry_read;
  logic      [    NUM_ENTRIES-1:0]                   entry_drained;
  logic      [    NUM_ENTRIES-1:0]                   entry_freed;
  logic      [    NUM_ENTRIES-1:0]                   entry_allocate;
  logic      [    NUM_ENTRIES-1:0][     TsWidth-1:0] entry_age;
  logic      [    NUM_ENTRIES-1:0]                   entry_triggered;
  logic      [    NUM_ENTRIES-1:0][    TagWidth-1:0] entry_tag;
  logic      [    NUM_ENTRIES-1:0]                   entry_second;
  logic      [    NUM_ENTRIES-1:0]                   entry_select;
  logic      [  NumCandidates-1:0]                   candidate_valid;
  logic      [  NumCandidates-1:0][ReadKeyWidth-1:0] candidate_key;
  logic      [  NumCandidates-1:0]                   candidate_earliest;
  logic      [        TsWidth-1:0]                   read_reference;
  logic      [        TsWidth-1:0]                   read_pivot;
  logic      [   ReadKeyWidth-1:0]                   key_bit_low;
  logic      [    NUM_ENTRIES-1:0]                   entry_earliest;
  logic      [   RegionPixels-1:0]                   refused_hitmap;
  logic                                              entry_available;
  logic      [EntryIndexWidth-1:0]                   entry_index;

  logic      [  NUM_SLOT_ROWS-1:0]                   slot_used_q;
  logic      [  NUM_SLOT_ROWS-1:0]                   slot_used_d;
  logic                                              slot_used_enable;
  logic      [  NUM_SLOT_ROWS-1:0]                   slot_released;
  slot_row_t [  NUM_SLOT_ROWS-1:0]                   slot_data_q;
  logic      [  NUM_SLOT_ROWS-1:0]                   slot_write;
  logic      [  NUM_SLOT_ROWS-1:0]                   slot_write_second;
  logic                                              slot_first_available;
  logic                                              slot_second_available;
  logic      [ SlotIndexWidth-1:0]                   slot_first_index;
  logic      [ SlotIndexWidth-1:0]                   slot_second_index;

  logic                                              retire_write;
  logic                                              retire_stored;
  logic                                              retire_room;
  entry_t                                            read_entry;
  logic      [ SlotIndexWidth-1:0]                   read_slot;
  logic      [RefusedSumWidth-1:0]                   refused_sum;

  // Match the trigger, then expire what stays waiting
  always_comb begin
    refused_hitmap = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      entry_match[entry] = bcast_trig_i.valid && (entry_q[entry].state == ENTRY_WAITING)
          && (entry_q[entry].label == bcast_trig_i.label);
      entry_refused[entry] = entry_match[entry] && bcast_trig_i.discard;
      entry_age[entry] = bcast_ts_i - entry_q[entry].label;
      entry_expired[entry] = (entry_q[entry].state == ENTRY_WAITING) && !entry_match[entry]
          && (entry_age[entry] > region_lbuf_window_i);
      if (entry_refused[entry]) begin
        refused_hitmap |= entry_q[entry].hitmap;
      end
    end
  end

  // Find the triggered entries of the read tag
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      entry_triggered[entry] = (entry_q[entry].state == ENTRY_TRIGGERED);
      entry_tag[entry] = entry_q[entry].tag;
      entry_second[entry] = entry_q[entry].second;
      entry_read[entry] = seg_region_read_valid_i && !periph_rst_i && entry_triggered[entry]
          && (entry_tag[entry] == seg_region_read_tag_i);
    end
  end

  // Take the label of the lowest read entry as the reference
  always_comb begin
    read_reference = '0;
    for (int unsigned entry = NUM_ENTRIES; entry > 0; entry--) begin
      if (entry_read[entry-1]) begin
        read_reference = entry_q[entry-1].label;
      end
    end
  end

  // Rank the entries and staging rows of the read tag by their label offset from the
  // reference, modulo 2,048, which stays exact however long the read waits because the
  // windows of one tag lie within one frame. The pivot lies half the span before the
  // reference, and a label below it comes after every label at or above it, so the key
  // needs a comparison, not a subtraction, on the late path from the read tag. A half-sent
  // entry ranks first, so that its second beat follows before any other entry.
  assign read_pivot = read_reference ^ OffsetSign;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      candidate_valid[entry] = entry_read[entry];
      candidate_key[entry] = {
        !entry_second[entry], entry_q[entry].label < read_pivot, entry_q[entry].label
      };
    end
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      candidate_valid[NUM_ENTRIES+row] = staging_lbuf_read_rows_i[row];
      candidate_key[NUM_ENTRIES+row] = {
        1'b1, staging_lbuf_row_labels_i[row] < read_pivot, staging_lbuf_row_labels_i[row]
      };
    end
  end

  // Keep the candidates of smallest key, one key bit at a time from the top
  always_comb begin
    candidate_earliest = candidate_valid;
    for (int key_bit = ReadKeyWidth - 1; key_bit >= 0; key_bit--) begin
      key_bit_low[key_bit] = 1'b0;
      for (int unsigned candidate = 0; candidate < NumCandidates; candidate++) begin
        key_bit_low[key_bit] |= candidate_earliest[candidate] && !candidate_key[candidate][key_bit];
      end
      for (int unsigned candidate = 0; candidate < NumCandidates; candidate++) begin
        if (key_bit_low[key_bit] && candidate_key[candidate][key_bit]) begin
          candidate_earliest[candidate] = 1'b0;
        end
      end
    end
  end

  // Serve the earliest entry unless a staging row of the tag is earlier; the lowest index
  // breaks a tie
  assign entry_earliest = candidate_earliest[NUM_ENTRIES-1:0];
  assign entry_select   = entry_earliest & (~entry_earliest + 1'b1);

  always_comb begin
    read_entry = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (entry_select[entry]) begin
        read_entry |= entry_q[entry];
      end
      entry_drained[entry] = entry_select[entry] && seg_region_grant_i
          && !(entry_q[entry].slot_valid[1] && !entry_second[entry]);
      entry_freed[entry] = entry_refused[entry] || entry_expired[entry] || entry_drained[entry];
    end
  end

  // Send the next beat of that entry
  assign read_slot = read_entry.second ? read_entry.slot[1] : read_entry.slot[0];

  always_comb begin
    lbuf_region_beat_o = '0;
    lbuf_region_beat_o.second = read_entry.second;
    lbuf_region_beat_o.binary = !read_entry.slot_valid[0];
    lbuf_region_beat_o.tag = read_entry.tag;
    lbuf_region_beat_o.ts = read_entry.label[BeatTsWidth-1:0];
    lbuf_region_beat_o.hitmap = read_entry.hitmap;
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      if (read_entry.slot_valid[0] && (read_slot == SlotIndexWidth'(slot))) begin
        lbuf_region_beat_o.tot = slot_data_q[slot];
      end
    end
  end

  assign lbuf_region_ready_o = |entry_select;

  // Find the lowest free entry and the two lowest free slot rows
  always_comb begin
    entry_available = 1'b0;
    entry_index = '0;
    for (int unsigned entry = NUM_ENTRIES; entry > 0; entry--) begin
      if (entry_q[entry-1].state == ENTRY_FREE) begin
        entry_available = 1'b1;
        entry_index = EntryIndexWidth'(entry - 1);
      end
    end
  end

  always_comb begin
    slot_first_available = 1'b0;
    slot_first_index = '0;
    for (int unsigned slot = NUM_SLOT_ROWS; slot > 0; slot--) begin
      if (!slot_used_q[slot-1]) begin
        slot_first_available = 1'b1;
        slot_first_index = SlotIndexWidth'(slot - 1);
      end
    end
    slot_second_available = 1'b0;
    slot_second_index = '0;
    for (int unsigned slot = NUM_SLOT_ROWS; slot > 0; slot--) begin
      if (!slot_used_q[slot-1] && (SlotIndexWidth'(slot - 1) != slot_first_index)) begin
        slot_second_available = 1'b1;
        slot_second_index = SlotIndexWidth'(slot - 1);
      end
    end
  end

  // Write the leaving row, or drop it whole
  assign retire_write = staging_lbuf_retire_i.valid && !periph_rst_i
      && ((staging_lbuf_retire_i.trig == ROW_OPEN) || (staging_lbuf_retire_i.trig == ROW_TRIGGERED));
  assign retire_room = entry_available && (staging_lbuf_retire_i.binary
      || (slot_first_available && (!compress_lbuf_two_rows_i || slot_second_available)));
  assign retire_stored = retire_write && retire_room;

  always_comb begin
    entry_allocate = '0;
    if (retire_stored) begin
      entry_allocate[entry_index] = 1'b1;
    end
  end

  always_comb begin
    slot_write = '0;
    slot_write_second = '0;
    if (retire_stored && !staging_lbuf_retire_i.binary) begin
      slot_write[slot_first_index] = 1'b1;
      if (compress_lbuf_two_rows_i) begin
        slot_write_second[slot_second_index] = 1'b1;
      end
    end
  end

  // Next entry state
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      entry_d[entry] = entry_q[entry];
      entry_enable[entry] = (entry_q[entry].state != ENTRY_FREE) || entry_allocate[entry];
      if (periph_rst_i || entry_freed[entry]) begin
        entry_d[entry] = '0;
      end else if (entry_allocate[entry]) begin
        entry_d[entry].state = (staging_lbuf_retire_i.trig == ROW_TRIGGERED) ? ENTRY_TRIGGERED
            : ENTRY_WAITING;
        entry_d[entry].tag = staging_lbuf_retire_i.tag;
        entry_d[entry].label = staging_lbuf_retire_i.label;
        entry_d[entry].hitmap = staging_lbuf_retire_i.hitmap;
        entry_d[entry].slot_valid = {
          compress_lbuf_two_rows_i && !staging_lbuf_retire_i.binary, !staging_lbuf_retire_i.binary
        };
        entry_d[entry].slot = {slot_second_index, slot_first_index};
        entry_d[entry].second = 1'b0;
      end else if (entry_match[entry]) begin
        entry_d[entry].state = ENTRY_TRIGGERED;
        entry_d[entry].tag   = bcast_trig_i.tag;
      end else if (entry_select[entry] && seg_region_grant_i) begin
        entry_d[entry].second = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (entry_enable[entry]) begin
          entry_q[entry] <= entry_d[entry];
        end
      end
    end
  end

  // Release the slot rows of freed entries
  always_comb begin
    slot_released = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (entry_freed[entry] && entry_q[entry].slot_valid[half]) begin
          slot_released[entry_q[entry].slot[half]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (periph_rst_i) begin
      slot_used_d = '0;
    end else begin
      slot_used_d = (slot_used_q & ~slot_released) | slot_write | slot_write_second;
    end
    slot_used_enable = periph_rst_i || (slot_released != '0) || retire_stored;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q <= '0;
    end else if (slot_used_enable) begin
      slot_used_q <= slot_used_d;
    end
  end

  // Slot rows hold data only, written before any read
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      if (slot_write[slot]) begin
        slot_data_q[slot] <= compress_lbuf_slots_i[0];
      end else if (slot_write_second[slot]) begin
        slot_data_q[slot] <= compress_lbuf_slots_i[1];
      end
    end
  end

  // Count this BC's outcomes
  assign lbuf_region_written_o = retire_stored ? compress_lbuf_hits_i : '0;
  assign lbuf_region_lost_buffer_o = (retire_write && !retire_room) ? compress_lbuf_hits_i : '0;

  // An entry and a leaving row can both be refused in one BC. Their sum still
  // fits, because a row in staging that old holds a pixel still measuring, and
  // that pixel cannot be in the entry.
  always_comb begin
    refused_sum = '0;
    if (!periph_rst_i) begin
      refused_sum = RefusedSumWidth'(hit_count(refused_hitmap));
      if (staging_lbuf_retire_i.valid && (staging_lbuf_retire_i.trig == ROW_REFUSED)) begin
        refused_sum = refused_sum + RefusedSumWidth'(compress_lbuf_hits_i);
      end
    end
  end

  assign lbuf_region_lost_refused_o = HitCountWidth'(refused_sum);

  // Occupancy after this BC's steps
  always_comb begin
    lbuf_region_occupancy_o = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      lbuf_region_occupancy_o += OccupancyWidth'(entry_d[entry].state != ENTRY_FREE);
    end
  end

  always_comb begin
    lbuf_region_busy_o = 1'b0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      lbuf_region_busy_o |= (entry_q[entry].state != ENTRY_FREE);
    end
  end

endmodule
