// Column segment checker

module jr_col_segment_chk
  import jr_pkg::*;
#(
    parameter  int unsigned NUM_REGIONS        = 32,
    parameter  bit          HAS_UPPER          = 1'b1,
    // Longest wait on a row that holds the tag and is still in staging, in BCs
    parameter  int unsigned STAGING_WAIT_BOUND = 64,
    // BCs between a grant and the next decision on the same region
    parameter  int unsigned DRAIN_PIPELINE     = 2,
    localparam int unsigned QueueCountWidth    = $clog2(SegTagQueueDepth + 1)
) (
    input logic                            clk_bx_i,
    input logic                            rst_bx_ni,
    input logic                            periph_rst_i,
    input logic                            bcast_seg_read_valid_i,
    input logic                            tag_queue_push_ready,
    input logic      [QueueCountWidth-1:0] tag_queue_count,
    input logic                            head_valid,
    input logic      [       TagWidth-1:0] head_tag,
    input logic      [    NUM_REGIONS-1:0] region_seg_pend_i,
    input logic      [    NUM_REGIONS-1:0] region_seg_ready_i,
    input logic      [    NUM_REGIONS-1:0] seg_region_grant_o,
    input logic                            own_active,
    input logic                            forward_active,
    input logic                            hold_valid_q,
    input logic                            tag_done,
    // The top segment has no segment above, and the slots of a beat are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                            up_seg_beat_valid_i,
    input col_beat_t                       up_seg_beat_i,
    input logic                            down_push_valid,
    input logic                            down_push_ready,
    input col_beat_t                       down_push_beat
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CountWidth = 16;

  logic                                                pend_any;
  logic         [     NUM_REGIONS-1:0]                 pend_lowest;
  logic                                                lowest_ready;
  logic                                                room;
  logic                                                grant_any;
  logic                                                blocked;
  logic                                                last_valid_q;
  logic         [RegionIndexWidth-1:0]                 last_region_q;
  logic         [     BeatTsWidth-1:0]                 last_ts_q;
  logic         [  BeatIndexWidth-1:0]                 last_index_q;
  logic         [    RegionPixels-1:0]                 last_hitmap_q;
  slot_layout_t                                        last_layout_q;
  logic                                                last_whole_q;
  logic                                                push_whole;
  logic                                                same_entry;
  logic                                                next_entry;
  logic         [     NUM_REGIONS-1:0][CountWidth-1:0] wait_count_q;
  logic         [     NUM_REGIONS-1:0][CountWidth-1:0] ahead_count_q;
  logic         [     NUM_REGIONS-1:0]                 drain_in_bound;

  assign pend_any = |region_seg_pend_i;
  assign pend_lowest = region_seg_pend_i & (~region_seg_pend_i + 1'b1);
  assign lowest_ready = |(pend_lowest & region_seg_ready_i);
  assign room = !hold_valid_q || down_push_ready;
  assign grant_any = |seg_region_grant_o;
  assign blocked = own_active && pend_any && lowest_ready && !room;

  // Last beat of an entry of r slot rows: beat max(r, 1) - 1, for r = ceil(hits x fields / 8)
  function automatic logic entry_ends(logic [RegionPixels-1:0] hitmap, slot_layout_t layout,
                                      logic [BeatIndexWidth-1:0] index);
    int unsigned fields;
    int unsigned rows;
    fields = $countones(hitmap) * (32'(layout.tot) + 32'(layout.toa));
    rows   = (fields + SlotsPerRow - 1) / SlotsPerRow;
    return 32'(index) == ((rows == 0) ? 0 : rows - 1);
  endfunction

  // Tag queue: issue credits keep it from overflowing. A read still in the broadcast line when
  // the periphery reset starts meets the flush and is dropped with the queue, as a reset must.
  tag_queue_no_overflow_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || !bcast_seg_read_valid_i || tag_queue_push_ready || periph_rst_i);

  tag_queue_depth_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (32'(tag_queue_count) <= SegTagQueueDepth));

  // Grants go to the lowest pending region only, and only when it is ready
  grant_one_hot_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || $onehot0(seg_region_grant_o));

  grant_lowest_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || ((seg_region_grant_o & ~pend_lowest) == '0));

  grant_ready_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || ((seg_region_grant_o & ~region_seg_ready_i) == '0));

  staging_blocks_higher_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || !(own_active && pend_any && !lowest_ready) ||
      !grant_any);

  grant_when_possible_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || !(own_active && pend_any && lowest_ready && room) ||
      grant_any);

  no_grant_in_reset_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !periph_rst_i || !grant_any);

  // A tag never comes back to a region once its segment has moved on
  no_pend_while_forwarding_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !forward_active || !pend_any);

  // Pushes toward the periphery
  push_has_room_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !down_push_valid || down_push_ready);

  push_tag_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || !down_push_valid || (down_push_beat.tag == head_tag));

  if (HAS_UPPER) begin : g_upper
    upper_tag_a :
    assert property (@(posedge clk_bx_i)
      !rst_bx_ni || !(forward_active && up_seg_beat_valid_i) ||
        (up_seg_beat_i.tag == head_tag));
  end

  // The last flag ends exactly one tag
  last_ends_tag_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || ((down_push_valid && down_push_beat.last) == tag_done));

  tag_done_needs_head_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !tag_done || head_valid);

  // Beats of one tag leave in ascending region order, and markers only alone. A region sends
  // its entries one after the other, each with its own timestamp bits, and the beats of an
  // entry in index order with nothing between them.
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      last_valid_q  <= 1'b0;
      last_region_q <= '0;
      last_ts_q     <= '0;
      last_index_q  <= '0;
      last_hitmap_q <= '0;
      last_layout_q <= '0;
      last_whole_q  <= 1'b1;
    end else if (periph_rst_i || tag_done) begin
      last_valid_q  <= 1'b0;
      last_region_q <= '0;
      last_ts_q     <= '0;
      last_index_q  <= '0;
      last_hitmap_q <= '0;
      last_layout_q <= '0;
      last_whole_q  <= 1'b1;
    end else if (down_push_valid) begin
      last_valid_q  <= 1'b1;
      last_region_q <= down_push_beat.region;
      last_ts_q     <= down_push_beat.ts;
      last_index_q  <= down_push_beat.index;
      last_hitmap_q <= down_push_beat.hitmap;
      last_layout_q <= down_push_beat.layout;
      last_whole_q  <= push_whole;
    end
  end

  assign push_whole = entry_ends(
      down_push_beat.hitmap, down_push_beat.layout, down_push_beat.index
  );

  assign same_entry = !last_whole_q && (down_push_beat.region == last_region_q)
      && (down_push_beat.ts == last_ts_q) && (down_push_beat.hitmap == last_hitmap_q)
      && (down_push_beat.layout == last_layout_q) && (down_push_beat.index == last_index_q + 1'b1);
  assign next_entry = last_whole_q && ((down_push_beat.region > last_region_q) ||
      ((down_push_beat.region == last_region_q) && (down_push_beat.ts != last_ts_q)));

  ascending_regions_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      down_push_valid && last_valid_q |->
      !down_push_beat.empty && ((down_push_beat.index != '0) ? same_entry : next_entry));

  first_beat_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      down_push_valid && !last_valid_q |-> (down_push_beat.index == '0));

  // A column part ends only with the last beat of an entry
  last_beat_whole_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      down_push_valid && down_push_beat.last && !down_push_beat.empty |-> push_whole);

  four_beat_entry_c :
  cover property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      down_push_valid && (32'(down_push_beat.index) == EntrySlotRowsMax - 1));

  empty_marker_alone_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      down_push_valid && down_push_beat.empty |->
      !last_valid_q && down_push_beat.last && (down_push_beat.hitmap == '0));

  // Own beats wait only for beats ahead, a full output, and rows still in staging
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_drain

    logic waiting;

    assign waiting = own_active && region_seg_pend_i[region];

    always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
      if (!rst_bx_ni) begin
        wait_count_q[region]  <= '0;
        ahead_count_q[region] <= '0;
      end else if (!waiting) begin
        wait_count_q[region]  <= '0;
        ahead_count_q[region] <= '0;
      end else begin
        if (wait_count_q[region] != '1) begin
          wait_count_q[region] <= wait_count_q[region] + 1'b1;
        end
        if ((grant_any || blocked) && (ahead_count_q[region] != '1)) begin
          ahead_count_q[region] <= ahead_count_q[region] + 1'b1;
        end
      end
    end

    assign drain_in_bound[region] = !waiting || (32'(wait_count_q[region]) <=
        32'(ahead_count_q[region]) + DRAIN_PIPELINE + STAGING_WAIT_BOUND);

    drain_bound_a :
    assert property (@(posedge clk_bx_i) !rst_bx_ni || drain_in_bound[region]);

  end

endmodule

bind jr_col_segment jr_col_segment_chk #(
    .NUM_REGIONS(NUM_REGIONS),
    .HAS_UPPER  (HAS_UPPER)
) u_jr_col_segment_chk (
    .clk_bx_i              (clk_bx_i),
    .rst_bx_ni             (rst_bx_ni),
    .periph_rst_i          (periph_rst_i),
    .bcast_seg_read_valid_i(bcast_seg_read_valid_i),
    .tag_queue_push_ready  (tag_queue_push_ready),
    .tag_queue_count       (tag_queue_count),
    .head_valid            (head_valid),
    .head_tag              (head_tag),
    .region_seg_pend_i     (region_seg_pend_i),
    .region_seg_ready_i    (region_seg_ready_i),
    .seg_region_grant_o    (seg_region_grant_o),
    .own_active            (own_active),
    .forward_active        (forward_active),
    .hold_valid_q          (hold_valid_q),
    .tag_done              (tag_done),
    .up_seg_beat_valid_i   (up_seg_beat_valid_i),
    .up_seg_beat_i         (up_seg_beat_i),
    .down_push_valid       (down_push_valid),
    .down_push_ready       (down_push_ready),
    .down_push_beat        (down_push_beat)
);
