// Event builder column drain

module jr_evb_drain
  import jr_pkg::*;
  import jr_evb_pkg::*;
#(
    parameter int unsigned NUM_CORE_COLS = 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           matrix_in_reset_i,
    input  logic                           out_drain_busy_i,
    input  logic                           cfg_drain_tot_suppress_i,
    input  logic                           cfg_drain_toa_enable_i,
    input  logic                           cfg_drain_cluster_i,
    input  logic       [ SizeCapWidth-1:0] cfg_drain_size_cap_i,
    input  logic                           desc_drain_valid_i,
    input  read_desc_t                     desc_drain_desc_i,
    input  logic                           desc_drain_stale_i,
    output logic                           drain_desc_pop_o,
    input  logic       [NUM_CORE_COLS-1:0] col_drain_head_valid_i,
    input  evb_beat_t  [NUM_CORE_COLS-1:0] col_drain_head_i,
    output logic       [NUM_CORE_COLS-1:0] drain_col_pop_o,
    output logic                           drain_enc_item_valid_o,
    output evb_item_t                      drain_enc_item_o,
    input  logic                           enc_drain_item_ready_i
);

  localparam logic [NUM_CORE_COLS-1:0] AllColumns = '1;
  localparam int unsigned HeldRows = EntrySlotRowsMax - 1;

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_FIRST,
    DRAIN_STREAM,
    DRAIN_END
  } drain_state_e;

  drain_state_e                                                     state_q;
  drain_state_e                                                     state_d;
  logic                                                             state_enable;
  read_desc_t                                                       desc_q;
  logic                                                             clustered_q;
  logic                                                             closed_q;
  logic                                                             closed_d;
  logic                                                             closed_enable;
  logic         [ NUM_CORE_COLS-1:0]                                done_q;
  logic         [ NUM_CORE_COLS-1:0]                                done_d;
  logic                                                             advance;
  logic                                                             start_event;
  logic                                                             close_owner;
  logic                                                             cut_event;
  logic                                                             stream;
  logic                                                             end_event;
  logic         [ NUM_CORE_COLS-1:0]                                head_marker;
  logic         [ NUM_CORE_COLS-1:0]                                head_data;
  logic         [ NUM_CORE_COLS-1:0]                                head_last;
  logic         [ NUM_CORE_COLS-1:0]                                pass;
  logic         [ NUM_CORE_COLS-1:0]                                pass_below;
  logic         [ NUM_CORE_COLS-1:0]                                beat_column;
  logic         [ NUM_CORE_COLS-1:0]                                pop_data;
  logic         [ NUM_CORE_COLS-1:0]                                through;
  logic         [ NUM_CORE_COLS-1:0]                                through_below;
  logic         [ NUM_CORE_COLS-1:0]                                pop_empty;
  logic         [ NUM_CORE_COLS-1:0]                                done_now;
  logic                                                             pop_any;
  evb_beat_t                                                        pop_beat;
  logic         [  CoreColWidth-1:0]                                pop_column;
  evb_event_t                                                       start_info;
  evb_event_t                                                       end_info;
  evb_item_t                                                        stage_item_d;
  logic                                                             stage_valid_q;
  logic                                                             stage_valid_d;
  evb_item_t                                                        stage_item_q;
  logic                                                             stage_entry_last_q;
  logic         [BeatIndexWidth-1:0]                                stage_index_q;
  logic         [   BeatTsWidth-1:0]                                stage_ts_q;
  logic                                                             stage_is_beat;
  logic                                                             stage_held;
  logic                                                             held_valid_q;
  logic                                                             held_valid_d;
  logic                                                             held_enable;
  logic         [      HeldRows-1:0]                                held_row_enable;
  logic         [      HeldRows-1:0][SlotsPerRow-1:0][TotWidth-1:0] held_rows_q;
  logic                                                             start_stream;
  logic                                                             start_silent;
  logic                                                             start_clustered;
  logic                                                             end_stream;
  evb_record_t                                                      stage_record;

  // Flag the columns whose lower neighbours are all set, in a log-depth prefix
  function automatic logic [NUM_CORE_COLS-1:0] below_all(input logic [NUM_CORE_COLS-1:0] flags);
    logic [NUM_CORE_COLS-1:0] blocked;
    blocked = ~flags;
    for (int unsigned shift = 1; shift < NUM_CORE_COLS; shift = shift * 2) begin
      blocked = blocked | (blocked << shift);
    end
    return ~(blocked << 1);
  endfunction

  // Stage register frees when the encoder takes its item
  assign advance = !stage_valid_q || enc_drain_item_ready_i;

  // Take next descriptor
  assign start_event = (state_q == DRAIN_IDLE) && desc_drain_valid_i && advance;
  assign drain_desc_pop_o = start_event;

  // Close an owner read whose tag the matrix reset wiped
  assign close_owner = desc_drain_desc_i.owner && (desc_drain_stale_i || matrix_in_reset_i);

  // Cut an event that still waits for beats when the matrix resets
  assign cut_event = matrix_in_reset_i && (state_q inside {DRAIN_FIRST, DRAIN_STREAM})
      && (done_q != AllColumns);

  // Take beats from the second cycle after the start, and send the end one cycle after the
  // cycle in which the last column finished. An event without beats passes through one
  // stream cycle as well, so every event spends at least four cycles in the builder.
  assign stream = (state_q == DRAIN_STREAM) && advance;
  assign end_event = (state_q == DRAIN_END) && advance;

  always_comb begin
    state_d = state_q;
    if (cut_event) begin
      state_d = DRAIN_END;
    end else if (start_event) begin
      state_d = DRAIN_FIRST;
    end else if ((state_q == DRAIN_FIRST) && advance) begin
      state_d = DRAIN_STREAM;
    end else if (stream && (done_now == AllColumns)) begin
      state_d = DRAIN_END;
    end else if (end_event) begin
      state_d = DRAIN_IDLE;
    end
  end

  assign state_enable = state_d != state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DRAIN_IDLE;
    end else if (state_enable) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q      <= '0;
      clustered_q <= 1'b0;
    end else if (start_event) begin
      desc_q      <= desc_drain_desc_i;
      clustered_q <= start_clustered;
    end
  end

  // Track closing by matrix reset
  always_comb begin
    closed_d = closed_q;
    if (start_event) begin
      closed_d = close_owner;
    end else if ((state_q != DRAIN_IDLE) && matrix_in_reset_i) begin
      closed_d = 1'b1;
    end
  end

  assign closed_enable = start_event || matrix_in_reset_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= 1'b0;
    end else if (closed_enable) begin
      closed_q <= closed_d;
    end
  end

  // Gather head flags
  always_comb begin
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      head_marker[column] = col_drain_head_valid_i[column] && col_drain_head_i[column].empty;
      head_data[column]   = col_drain_head_valid_i[column] && !col_drain_head_i[column].empty;
      head_last[column]   = col_drain_head_i[column].last;
    end
  end

  // Find the lowest column that can not be passed over
  assign pass = done_q | head_marker;
  assign pass_below = below_all(pass);
  assign beat_column = pass_below & ~pass;

  // Take one data beat there
  assign pop_data = beat_column & head_data & {NUM_CORE_COLS{stream}};

  // Pass the empty markers below that column, and above it after its last beat
  assign through = pass | (pop_data & head_last);
  assign through_below = below_all(through);
  assign pop_empty = head_marker & ~done_q & through_below & {NUM_CORE_COLS{stream}};

  assign drain_col_pop_o = pop_empty | pop_data;

  // Mark columns whose last beat leaves now
  assign done_now = done_q | pop_empty | (pop_data & head_last);

  always_comb begin
    done_d = done_now;
    if (start_event) begin
      done_d = close_owner || !desc_drain_desc_i.owner ? AllColumns : '0;
    end else if (matrix_in_reset_i) begin
      done_d = AllColumns;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= AllColumns;
    end else begin
      done_q <= done_d;
    end
  end

  // Multiplex the head of the beat column
  always_comb begin
    pop_beat   = '0;
    pop_column = '0;
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      if (beat_column[column]) begin
        pop_beat   = pop_beat | col_drain_head_i[column];
        pop_column = pop_column | CoreColWidth'(column);
      end
    end
  end

  // Take no record while a matrix reset flushes the FIFOs
  assign pop_any = (|pop_data) && !matrix_in_reset_i;

  // Build event start and end fields; only the owner read of a frame is a frame event
  assign start_stream = desc_drain_desc_i.owner && desc_drain_desc_i.stream;
  assign start_silent = desc_drain_desc_i.owner && desc_drain_desc_i.discard;
  assign end_stream = desc_q.owner && desc_q.stream;

  // Sample the cluster enable with BUSY; frame events and discard reads are never clustered
  assign start_clustered = cfg_drain_cluster_i && !start_stream && !start_silent;

  always_comb begin
    start_info = '0;
    start_info.tag = desc_drain_desc_i.tag;
    start_info.bcid = desc_drain_desc_i.bcid;
    start_info.busy = out_drain_busy_i;
    start_info.tag_unknown = !desc_drain_desc_i.owner;
    start_info.matrix_reset = desc_drain_desc_i.matrix_reset;
    start_info.tot_present = !cfg_drain_tot_suppress_i;
    start_info.toa_present = cfg_drain_toa_enable_i;
    start_info.stream = start_stream;
    start_info.frame_code = start_stream ? desc_drain_desc_i.frame_code : '0;
    start_info.clustered = start_clustered;
    start_info.silent = start_silent;
    start_info.free_tag = desc_drain_desc_i.owner;
  end

  always_comb begin
    end_info = '0;
    end_info.tag = desc_q.tag;
    end_info.bcid = desc_q.bcid;
    end_info.tag_unknown = !desc_q.owner;
    end_info.matrix_reset = desc_q.matrix_reset || (desc_q.owner && closed_q);
    end_info.stream = end_stream;
    end_info.frame_code = end_stream ? desc_q.frame_code : '0;
    end_info.clustered = clustered_q;
    end_info.silent = desc_q.owner && desc_q.discard;
    end_info.free_tag = desc_q.owner;
  end

  // Load the stage register
  always_comb begin
    stage_item_d  = '0;
    stage_valid_d = 1'b0;
    if (start_event) begin
      stage_item_d.kind = ITEM_START;
      stage_item_d.info = start_info;
      stage_item_d.size_cap = cfg_drain_size_cap_i;
      stage_valid_d = 1'b1;
    end else if (end_event) begin
      stage_item_d.kind = ITEM_END;
      stage_item_d.info = end_info;
      stage_valid_d = 1'b1;
    end else if (pop_any) begin
      stage_item_d.kind = ITEM_RECORD;
      stage_item_d.record.column = pop_column;
      stage_item_d.record.column_last = pop_beat.last;
      stage_item_d.record.region = pop_beat.region;
      stage_item_d.record.hitmap = pop_beat.hitmap;
      stage_item_d.record.layout = pop_beat.layout;
      stage_item_d.record.slots[SlotsPerRow-1:0] = pop_beat.slots;
      stage_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (advance) begin
      stage_valid_q <= stage_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      stage_item_q       <= stage_item_d;
      stage_entry_last_q <= pop_beat.entry_last;
      stage_index_q      <= pop_beat.index;
      stage_ts_q         <= pop_beat.ts;
    end
  end

  // Hold every beat of an entry before its last one
  assign stage_is_beat = stage_valid_q && (stage_item_q.kind == ITEM_RECORD);
  assign stage_held = stage_is_beat && !stage_entry_last_q;

  // Drop held beats at the event end, as a matrix reset may have flushed the rest of the entry
  always_comb begin
    held_valid_d = held_valid_q;
    if (stage_held) begin
      held_valid_d = 1'b1;
    end else if (stage_is_beat || (stage_item_q.kind == ITEM_END)) begin
      held_valid_d = 1'b0;
    end
  end

  assign held_enable = stage_valid_q && enc_drain_item_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (held_enable) begin
      held_valid_q <= held_valid_d;
    end
  end

  // Keep slot row k of the entry from its beat k
  for (genvar row = 0; row < HeldRows; row++) begin : g_held_row
    assign held_row_enable[row] = held_enable && stage_held &&
        (stage_index_q == BeatIndexWidth'(row));

    always_ff @(posedge clk_i) begin
      if (held_row_enable[row]) begin
        held_rows_q[row] <= stage_item_q.record.slots[SlotsPerRow-1:0];
      end
    end
  end

  // Place the last beat's slot row behind the held ones, and clear the rows above it
  always_comb begin
    stage_record = stage_item_q.record;
    for (int unsigned row = 0; row < EntrySlotRowsMax; row++) begin
      if (row == 32'(stage_index_q)) begin
        stage_record.slots[row*SlotsPerRow+:SlotsPerRow] =
            stage_item_q.record.slots[SlotsPerRow-1:0];
      end else if ((row < 32'(stage_index_q)) && (row < HeldRows)) begin
        stage_record.slots[row*SlotsPerRow+:SlotsPerRow] = held_rows_q[row];
      end else begin
        stage_record.slots[row*SlotsPerRow+:SlotsPerRow] = '0;
      end
    end

    // Take the window offset after the stage register, so the column mux in front of it
    // gains no subtract
    stage_record.offset = end_stream ? stage_ts_q - desc_q.first_ts : '0;
  end

  assign drain_enc_item_valid_o = stage_valid_q && !stage_held;

  always_comb begin
    drain_enc_item_o = stage_item_q;
    if (stage_item_q.kind == ITEM_RECORD) begin
      drain_enc_item_o.record = stage_record;
    end
  end

endmodule
