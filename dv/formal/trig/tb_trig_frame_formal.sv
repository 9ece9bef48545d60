// Frame tag formal harness

module tb_trig_frame_formal
  import jr_pkg::*;
  import jr_trig_pkg::*;
#(
    // Count BCs from bc_count_i and take the tag timeout from tag_timeout_i, instead of a free
    // BC count and no timeout
    parameter bit TIMEOUT = 1'b0
) (
    input logic                    clk_480_i,
    input logic                    reset_i,
    input logic [BcCountWidth-1:0] bc_count_i,
    input logic [            15:0] tag_timeout_i,

    input logic                      matrix_in_reset_i,
    input logic                      trig_valid_i,
    input logic [               3:0] trig_pattern_i,
    input logic [               3:0] trig_base_i,
    input logic                      read_valid_i,
    input logic [      TagWidth-1:0] read_tag_i,
    input logic                      other_full_i,
    input logic [FramePositions-1:0] stream_bcs_i,
    input logic                      bcid_valid_i,
    input logic                      bcid_write_i,
    input logic [      TagWidth-1:0] bcid_tag_i,
    input logic [     BcidWidth-1:0] bcid_i,
    input logic                      bcid_matrix_reset_i,
    input logic [      TagWidth-1:0] lookup_tag_i,
    input logic                      free_valid_i,
    input logic [      TagWidth-1:0] free_tag_i,
    input logic                      stream_enable_i,
    input logic                      latency_write_i,
    input logic                      entry_write_i,
    input logic [  LatencyWidth-1:0] latency_i,
    input logic [FrameCodeWidth-1:0] frame_code_i,
    input logic [     BcidWidth-1:0] stream_bcid_i
);

  localparam logic [PhaseWidth-1:0] CommandPhase = PhaseWidth'(10);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumTags / GroupSize;
  localparam int unsigned MemberWidth = $clog2(GroupSize);
  localparam int unsigned GroupWidth = $clog2(NumGroups);

  // A frame's trigger time runs this many BCs ahead of the BC count while the frame is open
  localparam logic [BcCountWidth-1:0] FrameLead = BcCountWidth'(TrigDelayK - 1);

  logic                                started;
  logic                                rst_ni;
  logic           [    PhaseWidth-1:0] phase;
  cmd_trig_t                           trigger;
  stream_write_t                       stream_write;
  logic                                push_valid;
  read_entry_t                         push;
  logic                                positions_valid;
  trig_position_t [FramePositions-1:0] positions;
  logic           [  BcCountWidth-1:0] start;
  logic           [     BcidWidth-1:0] bcid;
  logic                                matrix_reset;
  logic                                queue_stream;
  logic           [FrameCodeWidth-1:0] queue_frame_code;
  logic           [   BeatTsWidth-1:0] queue_first_ts;
  logic           [               2:0] accepted_count;
  logic           [               2:0] refused_count;
  logic           [               2:0] ignored_count;
  logic                                timeout_event;
  logic                                read_unknown;
  logic                                read_dropped;
  logic           [        TagWidth:0] tags_pending;
  logic           [  LatencyWidth-1:0] stream_latency;
  logic           [FrameCodeWidth-1:0] stream_frame_code;
  logic                                streaming;
  stream_trig_t                        stream_trig;
  frame_take_t                         stream_take;
  logic                                stream_start_valid;
  logic                                stream_refresh_valid;
  logic                                stream_read_valid;
  logic           [      TagWidth-1:0] stream_tag;
  logic                                stream_accepted;
  logic                                stream_refused;
  logic           [       NumTags-1:0] table_free;
  logic           [  BcCountWidth-1:0] bc_count_q;
  logic           [  BcCountWidth-1:0] bc_count;
  logic           [              15:0] tag_timeout;
  logic                                stream_read_q;
  logic                                frame_read_owner;
  logic                                frame_time_ok;
  logic           [       NumTags-1:0] lead_tags;

  logic           [       NumTags-1:0] accept;
  logic           [       NumTags-1:0] frame_accept;
  logic           [       NumTags-1:0] busy;
  logic           [       NumTags-1:0] held;
  logic                                search_ok;
  logic                                frame_ok;
  logic                                copies_ok;

  // Reset for the first cycle and from the input, and phases from an arbitrary start
  jr_trig_formal_clock u_clock (
      .clk_480_i(clk_480_i),
      .reset_i  (reset_i),
      .started_o(started),
      .rst_no   (rst_ni),
      .phase_o  (phase)
  );

  // Count BCs from an arbitrary start, as the BC timer does at the end of every BC
  always_ff @(posedge clk_480_i) begin
    if (!started) begin
      bc_count_q <= bc_count_i;
    end else if (phase == LastPhase) begin
      bc_count_q <= bc_count_q + 1'b1;
    end
  end

  assign bc_count    = TIMEOUT ? bc_count_q : bc_count_i;
  assign tag_timeout = TIMEOUT ? tag_timeout_i : '0;

  // ---------------------------------------------------------------------------
  // Environment

  // Decoded commands arrive in their release phase, one per BC, and not in reset
  command_phase_m :
  assume property (@(posedge clk_480_i) !(trig_valid_i || read_valid_i || latency_write_i
      || entry_write_i) || ((phase == CommandPhase) && rst_ni && !(trig_valid_i && read_valid_i)));

  assign trigger = '{valid: trig_valid_i, pattern: trig_pattern_i, tag_base: trig_base_i};

  // The register unit passes on one kind of write at a time
  assign stream_write = '{
          latency_write: latency_write_i,
          entry_write: entry_write_i && !latency_write_i,
          latency: latency_i,
          frame_code: frame_code_i
      };

  // ---------------------------------------------------------------------------
  // Streaming mode and tag table under test; the broadcast unit is replaced by free inputs

  jr_trig_stream u_stream (
      .clk_i                       (clk_480_i),
      .rst_ni                      (rst_ni),
      .bx_valid_i                  (1'b1),
      .bx_phase_i                  (phase),
      .cfg_stream_enable_i         (stream_enable_i),
      .cfg_stream_write_i          (stream_write),
      .bcast_stream_bcid_i         (stream_bcid_i),
      .table_stream_free_i         (table_free),
      .stream_latency_o            (stream_latency),
      .stream_frame_code_o         (stream_frame_code),
      .stream_streaming_o          (streaming),
      .stream_bcast_trig_o         (stream_trig),
      .stream_take_o               (stream_take),
      .stream_table_start_valid_o  (stream_start_valid),
      .stream_table_refresh_valid_o(stream_refresh_valid),
      .stream_table_read_valid_o   (stream_read_valid),
      .stream_table_tag_o          (stream_tag),
      .stream_cfg_accepted_o       (stream_accepted),
      .stream_cfg_refused_o        (stream_refused)
  );

  jr_trig_table u_table (
      .clk_i                        (clk_480_i),
      .rst_ni                       (rst_ni),
      .bx_valid_i                   (1'b1),
      .bx_phase_i                   (phase),
      .bcast_table_bc_count_i       (bc_count),
      .cfg_table_tag_timeout_i      (tag_timeout),
      .matrix_in_reset_i            (matrix_in_reset_i),
      .cmd_table_trigger_i          (trigger),
      .bcast_table_stream_bcs_i     (stream_bcs_i),
      .stream_table_take_i          (stream_take),
      .stream_table_start_valid_i   (stream_start_valid),
      .stream_table_refresh_valid_i (stream_refresh_valid),
      .stream_table_read_valid_i    (stream_read_valid),
      .stream_table_tag_i           (stream_tag),
      .stream_table_frame_code_i    (stream_frame_code),
      .table_stream_free_o          (table_free),
      .cmd_table_read_valid_i       (read_valid_i),
      .cmd_table_read_tag_i         (read_tag_i),
      .queue_table_other_full_i     (other_full_i),
      .table_queue_push_valid_o     (push_valid),
      .table_queue_push_o           (push),
      .table_bcast_positions_valid_o(positions_valid),
      .table_bcast_positions_o      (positions),
      .bcast_table_bcid_valid_i     (bcid_valid_i),
      .bcast_table_bcid_write_i     (bcid_write_i),
      .bcast_table_bcid_tag_i       (bcid_tag_i),
      .bcast_table_bcid_i           (bcid_i),
      .bcast_table_first_ts_i       ('0),
      .bcast_table_matrix_reset_i   (bcid_matrix_reset_i),
      .queue_table_lookup_tag_i     (lookup_tag_i),
      .table_queue_start_o          (start),
      .table_queue_bcid_o           (bcid),
      .table_queue_matrix_reset_o   (matrix_reset),
      .table_queue_stream_o         (queue_stream),
      .table_queue_frame_code_o     (queue_frame_code),
      .table_queue_first_ts_o       (queue_first_ts),
      .evb_trig_tag_free_valid_i    (free_valid_i),
      .evb_trig_tag_free_tag_i      (free_tag_i),
      .table_cfg_accepted_o         (accepted_count),
      .table_cfg_refused_o          (refused_count),
      .table_cfg_ignored_o          (ignored_count),
      .table_cfg_timeout_o          (timeout_event),
      .table_cfg_read_unknown_o     (read_unknown),
      .table_cfg_read_dropped_o     (read_dropped),
      .table_cfg_tags_pending_o     (tags_pending)
  );

  // ---------------------------------------------------------------------------
  // Shadow of tag ownership from the ports, and the table properties

  assign accept = u_table.accept;
  assign frame_accept = u_table.frame_accept;

  jr_trig_table_shadow u_shadow (
      .clk_480_i      (clk_480_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase),
      .accept_i       (accept),
      .push_valid_i   (push_valid),
      .push_i         (push),
      .free_valid_i   (free_valid_i),
      .free_tag_i     (free_tag_i),
      .state_i        (u_table.state_flat),
      .age_valid_i    (u_table.age_valid_q),
      .expired_valid_i(u_table.expired_valid_q),
      .owner_pushed_o (),
      .held_o         (held),
      .owner_out_o    (),
      .reading_o      (),
      .busy_o         (busy)
  );

  // A pending search lives from phase 0 to its apply in phase 1, every tag it found free is still
  // free, and so is its choice once made
  always_comb begin
    search_ok = !u_stream.search_q.pending || (phase <= PhaseWidth'(1));
    for (int unsigned group = 0; group < NumGroups; group++) begin
      search_ok &= !u_stream.search_q.pending || !u_stream.search_q.groups[group].any
          || !busy[{group[TagWidth-MemberWidth-1:0], u_stream.search_q.groups[group].first}];
      search_ok &= !u_stream.search_q.pending || !u_stream.search_q.groups[group].any_after
          || !busy[{group[TagWidth-MemberWidth-1:0], u_stream.search_q.groups[group].first_after}];
    end
    search_ok &= !u_stream.search_q.pending || (phase != PhaseWidth'(1))
        || !u_stream.choice_q.found || !busy[u_stream.choice_q.tag];
  end

  // The running frame of a stream holds its tag pending and marked, once the search has applied it
  assign frame_ok = !u_stream.mode_q.streaming || !u_stream.frame_q.accepted
      || u_stream.search_q.pending
      || ((tag_state_e'(u_table.state_flat[u_stream.frame_q.tag]) == TAG_PENDING)
          && u_table.info_q[u_stream.frame_q.tag].stream);

  // Triplicated copies agree
  assign copies_ok = (u_table.u_state.u_copy_a.value_q == u_table.u_state.u_copy_b.value_q)
      && (u_table.u_state.u_copy_b.value_q == u_table.u_state.u_copy_c.value_q)
      && (u_stream.u_search.u_copy_a.value_q == u_stream.u_search.u_copy_b.value_q)
      && (u_stream.u_search.u_copy_b.value_q == u_stream.u_search.u_copy_c.value_q)
      && (u_stream.u_choice.u_copy_a.value_q == u_stream.u_choice.u_copy_b.value_q)
      && (u_stream.u_choice.u_copy_b.value_q == u_stream.u_choice.u_copy_c.value_q)
      && (u_stream.u_frame.u_copy_a.value_q == u_stream.u_frame.u_copy_b.value_q)
      && (u_stream.u_frame.u_copy_b.value_q == u_stream.u_frame.u_copy_c.value_q)
      && (u_stream.u_mode.u_copy_a.value_q == u_stream.u_mode.u_copy_b.value_q)
      && (u_stream.u_mode.u_copy_b.value_q == u_stream.u_mode.u_copy_c.value_q)
      && (u_table.u_frame_info.u_copy_a.value_q == u_table.u_frame_info.u_copy_b.value_q)
      && (u_table.u_frame_info.u_copy_b.value_q == u_table.u_frame_info.u_copy_c.value_q);

  // An owner read of a frame's tag is the read that the frame queued at its end
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_read_q <= 1'b0;
    end else begin
      stream_read_q <= stream_read_valid;
    end
  end

  assign frame_read_owner = !push_valid || !push.owner || !u_table.info_q[push.tag].stream
      || stream_read_q;

  // Tags whose trigger time runs ahead of the BC count: the open frame's, and every tag that the
  // search of a new frame can take
  always_comb begin
    lead_tags = '0;
    if (u_stream.mode_q.streaming && u_stream.frame_q.accepted && !u_stream.search_q.pending) begin
      lead_tags[u_stream.frame_q.tag] = 1'b1;
    end
    if (u_stream.search_q.pending) begin
      for (int unsigned group = 0; group < NumGroups; group++) begin
        if (u_stream.search_q.groups[group].any) begin
          lead_tags[{group[GroupWidth-1:0], u_stream.search_q.groups[group].first}] = 1'b1;
        end
        if (u_stream.search_q.groups[group].any_after) begin
          lead_tags[{group[GroupWidth-1:0], u_stream.search_q.groups[group].first_after}] = 1'b1;
        end
      end
      if ((phase == PhaseWidth'(1)) && u_stream.choice_q.found) begin
        lead_tags[u_stream.choice_q.tag] = 1'b1;
      end
    end
  end

  // Every pending tag with the stream mark is the open frame's. A timeout scan finds a negative
  // age for each tag that runs ahead, so none of them expires at any timeout.
  always_comb begin
    frame_time_ok = (u_table.scan_select_q == (NumGroups'(1) << u_table.scan_group_q))
        && (!u_stream.search_q.pending || u_stream.mode_q.streaming);
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if ((tag_state_e'(u_table.state_flat[tag]) == TAG_PENDING) && u_table.info_q[tag].stream) begin
        frame_time_ok &= lead_tags[tag] && !u_stream.search_q.pending;
      end
      if (lead_tags[tag]) begin
        frame_time_ok &= (u_table.start_q[tag] == bc_count + FrameLead)
            && (!u_table.age_valid_q || (u_table.age_group_q != TagWidth'(tag) >> MemberWidth)
                || u_table.age_q[tag%GroupSize][BcCountWidth-1])
            && (!u_table.expired_valid_q
                || (u_table.expired_group_q != TagWidth'(tag) >> MemberWidth)
                || !u_table.expired_q[tag%GroupSize]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  // A tag is not given to a new frame until the read of its last frame or trigger has ended
  frame_unique_f :
  assert property (@(posedge clk_480_i) !rst_ni || ((frame_accept & held) == '0));

  // An owner read of a frame's tag comes from the frame, never from a read command or a timeout
  frame_read_owner_f :
  assert property (@(posedge clk_480_i) !rst_ni || frame_read_owner);

  // Invariants that make the proof inductive
  frame_time_ok_f :
  assert property (@(posedge clk_480_i) !rst_ni || !TIMEOUT || frame_time_ok);

  search_ok_f :
  assert property (@(posedge clk_480_i) !rst_ni || search_ok);

  frame_ok_f :
  assert property (@(posedge clk_480_i) !rst_ni || frame_ok);

  copies_ok_f :
  assert property (@(posedge clk_480_i) !rst_ni || copies_ok);

endmodule
