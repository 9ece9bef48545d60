// Tag ownership assertions

module jr_trig_tags_sva
  import jr_pkg::*;
  import jr_trig_pkg::*;
#(
    localparam int unsigned AddressWidth = $clog2(ReadQueueDepth),
    localparam int unsigned CountWidth   = $clog2(ReadQueueDepth + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  desc_valid_i,
    // Only the owner flag and the tag of a read are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input read_desc_t                            desc_i,
    input logic                                  desc_ready_i,
    input logic                                  tag_free_valid_i,
    input logic        [      TagWidth-1:0]      tag_free_tag_i,
    input logic        [       NumTags-1:0]      accept_i,
    input logic        [       NumTags-1:0]      frame_accept_i,
    input logic        [       NumTags-1:0][1:0] state_i,
    input logic                                  push_valid_i,
    input read_entry_t                           push_i,
    input logic        [  AddressWidth-1:0]      queue_read_i,
    input logic        [    CountWidth-1:0]      queue_count_i,
    input logic                                  queue_head_valid_i,
    input read_entry_t                           queue_head_i,
    input read_entry_t [ReadQueueDepth-1:0]      queue_memory_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [NumTags-1:0] handed;
  logic [NumTags-1:0] held;
  logic [NumTags-1:0] reading;
  logic [NumTags-1:0] busy;
  logic [NumTags-1:0] owner_seen;
  logic [NumTags-1:0] owner_twice;
  logic               desc_owner_taken;

  assign desc_owner_taken = desc_valid_i && desc_ready_i && desc_i.owner;

  // Owner reads at the event builder, and tags issued to a trigger, until the tag is freed
  jr_trig_tag_flags u_handed (
      .clk_480_i   (clk_i),
      .rst_ni      (rst_ni),
      .set_i       (desc_owner_taken ? (NumTags'(1) << desc_i.tag) : '0),
      .free_valid_i(tag_free_valid_i),
      .free_tag_i  (tag_free_tag_i),
      .flags_o     (handed)
  );

  jr_trig_tag_flags u_held (
      .clk_480_i   (clk_i),
      .rst_ni      (rst_ni),
      .set_i       (accept_i),
      .free_valid_i(tag_free_valid_i),
      .free_tag_i  (tag_free_tag_i),
      .flags_o     (held)
  );

  jr_trig_tag_states u_states (
      .state_i  (state_i),
      .reading_o(reading),
      .busy_o   (busy)
  );

  // Collect the owner reads of every tag, from the table push to the event builder
  always_comb begin
    owner_seen  = handed;
    owner_twice = '0;
    if (push_valid_i && push_i.owner) begin
      owner_twice |= owner_seen & (NumTags'(1) << push_i.tag);
      owner_seen |= NumTags'(1) << push_i.tag;
    end
    if (queue_head_valid_i && queue_head_i.owner) begin
      owner_twice |= owner_seen & (NumTags'(1) << queue_head_i.tag);
      owner_seen |= NumTags'(1) << queue_head_i.tag;
    end
    for (int unsigned offset = 0; offset < ReadQueueDepth; offset++) begin
      logic [AddressWidth:0] place;
      place = (AddressWidth + 1)'(queue_read_i) + (AddressWidth + 1)'(offset);
      if (32'(place) >= ReadQueueDepth) begin
        place = place - (AddressWidth + 1)'(ReadQueueDepth);
      end
      if ((CountWidth'(offset) < queue_count_i) && queue_memory_i[place[AddressWidth-1:0]].owner)
      begin
        owner_twice |= owner_seen & (NumTags'(1) << queue_memory_i[place[AddressWidth-1:0]].tag);
        owner_seen |= NumTags'(1) << queue_memory_i[place[AddressWidth-1:0]].tag;
      end
    end
  end

  // A tag is never given to a second trigger while pending or reading
  accept_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (accept_i & held) == '0);

  // A tag is not given to a new frame until the read of its last frame or trigger has ended
  frame_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (frame_accept_i & held) == '0);

  // A tag leaves pending or reading only when its owner read ends
  held_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy == held);

  // The event builder frees only a tag whose owner read it was handed
  free_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_free_valid_i |-> handed[tag_free_tag_i]);

  // At most one owner read per tag, and exactly one for each tag in reading
  owner_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_twice == '0);

  owner_reading_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_seen == reading);

  handed_reading_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (handed & ~reading) == '0);

  // The owner end frees the tag in the next cycle
  free_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_free_valid_i |=> !busy[$past(
      tag_free_tag_i
  )]);

endmodule

bind jr_trig jr_trig_tags_sva u_jr_trig_tags_sva (
    .clk_i             (clk_480_i),
    .rst_ni            (rst_480_ni),
    .desc_valid_i      (trig_evb_desc_valid_o),
    .desc_i            (trig_evb_desc_o),
    .desc_ready_i      (evb_trig_desc_ready_i),
    .tag_free_valid_i  (evb_trig_tag_free_valid_i),
    .tag_free_tag_i    (evb_trig_tag_free_tag_i),
    .accept_i          (u_table.accept),
    .frame_accept_i    (u_table.frame_accept),
    .state_i           (u_table.state_flat),
    .push_valid_i      (u_table.push_valid_q),
    .push_i            (u_table.push_q),
    .queue_read_i      (u_queue.state.read_pointer),
    .queue_count_i     (u_queue.state.count),
    .queue_head_valid_i(u_queue.state.head_valid),
    .queue_head_i      (u_queue.state.head),
    .queue_memory_i    (u_queue.entries_q)
);
