// Tag table

module jr_trig_table
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                bx_valid_i,
    input  logic           [    PhaseWidth-1:0] bx_phase_i,
    input  logic           [  BcCountWidth-1:0] bcast_table_bc_count_i,
    input  logic           [              15:0] cfg_table_tag_timeout_i,
    input  logic                                matrix_in_reset_i,
    input  cmd_trig_t                           cmd_table_trigger_i,
    input  logic           [FramePositions-1:0] bcast_table_stream_bcs_i,
    input  frame_take_t                         stream_table_take_i,
    input  logic                                stream_table_start_valid_i,
    input  logic                                stream_table_refresh_valid_i,
    input  logic                                stream_table_read_valid_i,
    input  logic           [      TagWidth-1:0] stream_table_tag_i,
    input  logic           [FrameCodeWidth-1:0] stream_table_frame_code_i,
    output logic           [       NumTags-1:0] table_stream_free_o,
    input  logic                                cmd_table_read_valid_i,
    input  logic           [      TagWidth-1:0] cmd_table_read_tag_i,
    input  logic                                queue_table_other_full_i,
    output logic                                table_queue_push_valid_o,
    output read_entry_t                         table_queue_push_o,
    output logic                                table_bcast_positions_valid_o,
    output trig_position_t [FramePositions-1:0] table_bcast_positions_o,
    input  logic                                bcast_table_bcid_valid_i,
    input  logic                                bcast_table_bcid_write_i,
    input  logic           [      TagWidth-1:0] bcast_table_bcid_tag_i,
    input  logic           [     BcidWidth-1:0] bcast_table_bcid_i,
    input  logic           [   BeatTsWidth-1:0] bcast_table_first_ts_i,
    input  logic                                bcast_table_matrix_reset_i,
    input  logic           [      TagWidth-1:0] queue_table_lookup_tag_i,
    output logic           [  BcCountWidth-1:0] table_queue_start_o,
    output logic           [     BcidWidth-1:0] table_queue_bcid_o,
    output logic                                table_queue_matrix_reset_o,
    output logic                                table_queue_stream_o,
    output logic           [FrameCodeWidth-1:0] table_queue_frame_code_o,
    output logic           [   BeatTsWidth-1:0] table_queue_first_ts_o,
    input  logic                                evb_trig_tag_free_valid_i,
    input  logic           [      TagWidth-1:0] evb_trig_tag_free_tag_i,
    output logic           [               2:0] table_cfg_accepted_o,
    output logic           [               2:0] table_cfg_refused_o,
    output logic           [               2:0] table_cfg_ignored_o,
    output logic                                table_cfg_timeout_o,
    output logic                                table_cfg_read_unknown_o,
    output logic                                table_cfg_read_dropped_o,
    output logic           [        TagWidth:0] table_cfg_tags_pending_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumTags / GroupSize;
  localparam int unsigned GroupWidth = $clog2(NumGroups);
  localparam int unsigned MemberWidth = $clog2(GroupSize);
  localparam int unsigned PositionWidth = $clog2(FramePositions);
  localparam int unsigned TimeoutWidth = 16;
  localparam int unsigned SumWidth = $clog2(GroupSize + 1);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  // The trigger of command BC c reaches the matrix in BC c + K, and c is the decode BC minus 4
  // plus the position.
  localparam logic [BcCountWidth-1:0] StartOffset = BcCountWidth'(TrigDelayK - FramePositions);

  // A frame's first window and each later one set the start time in their own BC
  localparam logic [BcCountWidth-1:0] RefreshOffset = BcCountWidth'(TrigDelayK);

  // Frame data of a tag: the stream mark and the frame length code
  typedef struct packed {
    logic                      stream;
    logic [FrameCodeWidth-1:0] frame_code;
  } frame_info_t;

  logic           [       NumTags-1:0][             1:0] state_flat;
  tag_state_e     [       NumTags-1:0]                   state;
  tag_state_e     [       NumTags-1:0]                   state_d;
  logic                                                  state_enable;
  logic           [       NumTags-1:0]                   accept;
  logic           [       NumTags-1:0]                   frame_accept;
  logic           [       NumTags-1:0]                   refresh;
  logic           [FramePositions-1:0]                   position_ignore;
  frame_info_t    [       NumTags-1:0]                   info_q;
  frame_info_t    [       NumTags-1:0]                   info_d;
  logic                                                  info_enable;
  logic           [       NumTags-1:0][ BeatTsWidth-1:0] first_ts_q;
  logic           [       NumTags-1:0][ BeatTsWidth-1:0] first_ts_d;
  logic                                                  bcid_enable;
  logic           [               2:0]                   ignored_q;
  logic           [       NumTags-1:0]                   take;
  logic           [       NumTags-1:0]                   release_tag;
  logic           [FramePositions-1:0]                   position_hit;
  logic           [FramePositions-1:0]                   position_free;
  logic           [FramePositions-1:0]                   position_accept;
  logic           [FramePositions-1:0]                   position_refuse;
  trig_position_t [FramePositions-1:0]                   positions_d;
  logic                                                  positions_valid_q;
  trig_position_t [FramePositions-1:0]                   positions_q;
  logic           [       NumTags-1:0][BcCountWidth-1:0] start_q;
  logic           [       NumTags-1:0][BcCountWidth-1:0] start_d;
  logic                                                  start_enable;
  logic           [       NumTags-1:0][   BcidWidth-1:0] bcid_q;
  logic           [       NumTags-1:0][   BcidWidth-1:0] bcid_d;
  logic           [       NumTags-1:0]                   matrix_reset_q;
  logic           [       NumTags-1:0]                   matrix_reset_d;
  logic                                                  read_pending;
  logic                                                  read_owner;
  logic                                                  read_other;
  logic                                                  read_drop;
  logic                                                  scan_valid;
  logic           [    GroupWidth-1:0]                   scan_group_d;
  logic           [    GroupWidth-1:0]                   scan_group_q;
  logic           [     NumGroups-1:0]                   scan_select_q;
  logic           [     GroupSize-1:0][BcCountWidth-1:0] scan_start;
  logic           [    GroupWidth-1:0]                   scan_group;
  logic                                                  age_valid_q;
  logic           [    GroupWidth-1:0]                   age_group_q;
  logic           [     GroupSize-1:0][BcCountWidth-1:0] age_q;
  logic                                                  expired_valid_q;
  logic           [    GroupWidth-1:0]                   expired_group_q;
  logic           [     GroupSize-1:0]                   expired_q;
  logic           [     GroupSize-1:0]                   expired_pending;
  logic                                                  timeout_take;
  logic           [   MemberWidth-1:0]                   timeout_member;
  logic           [      TagWidth-1:0]                   timeout_tag;
  logic                                                  push_valid_q;
  read_entry_t                                           push_q;
  logic           [               2:0]                   accepted_q;
  logic           [               2:0]                   refused_q;
  logic                                                  timeout_q;
  logic                                                  read_unknown_q;
  logic                                                  read_dropped_q;
  logic           [     NumGroups-1:0][    SumWidth-1:0] busy_sum_q;
  logic           [       NumTags-1:0]                   tag_busy;
  logic           [        TagWidth:0]                   busy_total_d;
  logic           [        TagWidth:0]                   busy_total_q;

  // ---------------------------------------------------------------------------
  // Tag states, triplicated

  jr_tmr_reg #(
      .Width     (2 * NumTags),
      .ResetValue('0)
  ) u_state (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(state_enable),
      .data_i  (state_d),
      .data_o  (state_flat)
  );

  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      state[tag] = tag_state_e'(state_flat[tag]);
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger frame: check the four tags of the frame at once

  always_comb begin
    for (int unsigned position = 0; position < FramePositions; position++) begin
      position_ignore[position] = cmd_table_trigger_i.valid
          && cmd_table_trigger_i.pattern[FramePositions-1-position]
          && bcast_table_stream_bcs_i[position];
      position_hit[position] = cmd_table_trigger_i.valid
          && cmd_table_trigger_i.pattern[FramePositions-1-position]
          && !bcast_table_stream_bcs_i[position];
      position_free[position] = (state[{cmd_table_trigger_i.tag_base,
                                        PositionWidth'(position)}] == TAG_FREE);
      position_accept[position] = position_hit[position] && position_free[position];
      position_refuse[position] = position_hit[position] && !position_free[position];
      positions_d[position].valid = position_hit[position];
      positions_d[position].accepted = position_free[position];
      positions_d[position].tag = {cmd_table_trigger_i.tag_base, PositionWidth'(position)};
    end
  end

  always_comb begin
    accept = '0;
    for (int unsigned position = 0; position < FramePositions; position++) begin
      accept[{cmd_table_trigger_i.tag_base, PositionWidth'(position)}] = position_accept[position];
    end
    frame_accept = '0;
    frame_accept[stream_table_take_i.tag] = stream_table_take_i.valid && stream_table_take_i.found;
    accept = accept | frame_accept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      positions_valid_q <= 1'b0;
    end else begin
      positions_valid_q <= cmd_table_trigger_i.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      positions_q <= '0;
    end else if (cmd_table_trigger_i.valid) begin
      positions_q <= positions_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Read request: the read that finds its tag pending owns it, unless a frame holds the tag

  assign read_pending = (state[cmd_table_read_tag_i] == TAG_PENDING)
      && !info_q[cmd_table_read_tag_i].stream;
  assign read_owner = cmd_table_read_valid_i && read_pending;
  assign read_other = cmd_table_read_valid_i && !read_pending;
  assign read_drop = read_other && queue_table_other_full_i;

  // ---------------------------------------------------------------------------
  // Tag timeout: eight tags per cycle in phases 0 to 7, pushes in phases 2 to 9

  // Decode the scan group a cycle ahead, because the phase input arrives too late to select the
  // start times of the age subtraction. After a realignment of the phase one BC may scan a group
  // twice and skip another, which delays a timeout by one BC.
  assign scan_group_d = (bx_phase_i == LastPhase) ? '0 : bx_phase_i[GroupWidth-1:0] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_group_q <= '0;
    end else begin
      scan_group_q <= scan_group_d;
    end
  end

  // Keep the group select one-hot as well, so no decoder sits in front of the 136 select gates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_select_q <= NumGroups'(1);
    end else begin
      scan_select_q <= NumGroups'(1) << scan_group_d;
    end
  end

  assign scan_valid = bx_valid_i && (bx_phase_i < PhaseWidth'(NumGroups));
  assign scan_group = scan_group_q;

  always_comb begin
    for (int unsigned member = 0; member < GroupSize; member++) begin
      scan_start[member] = '0;
      for (int unsigned group = 0; group < NumGroups; group++) begin
        scan_start[member] |= {BcCountWidth{scan_select_q[group]}}
            & start_q[group*GroupSize+member];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_valid_q <= 1'b0;
      age_group_q <= '0;
    end else begin
      age_valid_q <= scan_valid;
      age_group_q <= scan_group;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned member = 0; member < GroupSize; member++) begin
        age_q[member] <= bcast_table_bc_count_i - scan_start[member];
      end
    end
  end

  // A tag whose trigger has not reached the matrix yet has a negative age, seen as the top bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_valid_q <= 1'b0;
      expired_group_q <= '0;
      expired_q       <= '0;
    end else begin
      expired_valid_q <= age_valid_q;
      expired_group_q <= age_group_q;
      for (int unsigned member = 0; member < GroupSize; member++) begin
        expired_q[member] <= age_valid_q && (cfg_table_tag_timeout_i != '0)
            && !age_q[member][BcCountWidth-1]
            && (age_q[member][TimeoutWidth-1:0] >= cfg_table_tag_timeout_i);
      end
    end
  end

  // Take the lowest expired tag that is still pending; another one waits for the next BC
  always_comb begin
    for (int unsigned member = 0; member < GroupSize; member++) begin
      expired_pending[member] = expired_q[member]
          && (state[{expired_group_q, MemberWidth'(member)}] == TAG_PENDING);
    end
  end

  always_comb begin
    timeout_member = '0;
    for (int member = GroupSize - 1; member >= 0; member--) begin
      if (expired_pending[member]) begin
        timeout_member = MemberWidth'(member);
      end
    end
  end

  assign timeout_take = expired_valid_q && (expired_pending != '0);
  assign timeout_tag  = {expired_group_q, timeout_member};

  // ---------------------------------------------------------------------------
  // Next states

  always_comb begin
    take = '0;
    release_tag = '0;
    if (read_owner) begin
      take[cmd_table_read_tag_i] = 1'b1;
    end
    if (timeout_take) begin
      take[timeout_tag] = 1'b1;
    end
    if (stream_table_read_valid_i) begin
      take[stream_table_tag_i] = 1'b1;
    end
    if (evb_trig_tag_free_valid_i) begin
      release_tag[evb_trig_tag_free_tag_i] = 1'b1;
    end
  end

  // Each change needs its own present state, so two never meet on one tag
  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if (release_tag[tag] && (state[tag] == TAG_READING)) begin
        state_d[tag] = TAG_FREE;
      end else if (accept[tag]) begin
        state_d[tag] = TAG_PENDING;
      end else if (take[tag]) begin
        state_d[tag] = TAG_READING;
      end else begin
        state_d[tag] = state[tag];
      end
    end
  end

  assign state_enable = cmd_table_trigger_i.valid || read_owner || timeout_take
      || evb_trig_tag_free_valid_i || stream_table_take_i.valid || stream_table_read_valid_i;

  // ---------------------------------------------------------------------------
  // Per-tag trigger data

  // Each copy of every tag reloads from its own vote in every cycle, so an upset in one copy is
  // repaired at the next clock edge
  always_comb begin
    refresh = '0;
    refresh[stream_table_tag_i] = stream_table_refresh_valid_i;
  end

  always_comb begin
    start_d = start_q;
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if ((stream_table_start_valid_i && !tag_busy[tag]) || refresh[tag]) begin
        start_d[tag] = bcast_table_bc_count_i + RefreshOffset;
      end else if (accept[tag]) begin
        start_d[tag] = bcast_table_bc_count_i + StartOffset + BcCountWidth'(tag % FramePositions);
      end
    end
  end
  assign start_enable = cmd_table_trigger_i.valid || stream_table_start_valid_i
      || stream_table_refresh_valid_i;

  jr_tmr_reg #(
      .Width     (NumTags * BcCountWidth),
      .ResetValue('0)
  ) u_start (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(start_enable),
      .data_i  (start_d),
      .data_o  (start_q)
  );

  // A frame keeps the BCID and timestamp of its first window
  always_comb begin
    bcid_d = bcid_q;
    bcid_d[bcast_table_bcid_tag_i] = bcast_table_bcid_i;
    first_ts_d = first_ts_q;
    first_ts_d[bcast_table_bcid_tag_i] = bcast_table_first_ts_i;
  end

  assign bcid_enable = bcast_table_bcid_valid_i && bcast_table_bcid_write_i;

  jr_tmr_reg #(
      .Width     (NumTags * BcidWidth),
      .ResetValue('0)
  ) u_bcid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(bcid_enable),
      .data_i  (bcid_d),
      .data_o  (bcid_q)
  );

  jr_tmr_reg #(
      .Width     (NumTags * BeatTsWidth),
      .ResetValue('0)
  ) u_first_ts (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(bcid_enable),
      .data_i  (first_ts_d),
      .data_o  (first_ts_q)
  );

  // Mark the tags taken by frames, with their length; a trigger command clears the mark
  always_comb begin
    info_d = info_q;
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if (frame_accept[tag]) begin
        info_d[tag] = '{stream: 1'b1, frame_code: stream_table_frame_code_i};
      end else if (accept[tag]) begin
        info_d[tag] = '0;
      end
    end
  end

  assign info_enable = cmd_table_trigger_i.valid || stream_table_take_i.valid;

  jr_tmr_reg #(
      .Width     ($bits(info_q)),
      .ResetValue('0)
  ) u_frame_info (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(info_enable),
      .data_i  (info_d),
      .data_o  (info_q)
  );

  // Mark every tag held during a matrix reset, and every trigger naming a BC before its end
  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      matrix_reset_d[tag] = (matrix_reset_q[tag] && !accept[tag])
          || (matrix_in_reset_i && (state_d[tag] != TAG_FREE))
          || (bcast_table_bcid_valid_i && bcast_table_matrix_reset_i
              && (bcast_table_bcid_tag_i == TagWidth'(tag)));
    end
  end

  jr_tmr_reg #(
      .Width     (NumTags),
      .ResetValue('0)
  ) u_matrix_reset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .data_i  (matrix_reset_d),
      .data_o  (matrix_reset_q)
  );

  // Look up the tag at the head of the read queue
  assign table_queue_start_o = start_q[queue_table_lookup_tag_i];
  assign table_queue_bcid_o = bcid_q[queue_table_lookup_tag_i];
  assign table_queue_matrix_reset_o = matrix_reset_q[queue_table_lookup_tag_i];
  assign table_queue_stream_o = info_q[queue_table_lookup_tag_i].stream;
  assign table_queue_frame_code_o = info_q[queue_table_lookup_tag_i].frame_code;
  assign table_queue_first_ts_o = first_ts_q[queue_table_lookup_tag_i];

  // ---------------------------------------------------------------------------
  // Pushes into the read queue, at most one per cycle by phase: timeouts in phases 2 to 9, read
  // commands in phase 10 and frame reads in phase 11

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= (cmd_table_read_valid_i && !read_drop) || timeout_take
          || stream_table_read_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= '0;
    end else if (cmd_table_read_valid_i) begin
      push_q <= '{owner: read_owner, discard: 1'b0, tag: cmd_table_read_tag_i};
    end else if (timeout_take) begin
      push_q <= '{owner: 1'b1, discard: 1'b1, tag: timeout_tag};
    end else if (stream_table_read_valid_i) begin
      push_q <= '{owner: 1'b1, discard: 1'b0, tag: stream_table_tag_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Counter events

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q     <= '0;
      refused_q      <= '0;
      ignored_q      <= '0;
      timeout_q      <= 1'b0;
      read_unknown_q <= 1'b0;
      read_dropped_q <= 1'b0;
    end else begin
      accepted_q     <= 3'($countones(position_accept));
      refused_q      <= 3'($countones(position_refuse));
      ignored_q      <= 3'($countones(position_ignore));
      timeout_q      <= timeout_take;
      read_unknown_q <= read_other;
      read_dropped_q <= read_drop;
    end
  end

  // Count tags in use, in two stages
  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      tag_busy[tag] = (state[tag] != TAG_FREE);
    end
  end

  assign table_stream_free_o = ~tag_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_sum_q <= '0;
    end else begin
      for (int unsigned group = 0; group < NumGroups; group++) begin
        busy_sum_q[group] <= SumWidth'($countones(tag_busy[group*GroupSize+:GroupSize]));
      end
    end
  end

  always_comb begin
    busy_total_d = '0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      busy_total_d = busy_total_d + (TagWidth + 1)'(busy_sum_q[group]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_total_q <= '0;
    end else begin
      busy_total_q <= busy_total_d;
    end
  end

  assign table_queue_push_valid_o = push_valid_q;
  assign table_queue_push_o = push_q;
  assign table_bcast_positions_valid_o = positions_valid_q;
  assign table_bcast_positions_o = positions_q;
  assign table_cfg_accepted_o = accepted_q;
  assign table_cfg_refused_o = refused_q;
  assign table_cfg_ignored_o = ignored_q;
  assign table_cfg_timeout_o = timeout_q;
  assign table_cfg_read_unknown_o = read_unknown_q;
  assign table_cfg_read_dropped_o = read_dropped_q;
  assign table_cfg_tags_pending_o = busy_total_q;

endmodule
