// Pixel region checker

module jr_pix_region_chk
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
#(
    parameter  int unsigned NUM_ENTRIES    = DefaultNumEntries,
    parameter  int unsigned NUM_SLOT_ROWS  = DefaultNumSlotRows,
    localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1),
    localparam int unsigned SlotIndexWidth = (NUM_SLOT_ROWS > 1) ? $clog2(NUM_SLOT_ROWS) : 1
) (
    input logic clk_bx_i,
    input logic rst_bx_ni,
    input logic periph_rst_i,
    input logic [TsWidth-1:0] bcast_ts_i,
    input logic region_trig_valid,
    input logic [TagWidth-1:0] region_trig_tag,
    input logic region_trig_discard,
    input logic [PhaseWidth-1:0] cfg_window_phase_i,
    input logic seg_region_read_valid_i,
    input logic [TagWidth-1:0] seg_region_read_tag_i,
    input logic region_seg_pend_o,
    input logic region_seg_ready_o,
    // The region does not drive the empty, last and region fields of a beat
    /* verilator lint_off UNUSEDSIGNAL */
    input col_beat_t region_seg_beat_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic seg_region_grant_i,
    input region_report_t region_col_report_o,
    input logic [OccupancyWidth-1:0] region_col_occupancy_o,
    input logic col_region_cfg_shift_i,
    input logic [RegionPixelCols-1:0] region_col_cfg_chain_o,
    input logic region_gate_enable,
    input logic [TsWidth-1:0] region_trigger_window,
    input logic [RegionPixels-1:0] tot_staging_edge,
    input logic retire_valid,
    input row_trig_e retire_trig,
    input logic [TagWidth-1:0] retire_tag,
    input logic [TsWidth-1:0] retire_label,
    input logic [NumStagingRows-1:0] row_match,
    input logic [NumStagingRows-1:0] row_leave,
    input logic [NumStagingRows-1:0] row_free,
    input logic [NumStagingRows-1:0] row_allocate,
    input logic [NumStagingRows-1:0] row_enable,
    input logic [NumStagingRows-1:0] row_triggered,
    input logic [NumStagingRows-1:0][TagWidth-1:0] row_tag,
    input logic [NumStagingRows-1:0][TsWidth-1:0] row_label,
    input logic row_older_enable,
    input logic [NUM_ENTRIES-1:0] entry_match,
    input logic [NUM_ENTRIES-1:0] entry_refused,
    input logic [NUM_ENTRIES-1:0] entry_read,
    input logic [NUM_ENTRIES-1:0] entry_select,
    input logic [NUM_ENTRIES-1:0] entry_triggered,
    input logic [NUM_ENTRIES-1:0][TagWidth-1:0] entry_tag,
    input logic [NUM_ENTRIES-1:0] entry_held,
    input logic [NUM_ENTRIES-1:0] entry_started,
    input logic [NUM_ENTRIES-1:0] entry_more,
    input logic [NUM_ENTRIES-1:0][BeatIndexWidth-1:0] entry_beat,
    input logic [NUM_ENTRIES-1:0][EntrySlotRowsMax-1:0] entry_slot_valid,
    input logic [NUM_ENTRIES-1:0][EntrySlotRowsMax-1:0][SlotIndexWidth-1:0] entry_slot,
    input logic [NUM_ENTRIES-1:0] entry_drained,
    input logic [NUM_ENTRIES-1:0] entry_freed,
    input logic [NUM_ENTRIES-1:0] entry_allocate,
    input logic [NUM_ENTRIES-1:0] entry_enable,
    input logic [NUM_SLOT_ROWS-1:0] slot_used_q,
    input logic [NUM_SLOT_ROWS-1:0] slot_released,
    input logic [NUM_SLOT_ROWS-1:0] slot_take,
    input logic retire_stored,
    input logic [HitCountWidth:0] refused_sum
);

  logic [   NUM_ENTRIES-1:0]              shadow_valid_q;
  logic [   NUM_ENTRIES-1:0]              shadow_triggered_q;
  logic [   NUM_ENTRIES-1:0][TsWidth-1:0] shadow_label_q;
  logic [   NUM_ENTRIES-1:0][TsWidth-1:0] shadow_age;
  logic [   NUM_ENTRIES-1:0]              shadow_early_free;
  logic                                   retired_triggered_q;
  logic [      TagWidth-1:0]              retired_tag_q;
  logic [       TsWidth-1:0]              ts_q;
  logic                                   ts_known_q;
  logic                                   trigger_matches_once;
  logic                                   waiting_kept;
  logic                                   gate_covers_state;
  logic [   NUM_ENTRIES-1:0]              read_entry_earlier;
  logic [NumStagingRows-1:0]              read_row;
  logic [NumStagingRows-1:0]              read_row_earlier;
  logic                                   read_started;
  logic [   NUM_ENTRIES-1:0]              entry_row_before;
  logic                                   read_continues;
  logic                                   ready_expected;
  logic                                   select_oldest;
  logic [       TsWidth-1:0]              select_label;
  logic                                   select_started;
  logic                                   started_earliest;
  logic [BeatIndexWidth-1:0]              select_beat;
  logic                                   read_active;
  logic                                   read_active_q;
  logic [      TagWidth-1:0]              read_tag_q;
  logic                                   granted_valid_q;
  logic [       TsWidth-1:0]              granted_label_q;
  logic                                   read_ended;
  logic                                   ended_tag_held;
  logic [       NumTags-1:0]              tag_held;
  logic [       NumTags-1:0]              tag_triggered;
  logic [       NumTags-1:0]              read_done;
  logic [       NumTags-1:0]              read_done_q;

  // Entries in the triggered state and rows holding a trigger tag, read by the top-level
  // testbench at the end of a stream to check that the region is empty of them
  logic [               7:0]              chk_triggered_count  /* verilator public_flat_rd */;

  // Slot rows in use at the start of each BC, read by the top-level testbench for the fill
  // of the slot pool
  logic [               7:0]              chk_slot_rows_used  /* verilator public_flat_rd */;

  // Shadow of each entry, built from the retire port and the trigger broadcast
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      shadow_valid_q <= '0;
      shadow_triggered_q <= '0;
      shadow_label_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (periph_rst_i || entry_freed[entry]) begin
          shadow_valid_q[entry] <= 1'b0;
          shadow_triggered_q[entry] <= 1'b0;
        end else if (entry_allocate[entry]) begin
          shadow_valid_q[entry] <= 1'b1;
          shadow_triggered_q[entry] <= (retire_trig == ROW_TRIGGERED);
          shadow_label_q[entry] <= retire_label;
        end else if (entry_match[entry]) begin
          shadow_triggered_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Age against the trigger window, from the shadow label
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      shadow_age[entry] = bcast_ts_i - shadow_label_q[entry];
      shadow_early_free[entry] = shadow_valid_q[entry] && !shadow_triggered_q[entry]
          && entry_freed[entry] && !entry_refused[entry]
          && (shadow_age[entry] <= region_trigger_window);
    end
  end

  // Remember a triggered row that became an entry
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      retired_triggered_q <= 1'b0;
      retired_tag_q <= '0;
    end else begin
      retired_triggered_q <= retire_stored && (retire_trig == ROW_TRIGGERED);
      retired_tag_q <= retire_tag;
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      ts_q <= '0;
      ts_known_q <= 1'b0;
    end else begin
      ts_q <= bcast_ts_i;
      ts_known_q <= !periph_rst_i;
    end
  end

  // Read handshake
  grant_needs_ready_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      seg_region_grant_i |-> region_seg_ready_o && region_seg_pend_o);

  ready_needs_pend_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      region_seg_ready_o |-> region_seg_pend_o && seg_region_read_valid_i);

  // Order two windows of one tag by their label difference modulo the timestamp span,
  // never by age, which wraps while a read waits
  function automatic logic window_before(logic [TsWidth-1:0] label, logic [TsWidth-1:0] other);
    logic [TsWidth-1:0] difference;
    difference = label - other;
    return difference[TsWidth-1];
  endfunction

  // Read order: the earliest entry of the tag goes first, after any earlier row of the tag
  // has left staging, and every beat of a started entry comes before the next entry
  always_comb begin
    select_label   = '0;
    select_started = 1'b0;
    select_beat    = '0;
    read_started   = 1'b0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (entry_select[entry]) begin
        select_label |= shadow_label_q[entry];
        select_started |= entry_started[entry];
        select_beat |= entry_beat[entry];
      end
      read_started |= entry_read[entry] && entry_started[entry];
    end
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      read_entry_earlier[entry] = entry_read[entry] &&
          window_before(shadow_label_q[entry], select_label);
    end
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      read_row[row] = seg_region_read_valid_i && !periph_rst_i && row_triggered[row]
          && (row_tag[row] == seg_region_read_tag_i);
      read_row_earlier[row] = read_row[row] && window_before(row_label[row], select_label);
    end
  end

  // Expected ready: an entry of the tag that no row of the tag precedes, or a started entry
  always_comb begin
    ready_expected = read_started;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      entry_row_before[entry] = 1'b0;
      for (int unsigned row = 0; row < NumStagingRows; row++) begin
        if (read_row[row] && window_before(row_label[row], shadow_label_q[entry])) begin
          entry_row_before[entry] = 1'b1;
        end
      end
      if (entry_read[entry] && !entry_row_before[entry]) begin
        ready_expected = 1'b1;
      end
    end
  end

  assign select_oldest = select_started ? 1'b1 :
      ((read_entry_earlier == '0) && (read_row_earlier == '0));

  select_one_entry_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) $onehot0(
      entry_select
  ) && ((entry_select & ~entry_read) == '0) && (region_seg_ready_o == (entry_select != '0)));

  ready_rule_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      region_seg_ready_o == ready_expected);

  select_oldest_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      region_seg_ready_o |-> select_oldest);

  started_first_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) read_started |-> select_started);

  // A started entry lies before every other triggered row and entry of its tag, so the priority
  // of its remaining beats in the read order never decides (started_earliest_f)
  always_comb begin
    started_earliest = 1'b1;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (entry_held[entry] && entry_started[entry]) begin
        for (int unsigned other = 0; other < NUM_ENTRIES; other++) begin
          if ((other != entry) && entry_triggered[other] && (entry_tag[other] == entry_tag[entry])
              && !window_before(
                  shadow_label_q[entry], shadow_label_q[other]
              )) begin
            started_earliest = 1'b0;
          end
        end
        for (int unsigned row = 0; row < NumStagingRows; row++) begin
          if (row_triggered[row] && (row_tag[row] == entry_tag[entry]) && !window_before(
                  shadow_label_q[entry], row_label[row]
              )) begin
            started_earliest = 1'b0;
          end
        end
      end
    end
  end

  started_earliest_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) started_earliest);

  beat_fields_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      region_seg_ready_o |-> (region_seg_beat_o.ts == select_label[BeatTsWidth-1:0])
      && (region_seg_beat_o.tag == seg_region_read_tag_i)
      && (region_seg_beat_o.index == select_beat));

  // Beats of one read leave in ascending window order
  assign read_active = seg_region_read_valid_i && !periph_rst_i;
  assign read_continues = read_active && read_active_q && (seg_region_read_tag_i == read_tag_q);

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      read_active_q <= 1'b0;
      read_tag_q <= '0;
      granted_valid_q <= 1'b0;
      granted_label_q <= '0;
    end else begin
      read_active_q <= read_active;
      read_tag_q <= seg_region_read_tag_i;
      if (seg_region_grant_i) begin
        granted_valid_q <= 1'b1;
      end else if (!read_continues || !region_seg_pend_o) begin
        granted_valid_q <= 1'b0;
      end
      if (seg_region_grant_i) begin
        granted_label_q <= select_label;
      end
    end
  end

  ascending_beats_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      seg_region_grant_i && granted_valid_q && read_continues |->
      (select_started ? (select_label == granted_label_q)
      : window_before(
      granted_label_q, select_label
  )));

  // No row or entry of a tag is left once the segment has ended its read of the tag
  assign read_ended = read_active_q && !periph_rst_i
      && (!seg_region_read_valid_i || (seg_region_read_tag_i != read_tag_q));

  always_comb begin
    ended_tag_held = 1'b0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      ended_tag_held |= entry_triggered[entry] && (entry_tag[entry] == read_tag_q);
    end
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      ended_tag_held |= row_triggered[row] && (row_tag[row] == read_tag_q);
    end
  end

  nothing_left_after_read_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) read_ended |-> !ended_tag_held);

  // A region done with the read of a tag, in a BC in which its segment reads the tag and it
  // does not pend, holds no triggered row or entry of the tag until a trigger of it arrives
  always_comb begin
    tag_held = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      tag_held[entry_tag[entry]] |= entry_triggered[entry];
    end
    for (int unsigned row = 0; row < NumStagingRows; row++) begin
      tag_held[row_tag[row]] |= row_triggered[row];
    end
    tag_triggered = '0;
    tag_triggered[region_trig_tag] = region_trig_valid && !region_trig_discard;
    read_done = '0;
    read_done[seg_region_read_tag_i] = seg_region_read_valid_i && !periph_rst_i
        && !region_seg_pend_o;
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      read_done_q <= '0;
    end else begin
      read_done_q <= (read_done_q | read_done) & ~tag_triggered;
    end
  end

  done_empty_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      (read_done_q | read_done) != '0 |-> ((read_done_q | read_done) & tag_held) == '0);

  // Count triggered entries and rows, and the slot rows in use at the start of the BC
  always_comb begin
    chk_triggered_count = 8'($countones(entry_triggered)) + 8'($countones(row_triggered));
    chk_slot_rows_used  = 8'($countones(slot_used_q));
  end

  drain_only_triggered_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      (entry_read & ~shadow_triggered_q) == '0);

  // A triggered row stays visible once it is an entry
  pend_across_retire_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      retired_triggered_q && seg_region_read_valid_i && !periph_rst_i
      && (seg_region_read_tag_i == retired_tag_q) |-> region_seg_pend_o);

  // Nothing moves while the periphery is in reset
  reset_blocks_read_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      periph_rst_i |-> !region_seg_pend_o && !region_seg_ready_o);

  reset_counts_nothing_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      periph_rst_i |=> region_col_report_o == '0);

  reset_frees_all_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      periph_rst_i |=> region_col_occupancy_o == '0);

  // Trigger matching and expiry
  assign trigger_matches_once = $onehot0({row_match, entry_match});
  assign waiting_kept = (shadow_early_free == '0);

  trigger_matches_once_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) trigger_matches_once);

  no_early_expiry_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) waiting_kept);

  // Same properties in the single-expression form that formal tools read
  trigger_matches_once_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || trigger_matches_once);

  no_early_expiry_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || waiting_kept);

  // Staging rows
  one_row_leaves_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) $onehot0(row_leave));

  allocate_free_row_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) $onehot0(
      row_allocate
  ) && ((row_allocate & ~row_free) == '0));

  no_edges_while_shifting_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      col_region_cfg_shift_i || periph_rst_i |-> tot_staging_edge == '0);

  // Latency buffer entries and slot rows
  entry_written_when_free_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) $onehot0(
      entry_allocate
  ) && ((entry_allocate & shadow_valid_q) == '0));

  slot_release_used_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      (slot_released & ~slot_used_q) == '0);

  slot_take_free_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) (slot_take & slot_used_q) == '0);

  entry_drain_frees_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      (entry_drained & ~entry_read) == '0);

  // Slot rows: each one in use is held by exactly one entry, and an entry freed in this BC
  // releases each of its rows once
  localparam int unsigned HolderWidth = $clog2(NUM_ENTRIES * EntrySlotRowsMax + 1);

  logic         [ NUM_SLOT_ROWS-1:0][HolderWidth-1:0] slot_holders;
  logic         [ NUM_SLOT_ROWS-1:0][HolderWidth-1:0] slot_releases;
  logic                                               slot_single_owner;
  logic                                               slot_used_union;
  logic                                               slot_release_once;
  logic                                               entry_rows_formed;
  logic         [ NUM_SLOT_ROWS-1:0]                  slot_used_expected_q;
  logic                                               slot_used_known_q;
  logic                                               progress_valid_q;
  logic         [   NUM_ENTRIES-1:0]                  progress_entry_q;
  logic         [BeatIndexWidth-1:0]                  progress_beat_q;
  logic         [      TagWidth-1:0]                  progress_tag_q;
  logic         [  RegionPixels-1:0]                  progress_hitmap_q;
  slot_layout_t                                       progress_layout_q;

  always_comb begin
    slot_holders = '0;
    slot_releases = '0;
    entry_rows_formed = 1'b1;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      for (int unsigned row = 0; row < EntrySlotRowsMax; row++) begin
        if (entry_held[entry] && entry_slot_valid[entry][row]) begin
          slot_holders[entry_slot[entry][row]] += HolderWidth'(1);
          if (32'(entry_slot[entry][row]) >= NUM_SLOT_ROWS) entry_rows_formed = 1'b0;
        end
        if (entry_freed[entry] && entry_slot_valid[entry][row]) begin
          slot_releases[entry_slot[entry][row]] += HolderWidth'(1);
        end
        if (entry_held[entry] && (row > 0) && entry_slot_valid[entry][row]
            && !entry_slot_valid[entry][row-1]) begin
          entry_rows_formed = 1'b0;
        end
      end
      if (entry_held[entry] && entry_started[entry]
          && !entry_slot_valid[entry][entry_beat[entry]]) begin
        entry_rows_formed = 1'b0;
      end
      if (!entry_held[entry] && ((entry_slot_valid[entry] != '0) || entry_started[entry])) begin
        entry_rows_formed = 1'b0;
      end
    end
    slot_single_owner = 1'b1;
    slot_used_union   = 1'b1;
    slot_release_once = 1'b1;
    for (int unsigned slot = 0; slot < NUM_SLOT_ROWS; slot++) begin
      if (slot_holders[slot] > HolderWidth'(1)) slot_single_owner = 1'b0;
      if ((slot_holders[slot] != '0) != slot_used_q[slot]) slot_used_union = 1'b0;
      if (slot_releases[slot] > HolderWidth'(1) || ((slot_releases[slot] != '0)
          != slot_released[slot])) begin
        slot_release_once = 1'b0;
      end
    end
  end

  slot_single_owner_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) slot_single_owner);

  slot_used_union_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) slot_used_union);

  slot_release_once_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) slot_release_once);

  entry_rows_formed_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) entry_rows_formed);

  slot_single_owner_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || slot_single_owner);

  slot_used_union_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || slot_used_union);

  slot_release_once_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || slot_release_once);

  // A released row is free in the next BC, and a row taken in this BC is in use in the next
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      slot_used_expected_q <= '0;
      slot_used_known_q <= 1'b0;
    end else begin
      slot_used_expected_q <= (slot_used_q & ~slot_released) | slot_take;
      slot_used_known_q <= !periph_rst_i;
    end
  end

  slot_used_follows_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      slot_used_known_q |-> slot_used_q == slot_used_expected_q);

  // Beats of an entry go out in consecutive grants of the region, in index order from 0
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      progress_valid_q <= 1'b0;
      progress_entry_q <= '0;
      progress_beat_q <= '0;
      progress_tag_q <= '0;
      progress_hitmap_q <= '0;
      progress_layout_q <= '0;
    end else if (periph_rst_i) begin
      progress_valid_q <= 1'b0;
    end else if (seg_region_grant_i) begin
      progress_valid_q <= (entry_select & entry_more) != '0;
      progress_entry_q <= entry_select;
      progress_beat_q <= select_beat;
      progress_tag_q <= seg_region_read_tag_i;
      progress_hitmap_q <= region_seg_beat_o.hitmap;
      progress_layout_q <= region_seg_beat_o.layout;
    end
  end

  beat_order_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      seg_region_grant_i |-> (progress_valid_q ?
      (entry_select == progress_entry_q) && (select_beat == progress_beat_q + 1'b1)
      : (select_beat == '0)));

  beat_record_kept_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      seg_region_grant_i && progress_valid_q |-> (region_seg_beat_o.hitmap == progress_hitmap_q)
      && (region_seg_beat_o.layout == progress_layout_q));

  entry_in_progress_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      progress_valid_q && read_active && (seg_region_read_tag_i == progress_tag_q)
      |-> entry_select == progress_entry_q);

  occupancy_range_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      32'(region_col_occupancy_o) <= NUM_ENTRIES);

  occupancy_shadow_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      32'(region_col_occupancy_o) == $countones(
      shadow_valid_q
  ));

  refused_fits_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) !refused_sum[HitCountWidth]);

  report_range_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      32'(region_col_report_o.hits_written) <= RegionPixels
      && 32'(region_col_report_o.lost_staging) <= RegionPixels
      && 32'(region_col_report_o.lost_buffer) <= RegionPixels);

  // The clock gate closes only when no buffer state would change. A periphery
  // reset may enable the slot flags then, but they are all free already.
  assign gate_covers_state = region_gate_enable || ((row_enable == '0) && !row_older_enable
      && (entry_enable == '0) && (slot_used_q == '0) && (slot_take == '0));

  gate_covers_state_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) gate_covers_state);

  // Configuration and broadcast inputs
  chain_holds_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) !col_region_cfg_shift_i |=> $stable(
      region_col_cfg_chain_o
  ));

  window_phase_range_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      32'(cfg_window_phase_i) < PhasesPerBc);

  timestamp_counts_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      ts_known_q && !periph_rst_i |-> bcast_ts_i == ts_q + 1'b1);

  // Scenarios the tests must reach
  staging_match_c :
  cover property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      (row_match & row_leave) != '0 && retire_stored);

  buffer_full_c :
  cover property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      retire_valid && !retire_stored
      && (retire_trig inside {ROW_OPEN, ROW_TRIGGERED}));

  same_bc_free_c :
  cover property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      (entry_drained != '0) && retire_valid && !retire_stored);

  four_beats_c :
  cover property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      seg_region_grant_i && (select_beat == BeatIndexWidth'(EntrySlotRowsMax - 1)));

  further_entry_c :
  cover property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      seg_region_grant_i && granted_valid_q && read_continues && !select_started);

  older_row_wait_c :
  cover property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      (entry_read != '0) && !region_seg_ready_o);

  gate_closed_c :
  cover property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) !region_gate_enable);

