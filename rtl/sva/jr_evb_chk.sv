// Event builder checker

module jr_evb_chk
  import jr_pkg::*;
  import jr_evb_pkg::*;
#(
    parameter  int unsigned NUM_CORE_COLS    = 2,
    localparam int unsigned OutstandingWidth = $clog2(SegTagQueueDepth + 1),
    localparam int unsigned QueueIndexWidth  = $clog2(SegTagQueueDepth)
) (
    input logic                                                 clk_480_i,
    input logic                                                 rst_ni,
    input logic       [   PhaseWidth-1:0]                       bx_phase_i,
    input logic                                                 matrix_in_reset_i,
    input logic                                                 cfg_cluster_i,
    input col_beat_t  [NUM_CORE_COLS-1:0]                       col_evb_beat_i,
    input logic       [NUM_CORE_COLS-1:0][  ColCreditWidth-1:0] evb_col_credit_o,
    input logic                                                 trig_evb_desc_valid_i,
    input read_desc_t                                           trig_evb_desc_i,
    input logic                                                 evb_trig_desc_ready_o,
    input logic                                                 evb_trig_issue_ok_o,
    input logic                                                 evb_trig_tag_free_valid_o,
    input logic       [     TagWidth-1:0]                       evb_trig_tag_free_tag_o,
    input logic       [NUM_CORE_COLS-1:0]                       col_push_valid,
    input logic       [NUM_CORE_COLS-1:0]                       col_push_ready,
    input logic       [NUM_CORE_COLS-1:0]                       col_push,
    input logic       [NUM_CORE_COLS-1:0]                       col_last_push,
    input logic       [NUM_CORE_COLS-1:0]                       col_head_valid,
    input evb_beat_t  [NUM_CORE_COLS-1:0]                       col_head,
    input logic       [NUM_CORE_COLS-1:0]                       drain_col_pop,
    input logic                                                 drain_desc_pop,
    input logic                                                 desc_pop_valid,
    // Only the owner, stream and discard flags of the read are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input read_desc_t                                           desc_pop_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NUM_CORE_COLS-1:0][OutstandingWidth-1:0] col_outstanding_q,
    input logic                                                 desc_issue,
    input logic                                                 drain_enc_item_valid,
    input evb_item_t                                            drain_enc_item,
    input logic                                                 enc_drain_item_ready,
    input evb_beat_t  [NUM_CORE_COLS-1:0]                       col_push_beat,
    input logic                                                 drain_stage_held,
    input logic                                                 drain_held_valid
);

  // Record of the entry whose beats the drain takes, built from the taken beats
  typedef struct packed {
    logic                                   open;
    logic                                   done;
    logic                                   last;
    logic [BeatIndexWidth-1:0]              index;
    logic [CoreColWidth-1:0]                column;
    logic [RegionIndexWidth-1:0]            region;
    logic [BeatTsWidth-1:0]                 ts;
    logic [RegionPixels-1:0]                hitmap;
    slot_layout_t                           layout;
    logic [EntrySlotsMax-1:0][TotWidth-1:0] slots;
  } entry_model_t;

  // Entry of a column whose beats the column has written so far
  typedef struct packed {
    logic                        open;
    logic [BeatIndexWidth-1:0]   index;
    logic [RegionIndexWidth-1:0] region;
    logic [BeatTsWidth-1:0]      ts;
    logic [RegionPixels-1:0]     hitmap;
    slot_layout_t                layout;
  } column_entry_t;

  logic [NUM_CORE_COLS-1:0][SegTagQueueDepth-1:0][TagWidth-1:0] expect_tag_q;
  logic [NUM_CORE_COLS-1:0][QueueIndexWidth-1:0] expect_head_q;
  logic [NUM_CORE_COLS-1:0][QueueIndexWidth-1:0] expect_tail;
  logic [NUM_CORE_COLS-1:0][OutstandingWidth-1:0] expect_count_q;
  logic [NUM_CORE_COLS-1:0] tag_match;
  logic [NUM_CORE_COLS-1:0] data_pop;
  logic [NumTags-1:0] reading_q;
  logic item_take;
  logic item_event_q;
  logic read_take;
  logic [NUM_CORE_COLS-1:0] last_pop;
  logic [NUM_CORE_COLS-1:0] finished_q;
  logic [NUM_CORE_COLS-1:0] finished_now;
  logic [NUM_CORE_COLS-1:0] finished_below;
  logic item_stream_q;
  logic [FrameCodeWidth-1:0] item_frame_code_q;
  logic item_record_seen_q;
  logic [CoreColWidth-1:0] item_column_q;
  logic [RegionIndexWidth-1:0] item_region_q;
  logic [BeatTsWidth-1:0] item_offset_q;
  logic item_record;
  logic item_same_column;
  logic item_same_region;
  logic [BeatTsWidth:0] item_frame_length;
  column_entry_t [NUM_CORE_COLS-1:0] push_entry_q;
  logic [NUM_CORE_COLS-1:0] push_entry_last;
  logic [NUM_CORE_COLS-1:0] push_continues;
  entry_model_t taken_q;
  logic taken_any;
  // Only the entry fields and the last flag of a taken beat are followed, as its other flags are
  // checked at the write
  /* verilator lint_off UNUSEDSIGNAL */
  evb_beat_t taken_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CoreColWidth-1:0] taken_column;
  logic taken_continues;
  logic taken_last;
  logic record_take;
  logic record_matches;
  logic take_clustered;
  logic take_clustered_q;
  logic item_clustered_q;
  logic [NUM_CORE_COLS-1:0] record_column;
  logic [NUM_CORE_COLS-1:0] record_columns_q;
  logic [NUM_CORE_COLS-1:0] column_last_seen_q;
  read_desc_t desc_held;

  // Last beat of an entry of r slot rows: beat max(r, 1) - 1, for r = ceil(hits x fields / 8)
  function automatic logic entry_ends(logic [RegionPixels-1:0] hitmap, slot_layout_t layout,
                                      logic [BeatIndexWidth-1:0] index);
    int unsigned fields;
    int unsigned rows;
    fields = $countones(hitmap) * (32'(layout.tot) + 32'(layout.toa));
    rows   = (fields + SlotsPerRow - 1) / SlotsPerRow;
    return 32'(index) == ((rows == 0) ? 0 : rows - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Column flow

  // Credits keep every column FIFO from overflowing
  col_fifo_no_overflow_a :
  assert property (@(posedge clk_480_i)
      !rst_ni || matrix_in_reset_i || ((col_push_valid & ~col_push_ready) == '0));

  // Expected read tags of every column, in issue order
  always_comb begin
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      expect_tail[column] = expect_head_q[column] + QueueIndexWidth'(expect_count_q[column]);
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_tag_q   <= '0;
      expect_head_q  <= '0;
      expect_count_q <= '0;
    end else if (matrix_in_reset_i) begin
      expect_head_q  <= '0;
      expect_count_q <= '0;
    end else begin
      for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
        if (desc_issue) begin
          expect_tag_q[column][expect_tail[column]] <= trig_evb_desc_i.tag;
        end
        if (col_last_push[column]) begin
          expect_head_q[column] <= expect_head_q[column] + 1'b1;
        end
        expect_count_q[column] <= expect_count_q[column] + OutstandingWidth'(desc_issue) -
            OutstandingWidth'(col_last_push[column]);
      end
    end
  end

  always_comb begin
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      tag_match[column] = (expect_count_q[column] != '0) &&
          (col_evb_beat_i[column].tag == expect_tag_q[column][expect_head_q[column]]);
    end
  end

  // Beats of a column arrive in tag order
  col_beat_tag_a :
  assert property (@(posedge clk_480_i) !rst_ni || ((col_push & ~tag_match) == '0));

  for (genvar column = 0; column < NUM_CORE_COLS; column++) begin : g_column

    // Empty markers end the column and carry no hits
    col_empty_marker_a :
    assert property (@(posedge clk_480_i) disable iff (!rst_ni)
        col_push[column] && col_evb_beat_i[column].empty |->
        col_evb_beat_i[column].last && (col_evb_beat_i[column].hitmap == '0));

    col_data_beat_a :
    assert property (@(posedge clk_480_i) disable iff (!rst_ni)
        col_push[column] && !col_evb_beat_i[column].empty |->
        col_evb_beat_i[column].hitmap != '0);

    // Every entry arrives whole: beats 0 to r - 1 in a row, each with the entry's region,
    // timestamp bits, hitmap and layout, and the part of a read ends only after a last beat
    assign push_entry_last[column] = entry_ends(
        col_push_beat[column].hitmap, col_push_beat[column].layout, col_push_beat[column].index
    );
    assign push_continues[column] = push_entry_q[column].open
        && (col_push_beat[column].index == push_entry_q[column].index + 1'b1)
        && (col_push_beat[column].region == push_entry_q[column].region)
        && (col_push_beat[column].ts == push_entry_q[column].ts)
        && (col_push_beat[column].hitmap == push_entry_q[column].hitmap)
        && (col_push_beat[column].layout == push_entry_q[column].layout);

    always_ff @(posedge clk_480_i or negedge rst_ni) begin
      if (!rst_ni) begin
        push_entry_q[column] <= '0;
      end else if (matrix_in_reset_i) begin
        push_entry_q[column] <= '0;
      end else if (col_push[column] && !col_push_beat[column].empty) begin
        push_entry_q[column].open <= !push_entry_last[column];
        push_entry_q[column].index <= col_push_beat[column].index;
        push_entry_q[column].region <= col_push_beat[column].region;
        push_entry_q[column].ts <= col_push_beat[column].ts;
        push_entry_q[column].hitmap <= col_push_beat[column].hitmap;
        push_entry_q[column].layout <= col_push_beat[column].layout;
      end
    end

    col_entry_first_beat_a :
    assert property (@(posedge clk_480_i) disable iff (!rst_ni || matrix_in_reset_i)
        col_push[column] && !col_push_beat[column].empty && !push_entry_q[column].open |->
        col_push_beat[column].index == '0);

    col_entry_next_beat_a :
    assert property (@(posedge clk_480_i) disable iff (!rst_ni || matrix_in_reset_i)
        col_push[column] && push_entry_q[column].open |-> push_continues[column]);

    col_entry_whole_at_last_a :
    assert property (@(posedge clk_480_i) disable iff (!rst_ni || matrix_in_reset_i)
        col_push[column] && col_push_beat[column].last && !col_push_beat[column].empty |->
        push_entry_last[column]);

    col_entry_last_mark_a :
    assert property (@(posedge clk_480_i) disable iff (!rst_ni)
        col_push[column] && !col_push_beat[column].empty |->
        col_push_beat[column].entry_last == push_entry_last[column]);

    col_four_beat_entry_c :
    cover property (@(posedge clk_480_i) disable iff (!rst_ni)
        col_push[column] && (32'(col_push_beat[column].index) == EntrySlotRowsMax - 1));

    // Outstanding tags stay within the segment queue
    col_outstanding_a :
    assert property (@(posedge clk_480_i)
        !rst_ni || (32'(col_outstanding_q[column]) <= SegTagQueueDepth));

    col_outstanding_match_a :
    assert property (@(posedge clk_480_i)
        !rst_ni || (col_outstanding_q[column] == expect_count_q[column]));

    col_last_needs_tag_a :
    assert property (@(posedge clk_480_i) disable iff (!rst_ni)
        col_last_push[column] |-> col_outstanding_q[column] != '0);

    // Credit port changes only at phase 0, except when a matrix reset clears it
    col_credit_stable_a :
    assert property (@(posedge clk_480_i) disable iff (!rst_ni)
        (bx_phase_i != '0) && !matrix_in_reset_i && !$past(
        matrix_in_reset_i
    ) |-> $stable(
        evb_col_credit_o[column]
    ));

    col_credit_reset_a :
    assert property (@(posedge clk_480_i) disable iff (!rst_ni) $past(
        matrix_in_reset_i
    ) |-> evb_col_credit_o[column] == '0);

    col_credit_range_a :
    assert property (@(posedge clk_480_i)
        !rst_ni || (32'(evb_col_credit_o[column]) <= ColFifoDepth));

  end : g_column

  // Pops take valid heads, at most one data beat per cycle
  always_comb begin
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      data_pop[column] = drain_col_pop[column] && col_head_valid[column] && !col_head[column].empty;
    end
  end

  drain_pop_valid_a :
  assert property (@(posedge clk_480_i)
      !rst_ni || matrix_in_reset_i || ((drain_col_pop & ~col_head_valid) == '0));

  drain_one_data_pop_a :
  assert property (@(posedge clk_480_i) !rst_ni || $onehot0(data_pop));

  // Columns end their part of a read in ascending order
  assign read_take = drain_desc_pop && desc_pop_valid;

  always_comb begin
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      last_pop[column] = drain_col_pop[column] && col_head_valid[column] && col_head[column].last;
    end
  end

  assign finished_now = finished_q | last_pop;

  always_comb begin
    logic all_below;
    all_below = 1'b1;
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      finished_below[column] = all_below;
      all_below = all_below && finished_now[column];
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q <= '0;
    end else if (read_take) begin
      finished_q <= '0;
    end else begin
      finished_q <= finished_now;
    end
  end

  drain_column_order_a :
  assert property (@(posedge clk_480_i) !rst_ni || ((last_pop & ~finished_below) == '0));

  // Beats are taken from the second cycle after the read
  drain_first_cycle_quiet_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni) read_take |=> (drain_col_pop == '0));

  // ---------------------------------------------------------------------------
  // Read descriptors and tags

  // A waiting read keeps every field but MATRIX_RESET, which the read queue may still set
  always_comb begin
    desc_held = trig_evb_desc_i;
    desc_held.matrix_reset = 1'b0;
  end

  desc_hold_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      trig_evb_desc_valid_i && !evb_trig_desc_ready_o |=>
      trig_evb_desc_valid_i && $stable(
      desc_held
  ) && (!$past(
      trig_evb_desc_i.matrix_reset
  ) || trig_evb_desc_i.matrix_reset));

  // Owner reads need the issue permission; one may still land in the first cycle of a matrix reset
  desc_issue_ok_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      desc_issue |-> evb_trig_issue_ok_o && evb_trig_desc_ready_o);

  desc_issue_in_reset_c :
  cover property (@(posedge clk_480_i) disable iff (!rst_ni) desc_issue && matrix_in_reset_i);

  // Owner tags are unique until their event frees them
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= '0;
    end else begin
      if (evb_trig_tag_free_valid_o) begin
        reading_q[evb_trig_tag_free_tag_o] <= 1'b0;
      end
      if (desc_issue) begin
        reading_q[trig_evb_desc_i.tag] <= 1'b1;
      end
    end
  end

  desc_tag_unique_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      desc_issue |-> !reading_q[trig_evb_desc_i.tag]);

  tag_free_owned_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      evb_trig_tag_free_valid_o |-> reading_q[evb_trig_tag_free_tag_o]);

  // ---------------------------------------------------------------------------
  // Items to the encoder

  assign item_take = drain_enc_item_valid && enc_drain_item_ready;

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_event_q <= 1'b0;
    end else if (item_take && (drain_enc_item.kind != ITEM_RECORD)) begin
      item_event_q <= (drain_enc_item.kind == ITEM_START);
    end
  end

  item_order_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_take |-> (item_event_q == (drain_enc_item.kind != ITEM_START)));

  item_hold_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      drain_enc_item_valid && !enc_drain_item_ready |=>
      drain_enc_item_valid && $stable(
      drain_enc_item
  ));

  // ---------------------------------------------------------------------------
  // Frame events

  assign item_record = item_take && (drain_enc_item.kind == ITEM_RECORD);
  assign item_same_column = item_record_seen_q && (drain_enc_item.record.column == item_column_q);
  assign item_same_region = item_same_column && (drain_enc_item.record.region == item_region_q);
  assign item_frame_length = (BeatTsWidth + 1)'(FrameLengthMin) << item_frame_code_q;

  // Keep the frame fields of the open event and its last record
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_stream_q      <= 1'b0;
      item_frame_code_q  <= '0;
      item_record_seen_q <= 1'b0;
      item_column_q      <= '0;
      item_region_q      <= '0;
      item_offset_q      <= '0;
    end else if (item_take && (drain_enc_item.kind == ITEM_START)) begin
      item_stream_q      <= drain_enc_item.info.stream;
      item_frame_code_q  <= drain_enc_item.info.frame_code;
      item_record_seen_q <= 1'b0;
    end else if (item_record) begin
      item_record_seen_q <= 1'b1;
      item_column_q      <= drain_enc_item.record.column;
      item_region_q      <= drain_enc_item.record.region;
      item_offset_q      <= drain_enc_item.record.offset;
    end
  end

  // Only a frame event has a frame length code, and the end repeats the start
  item_frame_code_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_take && (drain_enc_item.kind != ITEM_RECORD) && !drain_enc_item.info.stream |->
      drain_enc_item.info.frame_code == '0);

  item_frame_end_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_take && (drain_enc_item.kind == ITEM_END) |->
      (drain_enc_item.info.stream == item_stream_q) &&
      (drain_enc_item.info.frame_code == item_frame_code_q));

  item_frame_owner_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_take && (drain_enc_item.kind != ITEM_RECORD) && drain_enc_item.info.stream |->
      !drain_enc_item.info.tag_unknown);

  // Offsets lie in the frame, and triggered records carry none
  record_offset_range_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_record |->
      (item_stream_q ? ((BeatTsWidth + 1)'(drain_enc_item.record.offset) < item_frame_length) :
      (drain_enc_item.record.offset == '0)));

  // Records ascend by column and region. A region repeats only in a frame event, for a later
  // window.
  record_column_order_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_record && item_record_seen_q |-> drain_enc_item.record.column >= item_column_q);

  record_region_order_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_record && item_same_column |-> drain_enc_item.record.region >= item_region_q);

  record_region_repeat_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_record && item_same_region |->
      item_stream_q && (drain_enc_item.record.offset > item_offset_q));

  record_region_repeat_c :
  cover property (@(posedge clk_480_i) disable iff (!rst_ni) item_record && item_same_region);

  // ---------------------------------------------------------------------------
  // Whole records

  // Follow the data beat that the drain takes in each cycle
  always_comb begin
    taken_any = 1'b0;
    taken_beat = '0;
    taken_column = '0;
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      if (data_pop[column]) begin
        taken_any = 1'b1;
        taken_beat = col_head[column];
        taken_column = CoreColWidth'(column);
      end
    end
  end

  assign taken_continues = taken_q.open && (taken_beat.index == taken_q.index + 1'b1)
      && (taken_column == taken_q.column) && (taken_beat.region == taken_q.region)
      && (taken_beat.ts == taken_q.ts) && (taken_beat.hitmap == taken_q.hitmap)
      && (taken_beat.layout == taken_q.layout);

  // Collect the slot rows of the taken entry. A matrix reset cuts an open entry, and the record
  // of an entry that was whole before it is still due.
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      if (record_take) begin
        taken_q.done <= 1'b0;
      end
      if (matrix_in_reset_i) begin
        taken_q.open <= 1'b0;
      end else if (taken_any) begin
        if (taken_beat.index == '0) begin
          taken_q.slots <= '0;
        end
        taken_q.slots[32'(taken_beat.index)*SlotsPerRow+:SlotsPerRow] <= taken_beat.slots;
        taken_q.open <= !entry_ends(taken_beat.hitmap, taken_beat.layout, taken_beat.index);
        taken_q.done <= entry_ends(taken_beat.hitmap, taken_beat.layout, taken_beat.index);
        taken_q.last <= taken_beat.last;
        taken_q.index <= taken_beat.index;
        taken_q.column <= taken_column;
        taken_q.region <= taken_beat.region;
        taken_q.ts <= taken_beat.ts;
        taken_q.hitmap <= taken_beat.hitmap;
        taken_q.layout <= taken_beat.layout;
      end
    end
  end

  // Beats of an entry are taken in index order, with no other beat between them
  taken_first_beat_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni || matrix_in_reset_i)
      taken_any && !taken_q.open |-> taken_beat.index == '0);

  taken_next_beat_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni || matrix_in_reset_i)
      taken_any && taken_q.open |-> taken_continues);

  // No beat of the next entry is taken before the record of the last one leaves
  taken_after_record_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      taken_any && taken_q.done |-> record_take);

  // A record reaches the encoder once, after its last beat, with all its slot rows in order
  assign record_take = item_record;
  assign record_matches = (drain_enc_item.record.column == taken_q.column)
      && (drain_enc_item.record.region == taken_q.region)
      && (drain_enc_item.record.hitmap == taken_q.hitmap)
      && (drain_enc_item.record.layout == taken_q.layout)
      && (drain_enc_item.record.slots == taken_q.slots);

  record_whole_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      record_take |-> taken_q.done && record_matches);

  // The record is made in the cycle its last beat is taken, so it is offered in the next one
  assign taken_last = taken_any && entry_ends(
      taken_beat.hitmap, taken_beat.layout, taken_beat.index
  );

  record_offered_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      taken_last && !matrix_in_reset_i |=>
      drain_enc_item_valid && (drain_enc_item.kind == ITEM_RECORD));

  // Held beats stay out of the encoder, and an event starts with nothing held
  record_held_quiet_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      drain_stage_held |-> !drain_enc_item_valid);

  record_start_clean_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_take && (drain_enc_item.kind == ITEM_START) |-> !drain_held_valid && !taken_q.done);

  record_four_beats_c :
  cover property (@(posedge clk_480_i) disable iff (!rst_ni)
      record_take && (32'(taken_q.index) == EntrySlotRowsMax - 1));

  record_cut_c :
  cover property (@(posedge clk_480_i) disable iff (!rst_ni) matrix_in_reset_i && taken_q.open);

  // ---------------------------------------------------------------------------
  // Column last records

  // The record whose last beat is its column's last beat is marked, and no other
  record_column_last_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      record_take |-> drain_enc_item.record.column_last == taken_q.last);

  // Follow the columns of the event that sent records and the ones that sent their last record
  always_comb begin
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      record_column[column] = record_take
          && (drain_enc_item.record.column == CoreColWidth'(column));
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_columns_q   <= '0;
      column_last_seen_q <= '0;
    end else if (item_take && (drain_enc_item.kind == ITEM_START)) begin
      record_columns_q   <= '0;
      column_last_seen_q <= '0;
    end else begin
      record_columns_q <= record_columns_q | record_column;
      if (drain_enc_item.record.column_last) begin
        column_last_seen_q <= column_last_seen_q | record_column;
      end
    end
  end

  // A column sends no record after its last one, so at most one record per column is marked
  record_after_column_last_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      (record_column & column_last_seen_q) == '0);

  // Every column that sent records has marked its last one, unless a matrix reset cut the event
  record_column_last_end_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_take && (drain_enc_item.kind == ITEM_END) && !drain_enc_item.info.matrix_reset |->
      (record_columns_q & ~column_last_seen_q) == '0);

  record_column_last_beats_c :
  cover property (@(posedge clk_480_i) disable iff (!rst_ni)
      record_take && drain_enc_item.record.column_last && (taken_q.index != '0));

  // ---------------------------------------------------------------------------
  // Clustered events

  // The cluster enable is sampled in the cycle the read is taken; frame events and discard reads
  // are never clustered
  assign take_clustered = cfg_cluster_i && !(desc_pop_desc.owner && desc_pop_desc.stream)
      && !(desc_pop_desc.owner && desc_pop_desc.discard);

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_clustered_q <= 1'b0;
    end else if (read_take) begin
      take_clustered_q <= take_clustered;
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_clustered_q <= 1'b0;
    end else if (item_take && (drain_enc_item.kind == ITEM_START)) begin
      item_clustered_q <= drain_enc_item.info.clustered;
    end
  end

  item_clustered_start_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_take && (drain_enc_item.kind == ITEM_START) |->
      drain_enc_item.info.clustered == take_clustered_q);

  // The end repeats the flag of the start
  item_clustered_end_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_take && (drain_enc_item.kind == ITEM_END) |->
      drain_enc_item.info.clustered == item_clustered_q);

  item_clustered_kind_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      item_take && (drain_enc_item.kind != ITEM_RECORD) && drain_enc_item.info.clustered |->
      !drain_enc_item.info.stream && !drain_enc_item.info.silent);

  item_clustered_c :
  cover property (@(posedge clk_480_i) disable iff (!rst_ni) record_take && item_clustered_q);

  // Nothing is accepted in reset
  reset_quiet_a :
  assert property (@(posedge clk_480_i) rst_ni || (!evb_trig_desc_ready_o && !evb_trig_issue_ok_o));

endmodule

bind jr_evb jr_evb_chk #(
    .NUM_CORE_COLS(NUM_CORE_COLS)
) u_jr_evb_chk (
    .clk_480_i                (clk_480_i),
    .rst_ni                   (rst_ni),
    .bx_phase_i               (bx_phase_i),
    .matrix_in_reset_i        (matrix_in_reset_i),
    .cfg_cluster_i            (cfg_i.cluster),
    .col_evb_beat_i           (col_evb_beat_i),
    .evb_col_credit_o         (evb_col_credit_o),
    .trig_evb_desc_valid_i    (trig_evb_desc_valid_i),
    .trig_evb_desc_i          (trig_evb_desc_i),
    .evb_trig_desc_ready_o    (evb_trig_desc_ready_o),
    .evb_trig_issue_ok_o      (evb_trig_issue_ok_o),
    .evb_trig_tag_free_valid_o(evb_trig_tag_free_valid_o),
    .evb_trig_tag_free_tag_o  (evb_trig_tag_free_tag_o),
    .col_push_valid           (col_push_valid),
    .col_push_ready           (col_push_ready),
    .col_push                 (col_push),
    .col_last_push            (col_last_push),
    .col_head_valid           (col_head_valid),
    .col_head                 (col_head),
    .drain_col_pop            (drain_col_pop),
    .drain_desc_pop           (drain_desc_pop),
    .desc_pop_valid           (desc_pop_valid),
    .desc_pop_desc            (desc_pop_desc),
    .col_outstanding_q        (col_outstanding_q),
    .desc_issue               (desc_issue),
    .drain_enc_item_valid     (drain_enc_item_valid),
    .drain_enc_item           (drain_enc_item),
    .enc_drain_item_ready     (enc_drain_item_ready),
    .col_push_beat            (col_push_beat),
    .drain_stage_held         (u_drain.stage_held),
    .drain_held_valid         (u_drain.held_valid_q)
);
