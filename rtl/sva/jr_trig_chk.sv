// Trigger unit checker

module jr_trig_chk
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [PhaseWidth-1:0] bx_phase_i,
    input bcast_t bcast_i,
    input logic desc_valid_i,
    input read_desc_t desc_i,
    input logic desc_ready_i,
    input logic tag_free_valid_i,
    input logic [TagWidth-1:0] tag_free_tag_i,
    input logic [NumTags-1:0][1:0] state_i,
    input logic [NumTags-1:0][BcCountWidth-1:0] start_i,
    input logic [BcCountWidth-1:0] bc_count_i,
    input logic positions_valid_i,
    input trig_position_t [FramePositions-1:0] positions_i,
    input logic [$clog2(ReadQueueDepth+1)-1:0] queue_count_i,
    input logic [$clog2(ReadQueueOtherPlaces+1)-1:0] queue_other_i,
    input logic queue_push_i,
    input logic queue_push_owner_i,
    input logic queue_push_frame_tag_i,
    input logic matrix_in_reset_i,
    input logic read_hold_i,
    input logic owner_go_i,
    input logic streaming_i,
    input logic [LatencyWidth-1:0] latency_i,
    input logic [FrameCodeWidth-1:0] frame_code_i,
    input logic stream_valid_i,
    input logic stream_first_i,
    input logic stream_boundary_i,
    input frame_take_t take_i,
    input logic frame_read_i,
    input logic [TagWidth-1:0] frame_tag_i,
    input logic [FramePositions-1:0] stream_bcs_i,
    input logic slot_valid_i,
    input logic slot_stream_i,
    input logic new_slot_valid_i,
    input logic [HistoryWidth-1:0] new_slot_window_i,
    input logic read_cmd_owner_i,
    input logic read_cmd_frame_tag_i,
    input logic bx_valid_i
);

  // Command BCs from an internal trigger's decision to its broadcast slot reaching the word
  localparam int unsigned SlotLag = 5;

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  logic       [BcCountWidth-1:0]      read_age;
  logic                               read_tag_reading;
  logic                               trig_tag_held;
  logic                               free_tag_reading;
  logic       [     NumTags-1:0][1:0] state_last_q;
  logic                               bc_end;
  logic       [       SlotLag:1]      stream_history_q;
  logic       [     NumTags-1:0]      frame_open_q;
  logic                               current_open_q;
  logic       [HistoryWidth-1:0]      last_window_q;
  logic                               last_window_valid_q;
  logic                               frame_read_q;
  read_desc_t                         desc_held;
  logic                               owner_taken;
  logic                               handed_valid_q;
  logic                               handed_keep_q;
  logic       [    TagWidth-1:0]      handed_tag_q;
  logic                               read_due;
  logic       [    TagWidth-1:0]      read_due_tag;

  // Keep the states of the previous cycle
  always_ff @(posedge clk_i) begin
    state_last_q <= state_i;
  end

  assign read_age = bc_count_i - start_i[bcast_i.read_tag];
  assign read_tag_reading = (tag_state_e'(state_i[bcast_i.read_tag]) == TAG_READING);
  assign trig_tag_held = (tag_state_e'(state_i[bcast_i.trig_tag]) != TAG_FREE);
  assign free_tag_reading = (tag_state_e'(state_i[tag_free_tag_i]) == TAG_READING);

  // Descriptor handshake. A waiting owner read can only take the matrix-reset flag.
  always_comb begin
    desc_held = desc_i;
    desc_held.matrix_reset = 1'b0;
  end

  desc_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && !desc_ready_i |=> desc_valid_i && $stable(
      desc_held
  ));

  desc_flag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && !desc_ready_i |=> (desc_i.matrix_reset == $past(
      desc_i.matrix_reset
  )) || (desc_i.owner && desc_i.matrix_reset));

  // The broadcast word changes only as a BC starts
  bcast_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(bcast_i) |-> bx_phase_i == '0);

  // Only a tag in reading is freed
  free_reading_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_free_valid_i |-> free_tag_reading);

  free_reading_f :
  assert property (@(posedge clk_i) !rst_ni || !tag_free_valid_i || free_tag_reading);

  // A broadcast read owns its tag and comes at least the hold margin after its trigger
  read_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bx_phase_i == '0) && bcast_i.read_valid |-> read_tag_reading);

  read_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bx_phase_i == '0) && bcast_i.read_valid
      |-> !read_age[BcCountWidth-1] && (read_age >= BcCountWidth'(ReadHoldMargin)));

  // An accepted trigger holds its tag until the tag is freed
  trigger_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bx_phase_i == '0) && bcast_i.trig_valid && !bcast_i.trig_discard |-> trig_tag_held);

  trigger_held_f :
  assert property (@(posedge clk_i) !rst_ni || (bx_phase_i != '0) || !bcast_i.trig_valid
      || bcast_i.trig_discard || trig_tag_held);

  // Frame positions reach the slots as a BC ends, and an accepted tag was free
  positions_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      positions_valid_i |-> bx_phase_i == LastPhase);

  for (genvar position = 0; position < FramePositions; position++) begin : g_position
    accepted_free_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        positions_valid_i && positions_i[position].valid && positions_i[position].accepted
        |-> tag_state_e'(state_last_q[positions_i[position].tag]) == TAG_FREE);
  end

  // ---------------------------------------------------------------------------
  // Streaming mode

  assign bc_end = bx_valid_i && (bx_phase_i == LastPhase);

  // Keep which of the last BCs had an internal trigger, and which frames await their read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_history_q <= '0;
      frame_open_q <= '0;
      current_open_q <= 1'b0;
      last_window_valid_q <= 1'b0;
      last_window_q <= '0;
    end else begin
      if (bc_end) begin
        stream_history_q <= {stream_history_q[SlotLag-1:1], stream_valid_i};
        last_window_valid_q <= new_slot_valid_i;
        last_window_q <= new_slot_window_i;
      end
      if (take_i.valid && take_i.found) begin
        frame_open_q[take_i.tag] <= 1'b1;
      end
      if (take_i.valid) begin
        current_open_q <= take_i.found;
      end
      if (frame_read_i) begin
        frame_open_q[frame_tag_i] <= 1'b0;
        current_open_q <= 1'b0;
      end
    end
  end

  // A frame takes only a free tag
  frame_tag_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i.valid && take_i.found |-> tag_state_e'(state_i[take_i.tag]) == TAG_FREE);

  frame_tag_free_f :
  assert property (@(posedge clk_i) !rst_ni || !take_i.valid || !take_i.found
      || (tag_state_e'(state_i[take_i.tag]) == TAG_FREE));

  // No trigger position claims a BC that the stream triggers, so one trigger goes out per BC
  for (genvar position = 0; position < FramePositions; position++) begin : g_stream_position
    position_outside_stream_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        positions_valid_i && positions_i[position].valid |-> !stream_bcs_i[position]);
  end

  // Every BC of a stream has its internal trigger, naming the window after the last one
  stream_every_bc_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bc_end && streaming_i && !stream_boundary_i |-> stream_valid_i);

  stream_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_valid_i |-> bc_end && (streaming_i || stream_first_i));

  stream_window_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bc_end && new_slot_valid_i && last_window_valid_q
      |-> new_slot_window_i == last_window_q + 1'b1);

  // The trigger of a BC that the stream triggered is the internal one, and only then
  stream_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bc_end |-> (stream_history_q[SlotLag] == (slot_valid_i && slot_stream_i)));

  // One owner read for each accepted frame, as the frame ends, and none for a refused one
  frame_read_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_read_i |-> frame_open_q[frame_tag_i] && current_open_q);

  frame_read_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bc_end && stream_boundary_i && current_open_q |-> frame_read_i);

  frame_take_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i.valid && take_i.found |-> !frame_open_q[take_i.tag]);

  // An owner read of a frame's tag is the one that the frame queued as it ended, never a read
  // command or a timeout
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_read_q <= 1'b0;
    end else begin
      frame_read_q <= frame_read_i;
    end
  end

  frame_read_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_push_i && queue_push_owner_i && queue_push_frame_tag_i |-> frame_read_q);

  // A read command never owns a frame's tag
  read_not_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_cmd_owner_i |-> !read_cmd_frame_tag_i);

  // The latency and frame length in force hold while streaming is in effect
  stream_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) streaming_i |-> $stable(
      latency_i
  ) && $stable(
      frame_code_i
  ));

  // Read queue bounds
  queue_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_count_i) <= ReadQueueDepth);

  queue_other_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(queue_other_i) <= ReadQueueOtherPlaces);

  queue_not_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_push_i |-> 32'(queue_count_i) < ReadQueueDepth);

  // No owner read is started while the matrix is in reset
  owner_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_go_i |-> !matrix_in_reset_i);

  // ---------------------------------------------------------------------------
  // Owner reads from the hand-over to the broadcast word

  assign owner_taken = desc_valid_i && desc_ready_i && desc_i.owner;

  // Keep the owner read handed over in this BC until its word is loaded. A matrix seen in reset
  // from the hand-over on keeps it off the word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_valid_q <= 1'b0;
      handed_keep_q  <= 1'b0;
      handed_tag_q   <= '0;
    end else if (bc_end) begin
      handed_valid_q <= 1'b0;
    end else if (owner_taken) begin
      handed_valid_q <= 1'b1;
      handed_keep_q  <= !read_hold_i;
      handed_tag_q   <= desc_i.tag;
    end else if (read_hold_i) begin
      handed_keep_q <= 1'b0;
    end
  end

  assign read_due = !read_hold_i && (owner_taken || (handed_valid_q && handed_keep_q));
  assign read_due_tag = owner_taken ? desc_i.tag : handed_tag_q;

  // At most one owner read waits for a broadcast word, so no two meet in one BC
  read_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_taken |-> !handed_valid_q);

  owner_after_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_go_i |-> !handed_valid_q);

  // Every owner read handed over goes on the next broadcast word, and no other read does
  read_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bc_end && read_due |=> bcast_i.read_valid && (bcast_i.read_tag == $past(
      read_due_tag
  )));

  read_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bc_end && !read_due |=> !bcast_i.read_valid);

  // An owner read still offered after a cycle with the matrix seen in reset carries the flag
  read_flag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && !desc_ready_i && desc_i.owner && read_hold_i |=> desc_i.matrix_reset);

