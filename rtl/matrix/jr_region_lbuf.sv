// Region latency buffer

module jr_region_lbuf
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
#(
    parameter  int unsigned NUM_ENTRIES    = DefaultNumEntries,
    parameter  int unsigned NUM_SLOT_ROWS  = DefaultNumSlotRows,
    localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              periph_rst_i,
    input  logic         [          TsWidth-1:0]              bcast_ts_i,
    input  region_trig_t                                      bcast_trig_i,
    input  logic         [          TsWidth-1:0]              region_lbuf_window_i,
    input  row_retire_t                                       staging_lbuf_retire_i,
    input  entry_slots_t                                      compress_lbuf_slots_i,
    input  logic         [    HitCountWidth-1:0]              compress_lbuf_hits_i,
    input  logic         [SlotRowCountWidth-1:0]              compress_lbuf_rows_i,
    input  logic         [   NumStagingRows-1:0]              staging_lbuf_read_rows_i,
    input  logic         [   NumStagingRows-1:0][TsWidth-1:0] staging_lbuf_row_labels_i,
    input  logic                                              seg_region_read_valid_i,
    input  logic         [         TagWidth-1:0]              seg_region_read_tag_i,
    input  logic                                              seg_region_grant_i,
    output logic                                              lbuf_region_ready_o,
    output col_beat_t                                         lbuf_region_beat_o,
    output logic                                              lbuf_region_busy_o,
    output logic         [   OccupancyWidth-1:0]              lbuf_region_occupancy_o,
    output logic         [    HitCountWidth-1:0]              lbuf_region_written_o,
    output logic         [    HitCountWidth-1:0]              lbuf_region_lost_buffer_o,
    output logic         [    HitCountWidth-1:0]              lbuf_region_lost_refused_o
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

  // An entry's slot rows are valid from the first, and beat counts the beats already sent
  typedef struct packed {
    entry_state_e                                    state;
    logic [TagWidth-1:0]                             tag;
    logic [TsWidth-1:0]                              label;
    logic [RegionPixels-1:0]                         hitmap;
    slot_layout_t                                    layout;
    logic [EntrySlotRowsMax-1:0]                     slot_valid;
    logic [EntrySlotRowsMax-1:0][SlotIndexWidth-1:0] slot;
    logic [BeatIndexWidth-1:0]                       beat;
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
  logic      [    NUM_ENTRIES-1:0]                   entry_held;
  logic      [    NUM_ENTRIES-1:0]                   entry_started;
  logic      [    NUM_ENTRIES-1:0]                   entry_more;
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
  logic      [  NUM_SLOT_ROWS-1:0]                   slot_take;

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
      entry_held[entry] = (entry_q[entry].state != ENTRY_FREE);
      entry_triggered[entry] = (entry_q[entry].state == ENTRY_TRIGGERED);
      entry_tag[entry] = entry_q[entry].tag;
      entry_read[entry] = seg_region_read_valid_i && !periph_rst_i && entry_triggered[entry]
          && (entry_tag[entry] == seg_region_read_tag_i);
    end
  end

  logic [      NUM_ENTRIES-1:0][ EntrySlotRowsMax-1:0]                     entry_slot_valid;
  logic [      NUM_ENTRIES-1:0][ EntrySlotRowsMax-1:0][SlotIndexWidth-1:0] entry_slot;
  logic [      NUM_ENTRIES-1:0][   BeatIndexWidth-1:0]                     entry_beat;
  logic [    NUM_SLOT_ROWS-1:0][SlotRowCountWidth-1:0]                     slot_free_rank;
  logic [SlotRowCountWidth-1:0]                                            slot_free_count;
  logic [ EntrySlotRowsMax-1:0][   SlotIndexWidth-1:0]                     slot_pointer;
  logic [ EntrySlotRowsMax-1:0]                                            slot_pointer_valid;

  // Track the beats of each entry: an entry with beats sent has started, and it has more to
  // send while the slot row after its current beat is valid
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      entry_slot_valid[entry] = entry_q[entry].slot_valid;
      entry_slot[entry] = entry_q[entry].slot;
      entry_beat[entry] = entry_q[entry].beat;
      entry_started[entry] = (entry_beat[entry] != '0);
      entry_more[entry] = 1'b0;
      for (int unsigned row = 1; row < EntrySlotRowsMax; row++) begin
        if (entry_beat[entry] == BeatIndexWidth'(row - 1)) begin
          entry_more[entry] = entry_slot_valid[entry][row];
        end
      end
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
  // needs a comparison, not a subtraction, on the late path from the read tag. A started
  // entry ranks first, so that its remaining beats follow before any other entry.
  assign read_pivot = read_reference ^ OffsetSign;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      candidate_valid[entry] = entry_read[entry];
      candidate_key[entry] = {
        !entry_started[entry], entry_q[entry].label < read_pivot, entry_q[entry].label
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
      entry_drained[entry] = entry_select[entry] && seg_region_grant_i && !entry_more[entry];
      entry_freed[entry]   = entry_refused[entry] || entry_expired[entry] || entry_drained[entry];
    end
  end

  // Send the next beat of that entry, beat k with slot row k
  assign read_slot = read_entry.slot[read_entry.beat];

  always_comb begin
    lbuf_region_beat_o = '0;
    lbuf_region_beat_o.index = read_entry.beat;
    lbuf_region_beat_o.layout = read_entry.layout;
    lbuf_region_beat_o.tag = read_entry.tag;
    lbuf_region_beat_o.ts = read_entry.label[BeatTsWidth-1:0];
    lbuf_region_beat_o.hitmap = read_entry.hitmap;
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      if (read_entry.slot_valid[read_entry.beat] && (read_slot == SlotIndexWidth'(slot))) begin
        lbuf_region_beat_o.slots = slot_data_q[slot];
      end
    end
  end

  assign lbuf_region_ready_o = |entry_select;

  // Find the lowest free entry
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

  // Rank each free slot row by the free rows below it, counting up to the most an entry
  // takes, so the free rows of rank 0 to r - 1 are the r lowest
  always_comb begin
    slot_free_count = '0;
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      slot_free_rank[slot] = slot_free_count;
      if (!slot_used_q[slot] && (slot_free_count != SlotRowCountWidth'(EntrySlotRowsMax))) begin
        slot_free_count = slot_free_count + 1'b1;
      end
    end
  end

  // Point slot row k of the new entry at the free row of rank k
  always_comb begin
    slot_pointer = '0;
    for (int unsigned row = 0; row < EntrySlotRowsMax; row++) begin
      slot_pointer_valid[row] = (SlotRowCountWidth'(row) < compress_lbuf_rows_i);
      for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
        if (!slot_used_q[slot] && (slot_free_rank[slot] == SlotRowCountWidth'(row))) begin
          slot_pointer[row] |= SlotIndexWidth'(slot);
        end
      end
    end
  end

  // Write the leaving row, or drop it whole
  assign retire_write = staging_lbuf_retire_i.valid && !periph_rst_i
      && ((staging_lbuf_retire_i.trig == ROW_OPEN) || (staging_lbuf_retire_i.trig == ROW_TRIGGERED));
  assign retire_room = entry_available && (slot_free_count >= compress_lbuf_rows_i);
  assign retire_stored = retire_write && retire_room;

  always_comb begin
    entry_allocate = '0;
    if (retire_stored) begin
      entry_allocate[entry_index] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      slot_take[slot] = retire_stored && !slot_used_q[slot]
          && (slot_free_rank[slot] < compress_lbuf_rows_i);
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
        entry_d[entry].layout = staging_lbuf_retire_i.layout;
        entry_d[entry].slot_valid = slot_pointer_valid;
        entry_d[entry].slot = slot_pointer;
        entry_d[entry].beat = '0;
      end else if (entry_match[entry]) begin
        entry_d[entry].state = ENTRY_TRIGGERED;
        entry_d[entry].tag   = bcast_trig_i.tag;
      end else if (entry_select[entry] && seg_region_grant_i) begin
        entry_d[entry].beat = entry_q[entry].beat + 1'b1;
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
      for (int unsigned row = 0; row < EntrySlotRowsMax; row++) begin
        if (entry_freed[entry] && entry_slot_valid[entry][row]) begin
          slot_released[entry_slot[entry][row]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (periph_rst_i) begin
      slot_used_d = '0;
    end else begin
      slot_used_d = (slot_used_q & ~slot_released) | slot_take;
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
      if (slot_take[slot]) begin
        slot_data_q[slot] <= compress_lbuf_slots_i[slot_free_rank[slot][BeatIndexWidth-1:0]];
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

  assign lbuf_region_busy_o = |entry_held;

endmodule
