// Read queue formal harness

module tb_trig_queue_formal
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input logic                           clk_480_i,
    input logic                           reset_i,
    input logic        [BcCountWidth-1:0] bc_count_i,
    input logic                           matrix_in_reset_i,
    input logic                           push_valid_i,
    input read_entry_t                    push_i,
    input logic        [BcCountWidth-1:0] start_i,
    input logic        [   BcidWidth-1:0] bcid_i,
    input logic                           matrix_reset_i,
    input logic                           desc_ready_i,
    input logic                           issue_ok_i,
    input logic                           free_valid_i,
    input logic        [    TagWidth-1:0] free_tag_i
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);
  localparam int unsigned AddressWidth = $clog2(ReadQueueDepth);
  localparam int unsigned CountWidth = $clog2(ReadQueueDepth + 1);
  localparam int unsigned OtherWidth = $clog2(ReadQueueOtherPlaces + 1);
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumPlaceGroups = ReadQueueDepth / GroupSize;
  localparam int unsigned GroupCountWidth = $clog2(GroupSize + 1);

  // Where the watched tag's owner read is: a queue place, the head, the event builder, or none
  localparam logic [AddressWidth-1:0] PlaceNone = '1;
  localparam logic [AddressWidth-1:0] PlaceHead = PlaceNone - 1'b1;
  localparam logic [AddressWidth-1:0] PlaceHanded = PlaceNone - 2'd2;

  logic                                                  rst_ni;
  logic        [    PhaseWidth-1:0]                      phase;
  logic                                                  other_full;
  logic        [      TagWidth-1:0]                      lookup_tag;
  logic                                                  desc_valid;
  read_desc_t                                            desc;
  logic                                                  read_valid;
  logic        [      TagWidth-1:0]                      read_tag;

  logic        [  AddressWidth-1:0]                      queue_read;
  logic        [  AddressWidth-1:0]                      queue_write;
  logic        [    CountWidth-1:0]                      queue_count;
  logic        [    OtherWidth-1:0]                      queue_other;
  logic                                                  queue_head_valid;
  read_entry_t                                           queue_head;
  read_entry_t [ReadQueueDepth-1:0]                      queue_entry;
  logic        [ReadQueueDepth-1:0]                      queue_live;
  logic                                                  push;
  logic                                                  load;
  logic                                                  desc_owner_taken;

  logic        [      TagWidth-1:0]                      watch_tag_q;
  logic        [  AddressWidth-1:0]                      watch_place_q;
  logic        [       NumTags-1:0]                      owner_out;
  logic        [       NumTags-1:0]                      handed;
  logic        [    CountWidth-1:0]                      owners_out_q;
  logic        [    CountWidth-1:0]                      queued_owners_q;
  logic        [    CountWidth-1:0]                      handed_count_q;
  logic        [NumPlaceGroups-1:0][GroupCountWidth-1:0] other_group_q;
  logic        [    CountWidth-1:0]                      other_live;
  logic                                                  groups_ok;
  logic                                                  queue_ok;
  logic                                                  watch_once;
  logic                                                  copies_ok;
  logic                                                  handed_valid_q;
  logic                                                  handed_keep_q;
  logic        [      TagWidth-1:0]                      handed_tag_q;
  logic                                                  offered_reset_q;
  logic                                                  read_due;
  logic                                                  read_ok;
  logic                                                  word_ok;
  logic                                                  flag_ok;

  // Reset for the first cycle and from the input, and phases from an arbitrary start
  jr_trig_formal_clock u_clock (
      .clk_480_i(clk_480_i),
      .reset_i  (reset_i),
      .started_o(),
      .rst_no   (rst_ni),
      .phase_o  (phase)
  );

  // Watch one tag, chosen freely and held, so that its properties hold for every tag
  always_ff @(posedge clk_480_i) begin
    watch_tag_q <= watch_tag_q;
  end

  // ---------------------------------------------------------------------------
  // Environment: the tag table and the event builder, as the table proof shows them

  // A non-owner read is pushed only while its places are not all taken, and an owner read only
  // for a tag without one, so never more than one per tag
  push_rule_m :
  assume property (@(posedge clk_480_i) !push_valid_i || (rst_ni && (push_i.owner ?
      (!owner_out[push_i.tag] && (32'(owners_out_q) < NumTags)) : !other_full)));

  // The event builder frees a tag only at the end of an owner read it was handed
  free_owner_m :
  assume property (@(posedge clk_480_i) !free_valid_i || (rst_ni && handed[free_tag_i]
      && (handed_count_q != '0)));

  // ---------------------------------------------------------------------------
  // Queue under test

  jr_trig_queue u_queue (
      .clk_i                     (clk_480_i),
      .rst_ni                    (rst_ni),
      .bx_valid_i                (1'b1),
      .bx_phase_i                (phase),
      .bcast_queue_bc_count_i    (bc_count_i),
      .matrix_in_reset_i         (matrix_in_reset_i),
      .table_queue_push_valid_i  (push_valid_i),
      .table_queue_push_i        (push_i),
      .queue_table_other_full_o  (other_full),
      .queue_table_lookup_tag_o  (lookup_tag),
      .table_queue_start_i       (start_i),
      .table_queue_bcid_i        (bcid_i),
      .table_queue_matrix_reset_i(matrix_reset_i),
      .table_queue_stream_i      (1'b0),
      .table_queue_frame_code_i  ('0),
      .table_queue_first_ts_i    ('0),
      .trig_evb_desc_valid_o     (desc_valid),
      .trig_evb_desc_o           (desc),
      .evb_trig_desc_ready_i     (desc_ready_i),
      .evb_trig_issue_ok_i       (issue_ok_i),
      .queue_bcast_read_valid_o  (read_valid),
      .queue_bcast_read_tag_o    (read_tag)
  );

  assign queue_write      = u_queue.state.write_pointer;
  assign queue_read       = u_queue.state.read_pointer;
  assign queue_count      = u_queue.state.count;
  assign queue_other      = u_queue.state.other_count;
  assign queue_head_valid = u_queue.state.head_valid;
  assign queue_head       = u_queue.state.head;
  assign push             = u_queue.push;
  assign load             = u_queue.load;
  assign desc_owner_taken = desc_valid && desc_ready_i && desc.owner;

  // Mark the live places from the read pointer up to the write pointer. Compare each place
  // with the pointers rather than subtract, because the subtraction kept the induction from
  // closing. A full queue cannot occur, as queue_ok_f shows.
  always_comb begin
    for (int unsigned place = 0; place < ReadQueueDepth; place++) begin
      queue_entry[place] = u_queue.entries_q[place];
      if (queue_count == '0) begin
        queue_live[place] = 1'b0;
      end else if (queue_read < queue_write) begin
        queue_live[place] = (AddressWidth'(place) >= queue_read)
            && (AddressWidth'(place) < queue_write);
      end else begin
        queue_live[place] = (AddressWidth'(place) >= queue_read)
            || (AddressWidth'(place) < queue_write);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of the owner reads

  // Owner reads pushed, and handed to the event builder, until their end
  jr_trig_tag_flags u_owner_out (
      .clk_480_i   (clk_480_i),
      .rst_ni      (rst_ni),
      .set_i       ((push && push_i.owner) ? (NumTags'(1) << push_i.tag) : '0),
      .free_valid_i(free_valid_i),
      .free_tag_i  (free_tag_i),
      .flags_o     (owner_out)
  );

  jr_trig_tag_flags u_handed (
      .clk_480_i   (clk_480_i),
      .rst_ni      (rst_ni),
      .set_i       (desc_owner_taken ? (NumTags'(1) << desc.tag) : '0),
      .free_valid_i(free_valid_i),
      .free_tag_i  (free_tag_i),
      .flags_o     (handed)
  );

  // Count owner reads out, queued and handed over, and per group of places the non-owner reads,
  // as they enter and leave
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owners_out_q    <= '0;
      queued_owners_q <= '0;
      handed_count_q  <= '0;
      other_group_q   <= '0;
    end else begin
      owners_out_q <= owners_out_q + CountWidth'(push && push_i.owner) - CountWidth'(free_valid_i);
      queued_owners_q <= queued_owners_q + CountWidth'(push && push_i.owner)
          - CountWidth'(desc_owner_taken);
      handed_count_q <= handed_count_q + CountWidth'(desc_owner_taken) - CountWidth'(free_valid_i);
      for (int unsigned group = 0; group < NumPlaceGroups; group++) begin
        other_group_q[group] <= other_group_q[group]
            + GroupCountWidth'(push && !push_i.owner && (32'(queue_write) / GroupSize == group))
            - GroupCountWidth'(load && !queue_entry[queue_read].owner
                && (32'(queue_read) / GroupSize == group));
      end
    end
  end

  always_comb begin
    groups_ok  = 1'b1;
    other_live = '0;
    for (int unsigned group = 0; group < NumPlaceGroups; group++) begin
      logic [GroupCountWidth-1:0] members;
      members = '0;
      for (int unsigned member = 0; member < GroupSize; member++) begin
        members += GroupCountWidth'(queue_live[GroupSize*group+member]
            && !queue_entry[GroupSize*group+member].owner);
      end
      groups_ok &= (members == other_group_q[group]);
      other_live += CountWidth'(other_group_q[group]);
    end
  end

  // Place of the watched tag's owner read
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_place_q <= PlaceNone;
    end else if (push && push_i.owner && (push_i.tag == watch_tag_q)) begin
      watch_place_q <= queue_write;
    end else if (load && queue_entry[queue_read].owner
                 && (queue_entry[queue_read].tag == watch_tag_q)) begin
      watch_place_q <= PlaceHead;
    end else if (desc_owner_taken && (desc.tag == watch_tag_q)) begin
      watch_place_q <= PlaceHanded;
    end else if (free_valid_i && (free_tag_i == watch_tag_q)) begin
      watch_place_q <= PlaceNone;
    end
  end

  // The watched tag's owner read is where the shadow says, and nowhere else
  always_comb begin
    watch_once = ((watch_place_q != PlaceNone) == owner_out[watch_tag_q])
        && ((watch_place_q == PlaceHanded) == handed[watch_tag_q])
        && ((watch_place_q == PlaceHead) == (queue_head_valid && queue_head.owner
            && (queue_head.tag == watch_tag_q)));
    for (int unsigned place = 0; place < ReadQueueDepth; place++) begin
      watch_once &= (queue_live[place] && queue_entry[place].owner
          && (queue_entry[place].tag == watch_tag_q)) == (watch_place_q == AddressWidth'(place));
    end
  end

  // Queue pointers and counts agree with what the shadow counted
  always_comb begin
    logic [AddressWidth:0] span;
    if (queue_write >= queue_read) begin
      span = (AddressWidth + 1)'(queue_write) - (AddressWidth + 1)'(queue_read);
    end else begin
      span = (AddressWidth + 1)'(queue_write) + (AddressWidth + 1)'(ReadQueueDepth)
          - (AddressWidth + 1)'(queue_read);
    end
    queue_ok = (32'(queue_read) < ReadQueueDepth) && (32'(queue_write) < ReadQueueDepth)
        && (32'(queue_count) < ReadQueueDepth) && (CountWidth'(span) == queue_count)
        && (32'(queue_other) <= ReadQueueOtherPlaces)
        && (32'(queue_other) == 32'(other_live) + 32'(queue_head_valid && !queue_head.owner))
        && (32'(queue_count) + 32'(queue_head_valid)
            == 32'(queued_owners_q) + 32'(queue_other))
        && (32'(owners_out_q) == 32'(queued_owners_q) + 32'(handed_count_q))
        && (32'(owners_out_q) <= NumTags)
        && (!u_queue.desc_valid_q || (queue_head_valid
            && (u_queue.desc_q.owner == queue_head.owner)
            && (u_queue.desc_q.discard == queue_head.discard)
            && (u_queue.desc_q.tag == queue_head.tag)));
  end

  // Triplicated copies agree
  assign copies_ok = (u_queue.u_state.u_copy_a.value_q == u_queue.u_state.u_copy_b.value_q)
      && (u_queue.u_state.u_copy_b.value_q == u_queue.u_state.u_copy_c.value_q)
      && (u_queue.u_entries.u_copy_a.value_q == u_queue.u_entries.u_copy_b.value_q)
      && (u_queue.u_entries.u_copy_b.value_q == u_queue.u_entries.u_copy_c.value_q)
      && (u_queue.u_settle.u_copy_a.value_q == u_queue.u_settle.u_copy_b.value_q)
      && (u_queue.u_settle.u_copy_b.value_q == u_queue.u_settle.u_copy_c.value_q)
      && (u_queue.u_issue.u_copy_a.value_q == u_queue.u_issue.u_copy_b.value_q)
      && (u_queue.u_issue.u_copy_b.value_q == u_queue.u_issue.u_copy_c.value_q)
      && (u_queue.u_bcast_read.u_copy_a.value_q == u_queue.u_bcast_read.u_copy_b.value_q)
      && (u_queue.u_bcast_read.u_copy_b.value_q == u_queue.u_bcast_read.u_copy_c.value_q);

  // ---------------------------------------------------------------------------
  // Shadow of the owner read between its hand-over and its broadcast word

  // An owner read taken in this BC waits for the word loaded in phase 11, and a matrix seen in
  // reset from its hand-over on keeps it off that word
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_valid_q <= 1'b0;
      handed_keep_q  <= 1'b0;
      handed_tag_q   <= '0;
    end else if (phase == LastPhase) begin
      handed_valid_q <= 1'b0;
    end else if (desc_owner_taken) begin
      handed_valid_q <= 1'b1;
      handed_keep_q  <= !matrix_in_reset_i;
      handed_tag_q   <= desc.tag;
    end else if (matrix_in_reset_i) begin
      handed_keep_q <= 1'b0;
    end
  end

  // An owner read still offered after a cycle with the matrix seen in reset
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_reset_q <= 1'b0;
    end else begin
      offered_reset_q <= desc_valid && desc.owner && !desc_ready_i
          && (offered_reset_q || matrix_in_reset_i);
    end
  end

  assign read_due = !matrix_in_reset_i && (desc_owner_taken || (handed_valid_q && handed_keep_q));

  // The word loaded in phase 11 carries exactly the read due, with its tag
  assign word_ok = (phase != LastPhase) || ((read_valid == read_due)
      && (!read_due || (read_tag == (desc_owner_taken ? desc.tag : handed_tag_q))));

  // No owner read is taken or started while another waits for its word
  assign read_ok = !(handed_valid_q && (desc_owner_taken || u_queue.owner_go))
      && (u_queue.read_pending_q == handed_valid_q)
      && (!handed_valid_q || ((u_queue.read_keep_q == handed_keep_q)
          && (u_queue.read_tag_q == handed_tag_q)))
      && !(handed_valid_q && u_queue.desc_valid_q && u_queue.desc_q.owner);

  assign flag_ok = !(desc_valid && desc.owner && offered_reset_q) || desc.matrix_reset;

  // ---------------------------------------------------------------------------
  // Properties

  // Every owner read handed over goes on its broadcast word unless a matrix reset keeps it off,
  // and no two meet on one word
  read_word_f :
  assert property (@(posedge clk_480_i) !rst_ni || word_ok);

  read_once_f :
  assert property (@(posedge clk_480_i) !rst_ni || read_ok);

  // An owner read offered across a matrix reset carries the flag when it is taken
  read_flag_f :
  assert property (@(posedge clk_480_i) !rst_ni || flag_ok);

  // A push never lands on a place still in use
  push_room_f :
  assert property (@(posedge clk_480_i) !rst_ni || !push_valid_i
      || (32'(queue_count) < ReadQueueDepth));

  // An owner read that entered the queue stays in exactly one place until its end, so a tag has
  // at most one owner read in the queue and none is lost
  owner_once_f :
  assert property (@(posedge clk_480_i) !rst_ni || watch_once);

  // Invariants that make the proof inductive
  queue_ok_f :
  assert property (@(posedge clk_480_i) !rst_ni || queue_ok);

  groups_ok_f :
  assert property (@(posedge clk_480_i) !rst_ni || groups_ok);


  copies_ok_f :
  assert property (@(posedge clk_480_i) !rst_ni || copies_ok);

endmodule