endmodule

bind jr_trig jr_trig_chk u_jr_trig_chk (
    .clk_i                 (clk_480_i),
    .rst_ni                (rst_480_ni),
    .bx_phase_i            (bx_phase_i),
    .bcast_i               (trig_col_bcast_o),
    .desc_valid_i          (trig_evb_desc_valid_o),
    .desc_i                (trig_evb_desc_o),
    .desc_ready_i          (evb_trig_desc_ready_i),
    .tag_free_valid_i      (evb_trig_tag_free_valid_i),
    .tag_free_tag_i        (evb_trig_tag_free_tag_i),
    .state_i               (u_table.state_flat),
    .start_i               (u_table.start_q),
    .bc_count_i            (bcast_bc_count),
    .positions_valid_i     (table_bcast_positions_valid),
    .positions_i           (table_bcast_positions),
    .queue_count_i         (u_queue.state.count),
    .queue_other_i         (u_queue.state.other_count),
    .queue_push_i          (table_queue_push_valid),
    .queue_push_owner_i    (table_queue_push.owner),
    .queue_push_frame_tag_i(u_table.info_q[table_queue_push.tag].stream),
    .matrix_in_reset_i     (matrix_in_reset_i),
    .read_hold_i           (matrix_hold),
    .owner_go_i            (u_queue.owner_go),
    .streaming_i           (u_stream.mode_q.streaming),
    .latency_i             (u_stream.force_q.latency),
    .frame_code_i          (u_stream.force_q.frame_code),
    .stream_valid_i        (u_stream.stream_bcast_trig_o.valid),
    .stream_first_i        (u_stream.stream_bcast_trig_o.first),
    .stream_boundary_i     (u_stream.boundary),
    .take_i                (u_stream.stream_take_o),
    .frame_read_i          (u_stream.stream_table_read_valid_o),
    .frame_tag_i           (u_stream.stream_table_tag_o),
    .stream_bcs_i          (bcast_table_stream_bcs),
    .slot_valid_i          (u_bcast.slot_q[1].valid),
    .slot_stream_i         (u_bcast.slot_q[1].stream),
    .new_slot_valid_i      (u_bcast.slot_d[FramePositions+1].valid),
    .new_slot_window_i     (u_bcast.slot_d[FramePositions+1].window),
    .read_cmd_owner_i      (u_table.read_owner),
    .read_cmd_frame_tag_i  (u_table.info_q[cmd_trig_read_tag_i].stream),
    .bx_valid_i            (bx_valid_i)
);
