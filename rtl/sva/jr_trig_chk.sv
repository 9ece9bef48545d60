// Trigger unit checker

module jr_trig_chk
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input logic                                                                  clk_i,
    input logic                                                                  rst_ni,
    input logic           [                    PhaseWidth-1:0]                   bx_phase_i,
    input bcast_t                                                                bcast_i,
    input logic                                                                  desc_valid_i,
    input read_desc_t                                                            desc_i,
    input logic                                                                  desc_ready_i,
    input logic                                                                  tag_free_valid_i,
    input logic           [                      TagWidth-1:0]                   tag_free_tag_i,
    input logic           [                       NumTags-1:0][             1:0] state_i,
    input logic           [                       NumTags-1:0][BcCountWidth-1:0] start_i,
    input logic           [                  BcCountWidth-1:0]                   bc_count_i,
    input logic                                                                  positions_valid_i,
    input trig_position_t [                FramePositions-1:0]                   positions_i,
    input logic           [      $clog2(ReadQueueDepth+1)-1:0]                   queue_count_i,
    input logic           [$clog2(ReadQueueOtherPlaces+1)-1:0]                   queue_other_i,
    input logic                                                                  queue_push_i,
    input logic                                                                  matrix_in_reset_i,
    input logic                                                                  owner_go_i
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  logic [BcCountWidth-1:0]      read_age;
  logic                         read_tag_reading;
  logic                         trig_tag_held;
  logic                         free_tag_reading;
  logic [     NumTags-1:0][1:0] state_last_q;

  // Keep the states of the previous cycle
  always_ff @(posedge clk_i) begin
    state_last_q <= state_i;
  end

  assign read_age = bc_count_i - start_i[bcast_i.read_tag];
  assign read_tag_reading = (tag_state_e'(state_i[bcast_i.read_tag]) == TAG_READING);
  assign trig_tag_held = (tag_state_e'(state_i[bcast_i.trig_tag]) != TAG_FREE);
  assign free_tag_reading = (tag_state_e'(state_i[tag_free_tag_i]) == TAG_READING);

  // Descriptor handshake
  desc_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && !desc_ready_i |=> desc_valid_i && $stable(
      desc_i
  ));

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

endmodule

bind jr_trig jr_trig_chk u_jr_trig_chk (
    .clk_i            (clk_480_i),
    .rst_ni           (rst_480_ni),
    .bx_phase_i       (bx_phase_i),
    .bcast_i          (trig_col_bcast_o),
    .desc_valid_i     (trig_evb_desc_valid_o),
    .desc_i           (trig_evb_desc_o),
    .desc_ready_i     (evb_trig_desc_ready_i),
    .tag_free_valid_i (evb_trig_tag_free_valid_i),
    .tag_free_tag_i   (evb_trig_tag_free_tag_i),
    .state_i          (u_table.state_flat),
    .start_i          (u_table.start_q),
    .bc_count_i       (bcast_bc_count),
    .positions_valid_i(table_bcast_positions_valid),
    .positions_i      (table_bcast_positions),
    .queue_count_i    (u_queue.state.count),
    .queue_other_i    (u_queue.state.other_count),
    .queue_push_i     (table_queue_push_valid),
    .matrix_in_reset_i(matrix_in_reset_i),
    .owner_go_i       (u_queue.owner_go)
);
