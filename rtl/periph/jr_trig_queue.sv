// Read queue and read issue

module jr_trig_queue
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             bx_valid_i,
    input  logic        [    PhaseWidth-1:0] bx_phase_i,
    input  logic        [  BcCountWidth-1:0] bcast_queue_bc_count_i,
    input  logic                             matrix_in_reset_i,
    input  logic                             table_queue_push_valid_i,
    input  read_entry_t                      table_queue_push_i,
    output logic                             queue_table_other_full_o,
    output logic        [      TagWidth-1:0] queue_table_lookup_tag_o,
    input  logic        [  BcCountWidth-1:0] table_queue_start_i,
    input  logic        [     BcidWidth-1:0] table_queue_bcid_i,
    input  logic                             table_queue_matrix_reset_i,
    input  logic                             table_queue_stream_i,
    input  logic        [FrameCodeWidth-1:0] table_queue_frame_code_i,
    input  logic        [   BeatTsWidth-1:0] table_queue_first_ts_i,
    output logic                             trig_evb_desc_valid_o,
    output read_desc_t                       trig_evb_desc_o,
    input  logic                             evb_trig_desc_ready_i,
    input  logic                             evb_trig_issue_ok_i,
    output logic                             queue_bcast_read_valid_o,
    output logic        [      TagWidth-1:0] queue_bcast_read_tag_o
);

  localparam int unsigned AddressWidth = $clog2(ReadQueueDepth);
  localparam int unsigned CountWidth = $clog2(ReadQueueDepth + 1);
  localparam int unsigned OtherWidth = $clog2(ReadQueueOtherPlaces + 1);
  localparam logic [AddressWidth-1:0] LastAddress = AddressWidth'(ReadQueueDepth - 1);
  localparam logic [OtherWidth-1:0] OtherFull = OtherWidth'(ReadQueueOtherPlaces);
  localparam int unsigned EntryWidth = $bits(read_entry_t);

  // Owner reads are decided in this phase and go on the broadcast at the next phase 0
  localparam logic [PhaseWidth-1:0] IssuePhase = PhaseWidth'(10);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  // A trigger is at most 16 BCs from reaching the matrix when its read reaches the head, so a
  // hold distance beyond this window can only come from a counter wrap and is ignored.
  localparam logic [BcCountWidth-1:0] HoldWindow = BcCountWidth'(32);

  // Cycles from loading the head to a settled hold check
  localparam int unsigned SettleWidth = 2;
  localparam logic [SettleWidth-1:0] Settled = SettleWidth'(2);

  typedef struct packed {
    logic [AddressWidth-1:0] write_pointer;
    logic [AddressWidth-1:0] read_pointer;
    logic [CountWidth-1:0]   count;
    logic [OtherWidth-1:0]   other_count;
    logic [CountWidth-1:0]   earlier;
    logic                    head_valid;
    read_entry_t             head;
  } queue_state_t;

  localparam int unsigned QueueStateWidth = $bits(queue_state_t);

  typedef struct packed {
    logic       valid;
    read_desc_t desc;
  } issue_t;

  typedef struct packed {
    logic                pending;
    logic                keep;
    logic [TagWidth-1:0] tag;
  } bcast_read_t;

  read_entry_t  [ReadQueueDepth-1:0] entries_q;
  read_entry_t  [ReadQueueDepth-1:0] entries_d;
  queue_state_t                      state;
  queue_state_t                      state_d;
  logic                              state_enable;
  logic                              push;
  logic                              load;
  logic                              pop;
  logic                              other_push;
  logic                              other_pop;
  read_entry_t                       read_entry;
  logic         [   SettleWidth-1:0] settle_q;
  logic         [   SettleWidth-1:0] settle_d;
  logic         [  BcCountWidth-1:0] start_q;
  logic         [     BcidWidth-1:0] bcid_q;
  logic                              matrix_reset_q;
  logic                              stream_q;
  logic         [FrameCodeWidth-1:0] frame_code_q;
  logic         [   BeatTsWidth-1:0] first_ts_q;
  logic         [  BcCountWidth-1:0] hold_distance;
  logic                              early_q;
  logic                              owner_go;
  logic                              other_go;
  issue_t                            issue_q;
  issue_t                            issue_d;
  logic                              desc_valid_q;
  read_desc_t                        desc_q;
  read_desc_t                        desc_d;
  logic                              handshake;
  logic                              owner_taken;
  logic                              broadcast_now;
  bcast_read_t                       bcast_read_q;
  bcast_read_t                       bcast_read_d;
  logic                              read_pending_q;
  logic                              read_keep_q;
  logic         [      TagWidth-1:0] read_tag_q;

  // ---------------------------------------------------------------------------
  // Queue storage

  assign push = table_queue_push_valid_i;
  assign load = !state.head_valid && (state.count != '0);
  assign pop = handshake;
  assign other_push = push && !table_queue_push_i.owner;
  assign other_pop = pop && !state.head.owner;

  // Each copy of every place reloads from its own vote in every cycle, so an upset in one copy
  // is repaired at the next clock edge
  always_comb begin
    entries_d = entries_q;
    for (int unsigned place = 0; place < ReadQueueDepth; place++) begin
      if (state.write_pointer == AddressWidth'(place)) begin
        entries_d[place] = table_queue_push_i;
      end
    end
  end

  jr_tmr_reg #(
      .Width     (ReadQueueDepth * EntryWidth),
      .ResetValue('0)
  ) u_entries (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(push),
      .data_i  (entries_d),
      .data_o  (entries_q)
  );

  // Read only places that exist, since the depth is not a power of two
  always_comb begin
    read_entry = '0;
    for (int unsigned place = 0; place < ReadQueueDepth; place++) begin
      if (state.read_pointer == AddressWidth'(place)) begin
        read_entry = entries_q[place];
      end
    end
  end

  // Pointers, counts and head, triplicated
  always_comb begin
    state_d = state;
    if (push) begin
      state_d.write_pointer = (state.write_pointer == LastAddress) ? '0
          : state.write_pointer + 1'b1;
    end
    if (load) begin
      state_d.read_pointer = (state.read_pointer == LastAddress) ? '0 : state.read_pointer + 1'b1;
      state_d.head_valid = 1'b1;
      state_d.head = read_entry;
    end else if (pop) begin
      state_d.head_valid = 1'b0;
    end
    if (push && !load) begin
      state_d.count = state.count + 1'b1;
    end else if (load && !push) begin
      state_d.count = state.count - 1'b1;
    end
    if (other_push && !other_pop) begin
      state_d.other_count = state.other_count + 1'b1;
    end else if (other_pop && !other_push) begin
      state_d.other_count = state.other_count - 1'b1;
    end

    // Count the reads that entered the queue in an earlier BC, which stand in front of the others
    if (broadcast_now) begin
      state_d.earlier = state_d.count + CountWidth'(state_d.head_valid);
    end else if (pop && (state.earlier != '0)) begin
      state_d.earlier = state.earlier - 1'b1;
    end
  end

  assign state_enable = push || load || pop || broadcast_now;

  jr_tmr_reg #(
      .Width     (QueueStateWidth),
      .ResetValue('0)
  ) u_state (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(state_enable),
      .data_i  (state_d),
      .data_o  (state)
  );

  assign queue_table_other_full_o = (state.other_count == OtherFull);

  // ---------------------------------------------------------------------------
  // Head lookup and read hold

  assign queue_table_lookup_tag_o = state.head.tag;

  always_comb begin
    settle_d = settle_q;
    if (load || pop) begin
      settle_d = '0;
    end else if (state.head_valid && (settle_q != Settled)) begin
      settle_d = settle_q + 1'b1;
    end
  end

  jr_tmr_reg #(
      .Width     (SettleWidth),
      .ResetValue('0)
  ) u_settle (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .data_i  (settle_d),
      .data_o  (settle_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q        <= '0;
      bcid_q         <= '0;
      matrix_reset_q <= 1'b0;
      stream_q       <= 1'b0;
      frame_code_q   <= '0;
      first_ts_q     <= '0;
    end else begin
      start_q        <= table_queue_start_i;
      bcid_q         <= table_queue_bcid_i;
      matrix_reset_q <= table_queue_matrix_reset_i || matrix_in_reset_i;
      stream_q       <= table_queue_stream_i;
      frame_code_q   <= table_queue_frame_code_i;
      first_ts_q     <= table_queue_first_ts_i;
    end
  end

  // Hold while the next BC is before the trigger's matrix BC plus the margin
  assign hold_distance = start_q + BcCountWidth'(ReadHoldMargin) - bcast_queue_bc_count_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= 1'b0;
    end else begin
      early_q <= (hold_distance != '0) && (hold_distance <= HoldWindow);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue, in queue order

  // Start no owner read while the one before still waits for its broadcast word, so that a late
  // hand-over delays the next read rather than meeting it in one BC. Start none in the BC in
  // which it entered the queue either, which a timeout read of a low tag group could otherwise do.
  assign owner_go = bx_valid_i && (bx_phase_i == IssuePhase) && state.head_valid
      && state.head.owner && (state.earlier != '0) && (settle_q == Settled) && !early_q
      && !matrix_in_reset_i && evb_trig_issue_ok_i && !desc_valid_q && !read_pending_q;
  assign other_go = state.head_valid && !state.head.owner && !desc_valid_q;

  always_comb begin
    desc_d.owner = state.head.owner;
    desc_d.discard = state.head.discard;
    desc_d.tag = state.head.tag;
    desc_d.matrix_reset = state.head.owner && matrix_reset_q;
    desc_d.bcid = state.head.owner ? bcid_q : '0;
    desc_d.stream = state.head.owner && stream_q;
    desc_d.frame_code = (state.head.owner && stream_q) ? frame_code_q : '0;
    desc_d.first_ts = (state.head.owner && stream_q) ? first_ts_q : '0;
  end

  assign handshake   = desc_valid_q && evb_trig_desc_ready_i;
  assign owner_taken = handshake && desc_q.owner;

  // An owner read that the event builder has not taken by the end of a cycle in which the matrix
  // is seen in reset carries the reset flag, like a read started after the reset
  always_comb begin
    issue_d = issue_q;
    if (owner_go || other_go) begin
      issue_d = '{valid: 1'b1, desc: desc_d};
    end else if (handshake) begin
      issue_d.valid = 1'b0;
    end else if (issue_q.valid && issue_q.desc.owner && matrix_in_reset_i) begin
      issue_d.desc.matrix_reset = 1'b1;
    end
  end

  jr_tmr_reg #(
      .Width     ($bits(issue_t)),
      .ResetValue('0)
  ) u_issue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .data_i  (issue_d),
      .data_o  (issue_q)
  );

  assign desc_valid_q = issue_q.valid;
  assign desc_q = issue_q.desc;

  // Put an accepted owner read on the next broadcast word. Keep it off that word when the matrix
  // is seen in reset before the word is loaded, because the event builder then closes it without
  // data, but let it hold back the next owner read all the same.
  assign broadcast_now = bx_valid_i && (bx_phase_i == LastPhase);

  always_comb begin
    bcast_read_d = bcast_read_q;
    if (broadcast_now || owner_taken) begin
      bcast_read_d.pending = !broadcast_now;
    end
    if (owner_taken) begin
      bcast_read_d.tag = desc_q.tag;
    end
    if (owner_taken || matrix_in_reset_i) begin
      bcast_read_d.keep = !matrix_in_reset_i;
    end
  end

  jr_tmr_reg #(
      .Width     ($bits(bcast_read_t)),
      .ResetValue('0)
  ) u_bcast_read (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .data_i  (bcast_read_d),
      .data_o  (bcast_read_q)
  );

  assign read_pending_q = bcast_read_q.pending;
  assign read_keep_q = bcast_read_q.keep;
  assign read_tag_q = bcast_read_q.tag;

  assign trig_evb_desc_valid_o = desc_valid_q;
  assign trig_evb_desc_o = desc_q;
  assign queue_bcast_read_valid_o = ((read_pending_q && read_keep_q) || owner_taken)
      && !matrix_in_reset_i;
  assign queue_bcast_read_tag_o = owner_taken ? desc_q.tag : read_tag_q;

endmodule