endmodule

bind jr_pix_region jr_pix_region_chk #(
    .NUM_ENTRIES  (NUM_ENTRIES),
    .NUM_SLOT_ROWS(NUM_SLOT_ROWS)
) u_jr_pix_region_chk (
    .clk_bx_i               (clk_bx_i),
    .rst_bx_ni              (rst_bx_ni),
    .periph_rst_i           (periph_rst_i),
    .bcast_ts_i             (bcast_i.ts),
    .region_trig_valid      (region_trig.valid),
    .region_trig_tag        (region_trig.tag),
    .region_trig_discard    (region_trig.discard),
    .cfg_window_phase_i     (cfg_i.window_phase),
    .seg_region_read_valid_i(seg_region_read_valid_i),
    .seg_region_read_tag_i  (seg_region_read_tag_i),
    .region_seg_pend_o      (region_seg_pend_o),
    .region_seg_ready_o     (region_seg_ready_o),
    .region_seg_beat_o      (region_seg_beat_o),
    .seg_region_grant_i     (seg_region_grant_i),
    .region_col_report_o    (region_col_report_o),
    .region_col_occupancy_o (region_col_occupancy_o),
    .col_region_cfg_shift_i (col_region_cfg_shift_i),
    .region_col_cfg_chain_o (region_col_cfg_chain_o),
    .region_gate_enable     (region_gate_enable),
    .region_trigger_window  (region_trigger_window),
    .tot_staging_edge       (tot_staging_edge),
    .retire_valid           (staging_lbuf_retire.valid),
    .retire_trig            (staging_lbuf_retire.trig),
    .retire_tag             (staging_lbuf_retire.tag),
    .retire_label           (staging_lbuf_retire.label),
    .row_match              (u_staging.row_match),
    .row_leave              (u_staging.row_leave),
    .row_free               (u_staging.row_free),
    .row_allocate           (u_staging.row_allocate),
    .row_enable             (u_staging.row_enable),
    .row_triggered          (u_staging.row_triggered),
    .row_tag                (u_staging.row_tag),
    .row_label              (u_staging.row_label),
    .row_older_enable       (u_staging.row_older_enable),
    .entry_match            (u_lbuf.entry_match),
    .entry_refused          (u_lbuf.entry_refused),
    .entry_read             (u_lbuf.entry_read),
    .entry_select           (u_lbuf.entry_select),
    .entry_triggered        (u_lbuf.entry_triggered),
    .entry_tag              (u_lbuf.entry_tag),
    .entry_held             (u_lbuf.entry_held),
    .entry_started          (u_lbuf.entry_started),
    .entry_more             (u_lbuf.entry_more),
    .entry_beat             (u_lbuf.entry_beat),
    .entry_slot_valid       (u_lbuf.entry_slot_valid),
    .entry_slot             (u_lbuf.entry_slot),
    .entry_drained          (u_lbuf.entry_drained),
    .entry_freed            (u_lbuf.entry_freed),
    .entry_allocate         (u_lbuf.entry_allocate),
    .entry_enable           (u_lbuf.entry_enable),
    .slot_used_q            (u_lbuf.slot_used_q),
    .slot_released          (u_lbuf.slot_released),
    .slot_take              (u_lbuf.slot_take),
    .retire_stored          (u_lbuf.retire_stored),
    .refused_sum            (u_lbuf.refused_sum)
);
