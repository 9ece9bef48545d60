// Trigger broadcast and BCID

module jr_trig_bcast
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                bx_valid_i,
    input  logic           [    PhaseWidth-1:0] bx_phase_i,
    input  logic           [       TsWidth-1:0] bx_ts_i,
    input  logic           [  LatencyWidth-1:0] cfg_bcast_latency_i,
    input  logic                                matrix_in_reset_i,
    input  logic                                cmd_bcast_bcr_i,
    input  logic                                table_bcast_positions_valid_i,
    input  trig_position_t [FramePositions-1:0] table_bcast_positions_i,
    input  stream_trig_t                        stream_bcast_trig_i,
    input  frame_take_t                         stream_bcast_take_i,
    output logic           [FramePositions-1:0] bcast_table_stream_bcs_o,
    output logic           [     BcidWidth-1:0] bcast_stream_bcid_o,
    input  logic                                queue_bcast_read_valid_i,
    input  logic           [      TagWidth-1:0] queue_bcast_read_tag_i,
    input  logic           [   PhasesPerBc-1:0] cal_trig_inject_samples_i,
    output logic           [  BcCountWidth-1:0] bcast_bc_count_o,
    output logic                                bcast_table_bcid_valid_o,
    output logic                                bcast_table_bcid_write_o,
    output logic           [      TagWidth-1:0] bcast_table_bcid_tag_o,
    output logic           [     BcidWidth-1:0] bcast_table_bcid_o,
    output logic           [   BeatTsWidth-1:0] bcast_table_first_ts_o,
    output logic                                bcast_table_matrix_reset_o,
    output bcast_t                              trig_col_bcast_o
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  localparam int unsigned OffsetWidth = HistoryOffsetWidth;
  localparam int unsigned NumBlocks = HistoryBlocks;
  localparam logic [HistoryWidth-1:0] DistanceMax = '1;

  // Frame positions reach the slots in phase 11 of the decode BC, which is BC c + 4 for command
  // BC c, and go out 2 to 5 BCs later. The internal trigger of BC c enters the slot above them
  // in phase 11 of BC c, as if it were position 4 of that BC's decode.
  localparam int unsigned DecodeLag = 4;
  localparam int unsigned StreamSlot = FramePositions + 1;
  localparam int unsigned FirstWordBcs = 2;

  // Trigger timestamps name the hit label of the window, RegionWindowDelay BCs after it
  localparam int unsigned TsLag = TrigDelayK - RegionWindowDelay;

  typedef struct packed {
    logic                    valid;
    logic                    stream;
    logic                    first;
    logic                    accepted;
    logic [TagWidth-1:0]     tag;
    logic [TsWidth-1:0]      trig_ts;
    logic [HistoryWidth-1:0] window;
  } slot_t;

  typedef history_block_t block_t;

  localparam int unsigned BlockDataWidth = $bits(block_t);

  typedef struct packed {
    logic bcr;
    logic matrix_reset;
  } seen_t;

  typedef struct packed {
    logic [BcCountWidth-1:0] next;
    logic [BcCountWidth-1:0] count;
  } bc_counts_t;

  localparam bc_counts_t CountsReset = '{next: BcCountWidth'(1), count: '0};

  logic                          bc_end;
  bc_counts_t                    counts;
  bc_counts_t                    counts_d;
  logic       [BcCountWidth-1:0] bc_count_q;
  logic       [HistoryWidth-1:0] history_now;
  logic       [ OffsetWidth-1:0] offset_now;
  logic       [     TsWidth-1:0] ts_base_q;
  logic       [HistoryWidth-1:0] window_base_q;
  slot_t      [    StreamSlot:1] slot_q;
  slot_t      [    StreamSlot:1] slot_d;
  logic       [FramePositions:1] slot_stream;
  logic       [     TsWidth-1:0] stream_ts;
  logic       [HistoryWidth-1:0] stream_window_q;
  logic                          slot_enable;
  seen_t                         seen_q;
  seen_t                         seen_d;
  logic                          bcr_seen_q;
  logic       [   BcidWidth-1:0] bcid_now_q;
  logic       [   BcidWidth-1:0] bcid_now_d;
  block_t                        block_q;
  block_t                        block_d;
  logic       [   NumBlocks-1:0] block_valid_q;
  logic       [   NumBlocks-1:0] block_valid_d;
  block_t     [   NumBlocks-1:0] history_q;
  block_t     [   NumBlocks-1:0] history_d;
  logic       [   BcidWidth-1:0] window_bcid_q;
  logic       [   BcidWidth-1:0] stream_bcid_q;
  logic       [HistoryWidth-1:0] window_distance;
  logic                          reset_seen_q;
  logic       [HistoryWidth-1:0] since_reset_q;
  logic       [HistoryWidth-1:0] since_reset_d;
  bcast_t                        bcast_q;
  bcast_t                        bcast_d;

  assign bc_end   = bx_valid_i && (bx_phase_i == LastPhase);

  // ---------------------------------------------------------------------------
  // BC counter of the periphery

  // Keep the next count ready in a register of its own. The phase decode arrives late, so it
  // may only select between two registered counts and must not reach the carry chain.
  assign counts_d = '{next: counts.next + 1'b1, count: counts.next};

  jr_tmr_reg #(
      .Width     ($bits(bc_counts_t)),
      .ResetValue(CountsReset)
  ) u_bc_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(bc_end),
      .data_i  (counts_d),
      .data_o  (counts)
  );

  assign bc_count_q  = counts.count;

  assign history_now = bc_count_q[HistoryWidth-1:0];
  assign offset_now  = history_now[OffsetWidth-1:0];

  // ---------------------------------------------------------------------------
  // Trigger slots, one per coming BC

  // Label of the first word's window and the window itself, from the latency at decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_base_q     <= '0;
      window_base_q <= '0;
    end else begin
      ts_base_q <= bx_ts_i + TsWidth'(FirstWordBcs) - TsWidth'(cfg_bcast_latency_i)
          - TsWidth'(TsLag);
      window_base_q <= history_now - HistoryWidth'(DecodeLag) - HistoryWidth'(cfg_bcast_latency_i);
    end
  end

  // Keep the internal trigger already in the slot of a position whose BC lies in the stream, so
  // that position is ignored
  always_comb begin
    for (int unsigned position = 0; position < FramePositions; position++) begin
      slot_stream[position+1] = slot_q[position+2].stream;
    end
  end

  assign stream_ts = ts_base_q + TsWidth'(FramePositions);

  always_comb begin
    slot_d = slot_q;
    if (bc_end) begin
      for (int unsigned slot = 1; slot < StreamSlot; slot++) begin
        slot_d[slot] = slot_q[slot+1];
      end
      slot_d[StreamSlot] = '0;
      if (stream_bcast_trig_i.valid) begin
        slot_d[StreamSlot] = '{
            valid: 1'b1,
            stream: 1'b1,
            first: stream_bcast_trig_i.first,
            accepted: stream_bcast_trig_i.accepted,
            tag: stream_bcast_trig_i.tag,
            trig_ts: stream_ts,
            window: window_base_q + HistoryWidth'(FramePositions)
        };
      end
    end
    if (table_bcast_positions_valid_i) begin
      for (int unsigned position = 0; position < FramePositions; position++) begin
        if (!slot_stream[position+1]) begin
          slot_d[position+1].valid = table_bcast_positions_i[position].valid;
          slot_d[position+1].stream = 1'b0;
          slot_d[position+1].first = 1'b0;
          slot_d[position+1].accepted = table_bcast_positions_i[position].accepted;
          slot_d[position+1].tag = table_bcast_positions_i[position].tag;
          slot_d[position+1].trig_ts = ts_base_q + TsWidth'(position);
          slot_d[position+1].window = window_base_q + HistoryWidth'(position);
        end
      end
    end

    // The tag search of a frame ends in the BC after its first window was named
    if (stream_bcast_take_i.valid) begin
      slot_d[StreamSlot].accepted = stream_bcast_take_i.found;
      slot_d[StreamSlot].tag = stream_bcast_take_i.tag;
    end
  end

  assign slot_enable = bc_end || table_bcast_positions_valid_i || stream_bcast_take_i.valid;

  jr_tmr_reg #(
      .Width     ($bits(slot_d)),
      .ResetValue('0)
  ) u_slots (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(slot_enable),
      .data_i  (slot_d),
      .data_o  (slot_q)
  );

  // ---------------------------------------------------------------------------
  // BCR history

  // Keep the BCR and the matrix reset seen in this BC; an upset BCR flag would restart the
  // BCID counter
  always_comb begin
    seen_d = seen_q;
    if (cmd_bcast_bcr_i || bc_end) begin
      seen_d.bcr = cmd_bcast_bcr_i;
    end
    if (bc_end || matrix_in_reset_i) begin
      seen_d.matrix_reset = matrix_in_reset_i && !bc_end;
    end
  end

  jr_tmr_reg #(
      .Width     ($bits(seen_t)),
      .ResetValue('0)
  ) u_seen (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .data_i  (seen_d),
      .data_o  (seen_q)
  );

  assign bcr_seen_q   = seen_q.bcr;
  assign reset_seen_q = seen_q.matrix_reset;

  // Count the BCID of the command timeline; a BCR decoded in a BC makes that BC BCID 0
  assign bcid_now_d   = bcr_seen_q ? BcidWidth'(1) : bcid_now_q + 1'b1;

  jr_tmr_reg #(
      .Width     (BcidWidth),
      .ResetValue('0)
  ) u_bcid_now (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(bc_end),
      .data_i  (bcid_now_d),
      .data_o  (bcid_now_q)
  );

  // Add this BC's mark to the current word, which is written back every BC
  always_comb begin
    block_d = block_q;
    if (offset_now == '0) begin
      block_d.first_bcid = bcid_now_q;
      block_d.marks = '0;
    end
    block_d.marks[offset_now] = bcr_seen_q;
  end

  jr_tmr_reg #(
      .Width     (BlockDataWidth),
      .ResetValue('0)
  ) u_block (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(bc_end),
      .data_i  (block_d),
      .data_o  (block_q)
  );

  // Mark the words written since the reset
  always_comb begin
    block_valid_d = block_valid_q;
    if (offset_now == '0) begin
      block_valid_d[history_now[HistoryWidth-1:OffsetWidth]] = 1'b1;
    end
  end

  jr_tmr_reg #(
      .Width     (NumBlocks),
      .ResetValue('0)
  ) u_block_valid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(bc_end),
      .data_i  (block_valid_d),
      .data_o  (block_valid_q)
  );

  // Write the current word into the history every BC. Each copy of every word reloads from its
  // own vote in every cycle, so an upset in one copy is repaired at the next clock edge.
  always_comb begin
    history_d = history_q;
    history_d[history_now[HistoryWidth-1:OffsetWidth]] = block_d;
  end

  jr_tmr_reg #(
      .Width     (NumBlocks * BlockDataWidth),
      .ResetValue('0)
  ) u_history (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(bc_end),
      .data_i  (history_d),
      .data_o  (history_q)
  );

  // ---------------------------------------------------------------------------
  // BCID of the window of the trigger that goes out next, over three cycles

  jr_trig_lookup u_slot_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .history_i    (history_q),
      .block_valid_i(block_valid_q),
      .window_i     (slot_q[1].window),
      .bcid_o       (window_bcid_q)
  );

  // ---------------------------------------------------------------------------
  // BCID of the window that the stream names in this BC, ready from phase 4

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_window_q <= '0;
    end else begin
      stream_window_q <= history_now - HistoryWidth'(cfg_bcast_latency_i);
    end
  end

  jr_trig_lookup u_stream_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .history_i    (history_q),
      .block_valid_i(block_valid_q),
      .window_i     (stream_window_q),
      .bcid_o       (stream_bcid_q)
  );

  assign bcast_stream_bcid_o = stream_bcid_q;
  assign bcast_table_stream_bcs_o = slot_stream;

  // ---------------------------------------------------------------------------
  // BCs since the last BC in which the matrix was seen in reset

  always_comb begin
    since_reset_d = since_reset_q;
    if (reset_seen_q || matrix_in_reset_i) begin
      since_reset_d = '0;
    end else if (since_reset_q != DistanceMax) begin
      since_reset_d = since_reset_q + 1'b1;
    end
  end

  jr_tmr_reg #(
      .Width     (HistoryWidth),
      .ResetValue(DistanceMax)
  ) u_since_reset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(bc_end),
      .data_i  (since_reset_d),
      .data_o  (since_reset_q)
  );

  // Record BCID and reset flag of the trigger that goes out next. Its window is at or before
  // the last BC with the matrix in reset when it lies further back than that BC.
  assign window_distance = history_now - slot_q[1].window;

  // Record the BCID and timestamp of a frame from its first window only
  assign bcast_table_bcid_valid_o = bc_end && slot_q[1].valid && slot_q[1].accepted;
  assign bcast_table_bcid_write_o = !slot_q[1].stream || slot_q[1].first;
  assign bcast_table_bcid_tag_o = slot_q[1].tag;
  assign bcast_table_bcid_o = window_bcid_q;
  assign bcast_table_first_ts_o = slot_q[1].trig_ts[BeatTsWidth-1:0];
  assign bcast_table_matrix_reset_o = matrix_in_reset_i || reset_seen_q
      || (window_distance > since_reset_q);

  // ---------------------------------------------------------------------------
  // Broadcast word, changed only as a BC starts

  always_comb begin
    bcast_d.ts = bx_ts_i + 1'b1;
    bcast_d.trig_valid = slot_q[1].valid;
    bcast_d.trig_ts = slot_q[1].trig_ts;
    bcast_d.trig_tag = slot_q[1].tag;
    bcast_d.trig_discard = slot_q[1].valid && !slot_q[1].accepted;
    bcast_d.read_valid = queue_bcast_read_valid_i;
    bcast_d.read_tag = queue_bcast_read_valid_i ? queue_bcast_read_tag_i : '0;
    bcast_d.inject_samples = cal_trig_inject_samples_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_q <= '0;
    end else if (bc_end) begin
      bcast_q <= bcast_d;
    end
  end

  assign bcast_bc_count_o = bc_count_q;
  assign trig_col_bcast_o = bcast_q;

endmodule
