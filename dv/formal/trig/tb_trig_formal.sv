// Trigger unit formal harness

module tb_trig_formal
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input logic                    clk_480_i,
    input logic                    reset_i,
    input logic                    trig_valid_i,
    input logic [             3:0] trig_pattern_i,
    input logic [             3:0] trig_base_i,
    input logic                    read_valid_i,
    input logic [    TagWidth-1:0] read_tag_i,
    input logic                    bcr_i,
    input logic [     TsWidth-1:0] ts_i,
    input logic                    stream_enable_i,
    input logic                    latency_write_i,
    input logic                    entry_write_i,
    input logic [LatencyWidth-1:0] latency_i,
    input logic [             1:0] frame_code_i,
    input logic [            15:0] tag_timeout_i,
    input logic [ PhasesPerBc-1:0] inject_i,
    input logic                    matrix_in_reset_i,
    input logic                    desc_ready_i,
    input logic                    issue_ok_i,
    input logic                    free_valid_i,
    input logic [    TagWidth-1:0] free_tag_i
);

  localparam logic [PhaseWidth-1:0] CommandPhase = PhaseWidth'(10);
  localparam int unsigned AddressWidth = $clog2(ReadQueueDepth);
  localparam int unsigned CountWidth = $clog2(ReadQueueDepth + 1);

  logic                               rst_ni;
  logic          [    PhaseWidth-1:0] phase;
  logic          [      TagWidth-1:0] watch_tag_q;
  cmd_trig_t                          trigger;
  bcast_t                             bcast;
  logic                               desc_valid;
  read_desc_t                         desc;
  logic          [               2:0] accepted_count;
  logic          [               2:0] refused_count;
  logic                               timeout_event;
  logic                               read_unknown;
  logic                               read_dropped;
  logic          [        TagWidth:0] tags_pending;
  stream_write_t                      stream_write;

  logic                               desc_owner_taken;
  logic          [       NumTags-1:0] accept;
  logic          [       NumTags-1:0] reading;
  logic          [       NumTags-1:0] busy;
  logic          [       NumTags-1:0] handed;
  logic          [       NumTags-1:0] held;
  logic          [  AddressWidth-1:0] queue_read;
  logic          [    CountWidth-1:0] queue_count;
  logic                               queue_head_valid;
  read_entry_t                        queue_head;
  read_entry_t   [ReadQueueDepth-1:0] queue_entry;
  logic          [ReadQueueDepth-1:0] queue_live;
  logic                               push_valid;
  read_entry_t                        push_entry;
  logic                               watch_seen;
  logic                               watch_twice;
  logic                               owners_ok;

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
  // Environment

  // Decoded commands arrive in their release phase, one per BC, and not in reset
  command_phase_m :
  assume property (@(posedge clk_480_i) !(trig_valid_i || read_valid_i)
      || ((phase == CommandPhase) && rst_ni && !(trig_valid_i && read_valid_i)));

  // The event builder frees a tag only at the end of an owner read it was handed
  free_owner_m :
  assume property (@(posedge clk_480_i) !free_valid_i || (rst_ni && handed[free_tag_i]));

  assign trigger = '{valid: trig_valid_i, pattern: trig_pattern_i, tag_base: trig_base_i};

  // Register writes as the register unit passes them on, one kind at a time
  assign stream_write = '{
          latency_write: latency_write_i,
          entry_write: entry_write_i && !latency_write_i,
          latency: latency_i,
          frame_code: frame_code_i
      };

  // ---------------------------------------------------------------------------
  // Unit under test; the job script cuts the broadcast unit

  jr_trig u_trig (
      .clk_480_i                (clk_480_i),
      .rst_480_ni               (rst_ni),
      .bx_valid_i               (1'b1),
      .bx_phase_i               (phase),
      .bx_ts_i                  (ts_i),
      .cfg_trig_stream_enable_i (stream_enable_i),
      .cfg_trig_stream_write_i  (stream_write),
      .cfg_trig_tag_timeout_i   (tag_timeout_i),
      .matrix_in_reset_i        (matrix_in_reset_i),
      .cmd_trig_trigger_i       (trigger),
      .cmd_trig_read_valid_i    (read_valid_i),
      .cmd_trig_read_tag_i      (read_tag_i),
      .cmd_trig_bcr_i           (bcr_i),
      .cal_trig_inject_samples_i(inject_i),
      .trig_col_bcast_o         (bcast),
      .trig_evb_desc_valid_o    (desc_valid),
      .trig_evb_desc_o          (desc),
      .evb_trig_desc_ready_i    (desc_ready_i),
      .evb_trig_issue_ok_i      (issue_ok_i),
      .evb_trig_tag_free_valid_i(free_valid_i),
      .evb_trig_tag_free_tag_i  (free_tag_i),
      .trig_cfg_accepted_o      (accepted_count),
      .trig_cfg_refused_o       (refused_count),
      .trig_cfg_timeout_o       (timeout_event),
      .trig_cfg_read_unknown_o  (read_unknown),
      .trig_cfg_read_dropped_o  (read_dropped),
      .trig_cfg_tags_pending_o  (tags_pending),
      .trig_cfg_ignored_o       (),
      .trig_cfg_streaming_o     (),
      .trig_cfg_latency_o       ()
  );

  // ---------------------------------------------------------------------------
  // Shadow of tag ownership from the ports

  assign desc_owner_taken = desc_valid && desc_ready_i && desc.owner;
  assign accept = u_trig.u_table.accept;

  // Owner reads handed to the event builder, and tags issued to a trigger, until the owner read
  // ends
  jr_trig_tag_flags u_handed (
      .clk_480_i   (clk_480_i),
      .rst_ni      (rst_ni),
      .set_i       (desc_owner_taken ? (NumTags'(1) << desc.tag) : '0),
      .free_valid_i(free_valid_i),
      .free_tag_i  (free_tag_i),
      .flags_o     (handed)
  );

  jr_trig_tag_flags u_held (
      .clk_480_i   (clk_480_i),
      .rst_ni      (rst_ni),
      .set_i       (accept),
      .free_valid_i(free_valid_i),
      .free_tag_i  (free_tag_i),
      .flags_o     (held)
  );

  jr_trig_tag_states u_states (
      .state_i  (u_trig.u_table.state_flat),
      .reading_o(reading),
      .busy_o   (busy)
  );

  // ---------------------------------------------------------------------------
  // Read queue contents

  assign queue_read       = u_trig.u_queue.state.read_pointer;
  assign queue_count      = u_trig.u_queue.state.count;
  assign queue_head_valid = u_trig.u_queue.state.head_valid;
  assign queue_head       = u_trig.u_queue.state.head;
  assign push_valid       = u_trig.u_table.push_valid_q;
  assign push_entry       = u_trig.u_table.push_q;

  // Mark the live places between the read and write pointers
  always_comb begin
    for (int unsigned place = 0; place < ReadQueueDepth; place++) begin
      logic [AddressWidth:0] offset;
      queue_entry[place] = u_trig.u_queue.entries_q[place];
      if (AddressWidth'(place) >= queue_read) begin
        offset = (AddressWidth + 1)'(place) - (AddressWidth + 1)'(queue_read);
      end else begin
        offset = (AddressWidth + 1)'(place) + (AddressWidth + 1)'(ReadQueueDepth)
            - (AddressWidth + 1)'(queue_read);
      end
      queue_live[place] = (CountWidth'(offset) < queue_count);
    end
  end

  // Every owner read on its way belongs to a tag in reading, and the watched tag has at most one
  always_comb begin
    logic entry_watched;
    owners_ok = ((handed & ~reading) == '0)
        && (!push_valid || !push_entry.owner || reading[push_entry.tag])
        && (!queue_head_valid || !queue_head.owner || reading[queue_head.tag]);
    watch_seen = handed[watch_tag_q];
    watch_twice = 1'b0;
    entry_watched = push_valid && push_entry.owner && (push_entry.tag == watch_tag_q);
    watch_twice |= watch_seen && entry_watched;
    watch_seen |= entry_watched;
    entry_watched = queue_head_valid && queue_head.owner && (queue_head.tag == watch_tag_q);
    watch_twice |= watch_seen && entry_watched;
    watch_seen |= entry_watched;
    for (int unsigned place = 0; place < ReadQueueDepth; place++) begin
      owners_ok &= !queue_live[place] || !queue_entry[place].owner
          || reading[queue_entry[place].tag];
      entry_watched = queue_live[place] && queue_entry[place].owner
          && (queue_entry[place].tag == watch_tag_q);
      watch_twice |= watch_seen && entry_watched;
      watch_seen |= entry_watched;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  // A tag is never given to a second trigger while pending or reading
  accept_free_f :
  assert property (@(posedge clk_480_i) !rst_ni || ((accept & held) == '0));

  // A tag leaves pending or reading only when its owner read ends
  held_state_f :
  assert property (@(posedge clk_480_i) !rst_ni || (busy == held));

  // At most one owner read per tag, from the table push to the event builder
  owner_once_f :
  assert property (@(posedge clk_480_i) !rst_ni || !watch_twice);

  // Every tag in reading has its owner read, and no other tag has one
  owner_reading_f :
  assert property (@(posedge clk_480_i) !rst_ni || (watch_seen == reading[watch_tag_q]));

  // Owner reads are handed over, queued and pushed only for tags in reading
  owners_reading_f :
  assert property (@(posedge clk_480_i) !rst_ni || owners_ok);

endmodule
