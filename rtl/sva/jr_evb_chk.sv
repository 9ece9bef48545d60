// Event builder checker

module jr_evb_chk
  import jr_pkg::*;
  import jr_evb_pkg::*;
#(
    parameter  int unsigned NUM_CORE_COLS    = 2,
    localparam int unsigned OutstandingWidth = $clog2(SegTagQueueDepth + 1),
    localparam int unsigned QueueIndexWidth  = $clog2(SegTagQueueDepth)
) (
    input logic                                                    clk_480_i,
    input logic                                                    rst_ni,
    input logic       [      PhaseWidth-1:0]                       bx_phase_i,
    input logic                                                    matrix_in_reset_i,
    input col_beat_t  [   NUM_CORE_COLS-1:0]                       col_evb_beat_i,
    input logic       [   NUM_CORE_COLS-1:0][  ColCreditWidth-1:0] evb_col_credit_o,
    input logic                                                    trig_evb_desc_valid_i,
    input read_desc_t                                              trig_evb_desc_i,
    input logic                                                    evb_trig_desc_ready_o,
    input logic                                                    evb_trig_issue_ok_o,
    input logic                                                    evb_trig_tag_free_valid_o,
    input logic       [        TagWidth-1:0]                       evb_trig_tag_free_tag_o,
    input logic       [   NUM_CORE_COLS-1:0]                       col_push_valid,
    input logic       [   NUM_CORE_COLS-1:0]                       col_push_ready,
    input logic       [   NUM_CORE_COLS-1:0]                       col_push,
    input logic       [   NUM_CORE_COLS-1:0]                       col_last_push,
    input logic       [   NUM_CORE_COLS-1:0]                       col_head_valid,
    input evb_beat_t  [   NUM_CORE_COLS-1:0]                       col_head,
    input logic       [   NUM_CORE_COLS-1:0]                       drain_col_pop,
    input logic                                                    drain_desc_pop,
    input logic                                                    desc_pop_valid,
    input logic       [   NUM_CORE_COLS-1:0][OutstandingWidth-1:0] col_outstanding_q,
    input logic                                                    desc_issue,
    input logic                                                    drain_enc_item_valid,
    input evb_item_t                                               drain_enc_item,
    input logic                                                    enc_drain_item_ready,
    input logic                                                    drain_stage_is_beat,
    input logic                                                    drain_stage_second,
    input logic       [RegionIndexWidth-1:0]                       drain_stage_region,
    input logic       [     BeatTsWidth-1:0]                       drain_stage_ts,
    input logic                                                    drain_half_valid,
    input logic       [RegionIndexWidth-1:0]                       drain_half_region,
    input logic       [     BeatTsWidth-1:0]                       drain_half_ts
);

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

  desc_hold_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni)
      trig_evb_desc_valid_i && !evb_trig_desc_ready_o |=>
      trig_evb_desc_valid_i && $stable(
      trig_evb_desc_i
  ));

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

  // A second beat joins the held first beat of its own entry
  beat_second_held_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_ni || matrix_in_reset_i)
      drain_stage_is_beat && drain_stage_second |->
      drain_half_valid && (drain_half_region == drain_stage_region) &&
      (drain_half_ts == drain_stage_ts));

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
    .col_outstanding_q        (col_outstanding_q),
    .desc_issue               (desc_issue),
    .drain_enc_item_valid     (drain_enc_item_valid),
    .drain_enc_item           (drain_enc_item),
    .enc_drain_item_ready     (enc_drain_item_ready),
    .drain_stage_is_beat      (u_drain.stage_is_beat),
    .drain_stage_second       (u_drain.stage_second_q),
    .drain_stage_region       (u_drain.stage_item_q.record.region),
    .drain_stage_ts           (u_drain.stage_ts_q),
    .drain_half_valid         (u_drain.half_valid_q),
    .drain_half_region        (u_drain.half_region_q),
    .drain_half_ts            (u_drain.half_ts_q)
);
