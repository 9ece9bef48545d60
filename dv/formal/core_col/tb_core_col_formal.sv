// Column drain formal harness

module tb_core_col_formal
  import jr_pkg::*;
#(
    parameter  int unsigned LOW_REGIONS    = 2,
    parameter  int unsigned HIGH_REGIONS   = 1,
    parameter  int unsigned NUM_TAGS       = 4,
    parameter  int unsigned STAGING_WAIT   = 2,
    parameter  int unsigned POP_GAP        = 2,
    parameter  int unsigned DRAIN_BOUND    = 16,
    parameter  int unsigned CLOSE_BOUND    = 22,
    parameter  int unsigned LONG_WAIT      = 12,
    parameter  bit          STREAM         = 1'b0,
    // Beats a region holds for one tag: one entry of up to four beats with ToA
    parameter  int unsigned MAX_BEATS      = STREAM ? 3 : 2,
    localparam int unsigned NumRegions     = LOW_REGIONS + HIGH_REGIONS,
    localparam int unsigned WaitWidth      = $clog2(STAGING_WAIT + 1),
    localparam int unsigned BeatCountWidth = $clog2(EntrySlotRowsMax + 1)
) (
    input logic                                          clk_bx_i,
    input logic                                          periph_rst_i,
    input logic                                          read_valid_i,
    input logic [      TagWidth-1:0]                     read_tag_i,
    input logic [    NumRegions-1:0][BeatCountWidth-1:0] load_beats_i,
    input logic [    NumRegions-1:0][     WaitWidth-1:0] load_wait_i,
    input logic [    NumRegions-1:0]                     drop_i,
    input logic [    NumRegions-1:0][     WaitWidth-1:0] restage_wait_i,
    input logic [ColCreditWidth-1:0]                     fifo_pop_i
);

  localparam int unsigned NumSegments = 2;
  localparam logic [BeatCountWidth-1:0] MaxBeats = BeatCountWidth'(MAX_BEATS);
  localparam int unsigned PathStages = 5;
  localparam int unsigned TagIndexWidth = $clog2(NUM_TAGS);
  localparam int unsigned OrderWidth = $clog2(SegTagQueueDepth);
  localparam int unsigned OrderCountWidth = $clog2(SegTagQueueDepth + 1);
  localparam int unsigned CountWidth = 8;
  localparam int unsigned SumWidth = ColCreditWidth + 2;
  localparam logic [SumWidth-1:0] FifoDepth = SumWidth'(ColFifoDepth);

  // Segment phase code of forwarding, as jr_col_segment encodes it
  localparam logic SegPhaseForward = 1'b1;

  logic                                                                 started_q = 1'b0;
  logic                                                                 armed_q = 1'b0;
  logic                                                                 rst_bx_ni;
  logic                                                                 read_push;

  logic      [      NumRegions-1:0]                                     region_seg_pend;
  logic      [      NumRegions-1:0]                                     region_seg_ready;
  col_beat_t [      NumRegions-1:0]                                     region_seg_beat;
  logic      [      NumRegions-1:0]                                     seg_region_grant;
  logic      [      NumRegions-1:0][        NUM_TAGS-1:0]               region_held;
  logic      [     NumSegments-1:0]                                     seg_region_read_valid;
  logic      [     NumSegments-1:0][        TagWidth-1:0]               seg_region_read_tag;
  logic                                                                 high_down_valid;
  logic                                                                 low_up_ready;
  col_beat_t                                                            high_down_beat;
  logic                                                                 high_up_ready_unused;
  logic                                                                 low_down_valid;
  logic                                                                 output_ready;
  col_beat_t                                                            low_down_beat;
  logic                                                                 col_evb_beat_valid;
  col_beat_t                                                            col_evb_beat;

  logic      [  ColCreditWidth-1:0]                                     fifo_count_q;
  logic      [  ColCreditWidth-1:0]                                     credit_return_q;
  logic      [      CountWidth-1:0]                                     pop_stall_q;
  logic      [        NUM_TAGS-1:0]                                     outstanding_q;
  logic      [SegTagQueueDepth-1:0][   TagIndexWidth-1:0]               order_q;
  logic      [      OrderWidth-1:0]                                     order_read_q;
  logic      [      OrderWidth-1:0]                                     order_write_q;
  logic      [ OrderCountWidth-1:0]                                     order_count_q;
  logic                                                                 tag_closed;
  logic      [   TagIndexWidth-1:0]                                     order_head;
  logic      [      CountWidth-1:0]                                     close_age_q;
  logic      [      NumRegions-1:0][      CountWidth-1:0]               wait_q;
  logic      [        NUM_TAGS-1:0]                                     held_any;
  logic      [        SumWidth-1:0]                                     credit_sum;

  logic      [SegTagQueueDepth-1:0][   TagIndexWidth-1:0]               order_view;
  logic                                                                 order_ok;
  logic      [     NumSegments-1:0][ OrderCountWidth-1:0]               seg_count;
  logic      [     NumSegments-1:0][      OrderWidth-1:0]               seg_read;
  logic      [     NumSegments-1:0][      OrderWidth-1:0]               seg_write;
  logic      [     NumSegments-1:0]                                     seg_active;
  logic      [     NumSegments-1:0]                                     seg_forward;
  logic      [     NumSegments-1:0][SegTagQueueDepth-1:0][TagWidth-1:0] seg_view;
  logic      [     NumSegments-1:0]                                     seg_ok;
  logic      [     NumSegments-1:0]                                     seg_hold_ok;
  logic      [     NumSegments-1:0][        NUM_TAGS-1:0]               seg_queued;
  logic      [      PathStages-1:0]                                     path_valid;
  col_beat_t [      PathStages-1:0]                                     path_beat;
  logic                                                                 path_ok;
  logic      [      NumRegions-1:0]                                     region_ok;
  logic      [      NumRegions-1:0][        NUM_TAGS-1:0]               read_done;
  logic      [      NumRegions-1:0][        NUM_TAGS-1:0]               read_done_q;
  logic      [      NumRegions-1:0]                                     closed_done;
  logic      [      NumRegions-1:0]                                     done_ok;

  // Hold reset for the first BC, and send no read in the BC after it
  always_ff @(posedge clk_bx_i) begin
    started_q <= 1'b1;
    armed_q   <= started_q;
  end

  assign rst_bx_ni = started_q;
  assign read_push = read_valid_i && armed_q && !periph_rst_i;

  // ---------------------------------------------------------------------------
  // Environment

  // Issue reads under the credit rule, each tag once until the column closes it
  read_credit_m :
  assume property (@(posedge clk_bx_i) !read_valid_i || (armed_q && !periph_rst_i
      && (32'(order_count_q) < SegTagQueueDepth)
      && (32'(read_tag_i) < NUM_TAGS)
      && !outstanding_q[read_tag_i[TagIndexWidth-1:0]]));

  // Hold at most MAX_BEATS beats per tag, and leave staging within the wait
  for (genvar region = 0; region < NumRegions; region++) begin : g_load
    load_beats_m :
    assume property (@(posedge clk_bx_i) load_beats_i[region] <= MaxBeats);

    load_wait_m :
    assume property (@(posedge clk_bx_i) 32'(load_wait_i[region]) <= STAGING_WAIT);

    restage_wait_m :
    assume property (@(posedge clk_bx_i) 32'(restage_wait_i[region]) <= STAGING_WAIT);
  end

  // Pop only what the FIFO holds, and at least one beat every POP_GAP BCs while it holds any
  fifo_pop_m :
  assume property (@(posedge clk_bx_i) fifo_pop_i <= fifo_count_q);

  fifo_fair_m :
  assume property (@(posedge clk_bx_i) (fifo_count_q == '0) || (fifo_pop_i != '0)
      || (32'(pop_stall_q) < POP_GAP - 1));

  // ---------------------------------------------------------------------------
  // Stand-in regions

  for (genvar region = 0; region < NumRegions; region++) begin : g_region
    localparam int unsigned Segment = (region < LOW_REGIONS) ? 0 : 1;

    jr_region_standin #(
        .NUM_TAGS    (NUM_TAGS),
        .STAGING_WAIT(STAGING_WAIT),
        .STREAM      (STREAM)
    ) u_region (
        .clk_bx_i               (clk_bx_i),
        .rst_bx_ni              (rst_bx_ni),
        .periph_rst_i           (periph_rst_i),
        .load_valid_i           (read_push),
        .load_tag_i             (read_tag_i),
        .load_beats_i           (load_beats_i[region]),
        .load_wait_i            (load_wait_i[region]),
        .drop_i                 (drop_i[region]),
        .restage_wait_i         (restage_wait_i[region]),
        .seg_region_read_valid_i(seg_region_read_valid[Segment]),
        .seg_region_read_tag_i  (seg_region_read_tag[Segment]),
        .region_seg_pend_o      (region_seg_pend[region]),
        .region_seg_ready_o     (region_seg_ready[region]),
        .region_seg_beat_o      (region_seg_beat[region]),
        .seg_region_grant_i     (seg_region_grant[region]),
        .region_held_o          (region_held[region])
    );

    // Regions hold beats only for tags still queued in their own segment, and a segment that
    // forwards has drained its own regions of the head tag
    always_comb begin
      region_ok[region] = 1'b1;
      for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
        region_ok[region] &= (u_region.hold_q[tag].beats <= MaxBeats)
            && (32'(u_region.hold_q[tag].wait_count) <= STAGING_WAIT)
            && (!region_held[region][tag] || seg_queued[Segment][tag])
            && (!region_held[region][tag] || !seg_forward[Segment]
                || (32'(seg_view[Segment][0]) != tag));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column under test: two segments and the output, wired as in the core column

  jr_col_segment #(
      .NUM_REGIONS (HIGH_REGIONS),
      .FIRST_REGION(CoreRegionCols * SegmentRegionRows),
      .HAS_UPPER   (1'b0)
  ) u_high (
      .clk_bx_i               (clk_bx_i),
      .rst_bx_ni              (rst_bx_ni),
      .periph_rst_i           (periph_rst_i),
      .bcast_seg_read_valid_i (read_push),
      .bcast_seg_read_tag_i   (read_tag_i),
      .seg_region_read_valid_o(seg_region_read_valid[1]),
      .seg_region_read_tag_o  (seg_region_read_tag[1]),
      .region_seg_pend_i      (region_seg_pend[LOW_REGIONS+:HIGH_REGIONS]),
      .region_seg_ready_i     (region_seg_ready[LOW_REGIONS+:HIGH_REGIONS]),
      .region_seg_beat_i      (region_seg_beat[LOW_REGIONS+:HIGH_REGIONS]),
      .seg_region_grant_o     (seg_region_grant[LOW_REGIONS+:HIGH_REGIONS]),
      .up_seg_beat_valid_i    (1'b0),
      .seg_up_beat_ready_o    (high_up_ready_unused),
      .up_seg_beat_i          ('0),
      .seg_down_beat_valid_o  (high_down_valid),
      .down_seg_beat_ready_i  (low_up_ready),
      .seg_down_beat_o        (high_down_beat)
  );

  jr_col_segment #(
      .NUM_REGIONS (LOW_REGIONS),
      .FIRST_REGION(0),
      .HAS_UPPER   (1'b1)
  ) u_low (
      .clk_bx_i               (clk_bx_i),
      .rst_bx_ni              (rst_bx_ni),
      .periph_rst_i           (periph_rst_i),
      .bcast_seg_read_valid_i (read_push),
      .bcast_seg_read_tag_i   (read_tag_i),
      .seg_region_read_valid_o(seg_region_read_valid[0]),
      .seg_region_read_tag_o  (seg_region_read_tag[0]),
      .region_seg_pend_i      (region_seg_pend[0+:LOW_REGIONS]),
      .region_seg_ready_i     (region_seg_ready[0+:LOW_REGIONS]),
      .region_seg_beat_i      (region_seg_beat[0+:LOW_REGIONS]),
      .seg_region_grant_o     (seg_region_grant[0+:LOW_REGIONS]),
      .up_seg_beat_valid_i    (high_down_valid),
      .seg_up_beat_ready_o    (low_up_ready),
      .up_seg_beat_i          (high_down_beat),
      .seg_down_beat_valid_o  (low_down_valid),
      .down_seg_beat_ready_i  (output_ready),
      .seg_down_beat_o        (low_down_beat)
  );

  jr_col_output u_output (
      .clk_bx_i            (clk_bx_i),
      .rst_bx_ni           (rst_bx_ni),
      .periph_rst_i        (periph_rst_i),
      .seg_out_beat_valid_i(low_down_valid),
      .out_seg_beat_ready_o(output_ready),
      .seg_out_beat_i      (low_down_beat),
      .col_evb_beat_valid_o(col_evb_beat_valid),
      .col_evb_beat_o      (col_evb_beat),
      .evb_col_credit_i    (credit_return_q)
  );

  // ---------------------------------------------------------------------------
  // Periphery FIFO: pops of one BC come back as credits in the next

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      fifo_count_q    <= '0;
      credit_return_q <= '0;
      pop_stall_q     <= '0;
    end else if (periph_rst_i) begin
      fifo_count_q    <= '0;
      credit_return_q <= '0;
      pop_stall_q     <= '0;
    end else begin
      fifo_count_q    <= fifo_count_q + ColCreditWidth'(col_evb_beat_valid) - fifo_pop_i;
      credit_return_q <= fifo_pop_i;
      if ((fifo_count_q == '0) || (fifo_pop_i != '0)) begin
        pop_stall_q <= '0;
      end else if (pop_stall_q != '1) begin
        pop_stall_q <= pop_stall_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding tags in request order

  assign tag_closed = col_evb_beat_valid && col_evb_beat.last;
  assign order_head = order_q[order_read_q];

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      outstanding_q <= '0;
      order_read_q  <= '0;
      order_write_q <= '0;
      order_count_q <= '0;
    end else if (periph_rst_i) begin
      outstanding_q <= '0;
      order_read_q  <= '0;
      order_write_q <= '0;
      order_count_q <= '0;
    end else begin
      if (read_push) begin
        outstanding_q[read_tag_i[TagIndexWidth-1:0]] <= 1'b1;
        order_write_q <= order_write_q + 1'b1;
      end
      if (tag_closed) begin
        outstanding_q[order_head] <= 1'b0;
        order_read_q <= order_read_q + 1'b1;
      end
      order_count_q <= order_count_q + OrderCountWidth'(read_push) - OrderCountWidth'(tag_closed);
    end
  end

  always_ff @(posedge clk_bx_i) begin
    if (read_push) begin
      order_q[order_write_q] <= read_tag_i[TagIndexWidth-1:0];
    end
  end

  // Age of the oldest outstanding tag
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      close_age_q <= '0;
    end else if (periph_rst_i || tag_closed || (order_count_q == '0)) begin
      close_age_q <= '0;
    end else if (close_age_q != '1) begin
      close_age_q <= close_age_q + 1'b1;
    end
  end

  // BCs each region has pended without a grant
  for (genvar region = 0; region < NumRegions; region++) begin : g_wait
    always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
      if (!rst_bx_ni) begin
        wait_q[region] <= '0;
      end else if (!region_seg_pend[region] || seg_region_grant[region]) begin
        wait_q[region] <= '0;
      end else if (wait_q[region] != '1) begin
        wait_q[region] <= wait_q[region] + 1'b1;
      end
    end
  end

  always_comb begin
    held_any = '0;
    for (int unsigned region = 0; region < NumRegions; region++) begin
      held_any |= region_held[region];
    end
  end

  assign credit_sum = SumWidth'(u_output.credit_q) + SumWidth'(fifo_count_q)
      + SumWidth'(credit_return_q) + SumWidth'(col_evb_beat_valid);

  // ---------------------------------------------------------------------------
  // Column state as seen from the outstanding tags

  always_comb begin
    for (int unsigned index = 0; index < SegTagQueueDepth; index++) begin
      order_view[index] = order_q[order_read_q+OrderWidth'(index)];
    end
  end

  // Outstanding tags are distinct and listed once in request order
  always_comb begin
    order_ok = (order_write_q == order_read_q + OrderWidth'(order_count_q))
        && (32'(order_count_q) <= SegTagQueueDepth)
        && (started_q || !armed_q);
    for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
      logic listed;
      listed = 1'b0;
      for (int unsigned index = 0; index < SegTagQueueDepth; index++) begin
        if ((index < 32'(order_count_q)) && (32'(order_view[index]) == tag)) begin
          listed = 1'b1;
        end
      end
      order_ok &= (outstanding_q[tag] == listed);
    end
    for (int unsigned first = 0; first < SegTagQueueDepth; first++) begin
      for (int unsigned second = first + 1; second < SegTagQueueDepth; second++) begin
        if ((second < 32'(order_count_q)) && (order_view[first] == order_view[second])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // Each segment queue holds the newest outstanding tags, oldest at its head
  assign seg_count[0] = u_low.u_tag_queue.count_q;
  assign seg_count[1] = u_high.u_tag_queue.count_q;
  assign seg_read[0] = u_low.u_tag_queue.read_pointer_q;
  assign seg_read[1] = u_high.u_tag_queue.read_pointer_q;
  assign seg_write[0] = u_low.u_tag_queue.write_pointer_q;
  assign seg_write[1] = u_high.u_tag_queue.write_pointer_q;
  assign seg_active[0] = u_low.u_tag_queue.active_q;
  assign seg_active[1] = u_high.u_tag_queue.active_q;
  assign seg_forward[0] = (u_low.phase_q == SegPhaseForward);
  assign seg_forward[1] = (u_high.phase_q == SegPhaseForward);

  always_comb begin
    for (int unsigned index = 0; index < SegTagQueueDepth; index++) begin
      seg_view[0][index] = u_low.u_tag_queue.u_ram.memory_q[seg_read[0]+OrderWidth'(index)];
      seg_view[1][index] = u_high.u_tag_queue.u_ram.memory_q[seg_read[1]+OrderWidth'(index)];
    end
  end

  // Tags in each segment queue
  always_comb begin
    for (int unsigned segment = 0; segment < NumSegments; segment++) begin
      for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
        seg_queued[segment][tag] = 1'b0;
        for (int unsigned index = 0; index < SegTagQueueDepth; index++) begin
          if ((index < 32'(seg_count[segment])) && (32'(seg_view[segment][index]) == tag)) begin
            seg_queued[segment][tag] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned segment = 0; segment < NumSegments; segment++) begin
      seg_ok[segment] = (seg_count[segment] <= order_count_q)
          && (seg_write[segment] == seg_read[segment] + OrderWidth'(seg_count[segment]))
          && (seg_active[segment] || !armed_q)
          && (!seg_forward[segment] || (seg_count[segment] != '0));
      for (int unsigned index = 0; index < SegTagQueueDepth; index++) begin
        if (index < 32'(seg_count[segment])) begin
          seg_ok[segment] &= (seg_view[segment][index] == TagWidth'(order_view[
              OrderWidth'(order_count_q) - OrderWidth'(seg_count[segment]) + OrderWidth'(index)]));
        end
      end
    end
  end

  // A held beat belongs to the head tag
  assign seg_hold_ok[0] = !u_low.hold_valid_q || ((seg_count[0] != '0)
      && !u_low.hold_beat_q.last && !u_low.hold_beat_q.empty
      && (u_low.hold_beat_q.tag == seg_view[0][0]));
  assign seg_hold_ok[1] = !u_high.hold_valid_q || ((seg_count[1] != '0)
      && !u_high.hold_beat_q.last && !u_high.hold_beat_q.empty
      && (u_high.hold_beat_q.tag == seg_view[1][0]));

  // Beats in flight carry the oldest tag not closed below them, and a last beat closes it
  assign path_valid[0] = col_evb_beat_valid;
  assign path_beat[0] = col_evb_beat;
  assign path_valid[1] = u_low.u_repeater.head_valid_q;
  assign path_beat[1] = u_low.u_repeater.head_beat_q;
  assign path_valid[2] = u_low.u_repeater.spare_valid_q;
  assign path_beat[2] = u_low.u_repeater.spare_beat_q;
  assign path_valid[3] = u_high.u_repeater.head_valid_q;
  assign path_beat[3] = u_high.u_repeater.head_beat_q;
  assign path_valid[4] = u_high.u_repeater.spare_valid_q;
  assign path_beat[4] = u_high.u_repeater.spare_beat_q;

  always_comb begin
    logic [OrderCountWidth-1:0] closed;
    path_ok = (!path_valid[2] || path_valid[1]) && (!path_valid[4] || path_valid[3]);
    for (int unsigned stage = 0; stage < PathStages; stage++) begin
      path_ok &= !path_valid[stage] || !path_beat[stage].empty || path_beat[stage].last;
    end

    // Output register and low repeater against the outstanding tags
    closed = '0;
    for (int unsigned stage = 0; stage < 3; stage++) begin
      if (path_valid[stage]) begin
        path_ok &= (closed < order_count_q)
            && (path_beat[stage].tag == TagWidth'(order_view[OrderWidth'(closed)]));
        closed += OrderCountWidth'(path_beat[stage].last);
      end
    end
    path_ok &= (closed + seg_count[0] == order_count_q);

    // High repeater against the low segment queue
    closed = '0;
    for (int unsigned stage = 3; stage < PathStages; stage++) begin
      if (path_valid[stage]) begin
        path_ok &= (closed < seg_count[0])
            && (path_beat[stage].tag == seg_view[0][OrderWidth'(closed)]);
        closed += OrderCountWidth'(path_beat[stage].last);
      end
    end
    path_ok &= (closed + seg_count[1] == seg_count[0]);
  end

  // ---------------------------------------------------------------------------
  // End of each region's read of each tag

  // Mark a region done with a tag in a BC in which its segment reads the tag and it does not
  // pend, until the tag is sent to the column again
  for (genvar region = 0; region < NumRegions; region++) begin : g_done
    localparam int unsigned Segment = (region < LOW_REGIONS) ? 0 : 1;

    always_comb begin
      for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
        read_done[region][tag] = seg_region_read_valid[Segment] && !periph_rst_i
            && (32'(seg_region_read_tag[Segment]) == tag) && !region_seg_pend[region];
      end
    end

    always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
      if (!rst_bx_ni) begin
        read_done_q[region] <= '0;
      end else begin
        for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
          if (read_push && (32'(read_tag_i) == tag)) begin
            read_done_q[region][tag] <= 1'b0;
          end else if (read_done[region][tag]) begin
            read_done_q[region][tag] <= 1'b1;
          end
        end
      end
    end

    assign closed_done[region] = !tag_closed || read_done_q[region][order_head];

    // Require the mark for every outstanding tag that the region's segment has ended or forwards
    always_comb begin
      done_ok[region] = 1'b1;
      for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
        if (outstanding_q[tag] && (!seg_queued[Segment][tag]
            || (seg_forward[Segment] && (32'(seg_view[Segment][0]) == tag)))) begin
          done_ok[region] &= read_done_q[region][tag];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  // Segment tag queues never overflow under the credit rule
  low_queue_room_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !read_push || u_low.tag_queue_push_ready);

  high_queue_room_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !read_push || u_high.tag_queue_push_ready);

  // Credits, FIFO beats and beats in flight always add up to the FIFO depth
  credit_sum_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || periph_rst_i || (credit_sum == FifoDepth));

  // Beats leave for the oldest outstanding tag only
  beat_order_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !col_evb_beat_valid
      || ((order_count_q != '0) && (col_evb_beat.tag == TagWidth'(order_head))));

  // A tag is closed only after every region has sent its beats
  closed_drained_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !tag_closed || !held_any[order_head]);

  // The column ends a tag only after every region has been done with it
  closed_done_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (closed_done == '1));

  // Grants go to a ready region only
  grant_ready_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni
      || ((seg_region_grant & ~region_seg_ready) == '0));

  // Every pending region is granted, and every tag closed, within the bounds
  for (genvar region = 0; region < NumRegions; region++) begin : g_bound
    drain_bound_f :
    assert property (@(posedge clk_bx_i) !rst_bx_ni || (32'(wait_q[region]) <= DRAIN_BOUND));
  end

  close_bound_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (32'(close_age_q) <= CLOSE_BOUND));

  // Invariants that make the proof inductive
  order_ok_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || order_ok);

  low_queue_ok_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (seg_ok[0] && seg_hold_ok[0]));

  high_queue_ok_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (seg_ok[1] && seg_hold_ok[1]));

  path_ok_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || path_ok);

  region_ok_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (region_ok == '1));

  done_ok_f :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (done_ok == '1));

  // ---------------------------------------------------------------------------
  // Reachability of the cases the proofs rely on

  // Four tags outstanding while one is closed
  queue_full_c :
  cover property (@(posedge clk_bx_i) rst_bx_ni && (32'(order_count_q) == SegTagQueueDepth)
      && tag_closed);

  // A beat from the upper segment leaves behind beats of the lower one
  forwarded_beat_c :
  cover property (@(posedge clk_bx_i) rst_bx_ni && col_evb_beat_valid && col_evb_beat.last
      && !col_evb_beat.empty && (32'(col_evb_beat.region) >= CoreRegionCols * SegmentRegionRows)
      && (u_low.hold_valid_q || path_valid[1]));

  // An empty marker, a second beat, and a row dropped while in staging
  empty_marker_c :
  cover property (@(posedge clk_bx_i) rst_bx_ni && col_evb_beat_valid && col_evb_beat.empty);

  second_beat_c :
  cover property (@(posedge clk_bx_i) rst_bx_ni && col_evb_beat_valid
      && (col_evb_beat.index != '0));

  staging_drop_c :
  cover property (@(posedge clk_bx_i) rst_bx_ni && ((region_seg_pend & ~region_seg_ready & drop_i)
      != '0));

  // The output waits for credit with a beat ready
  credit_stall_c :
  cover property (@(posedge clk_bx_i) rst_bx_ni && low_down_valid && (u_output.credit_q == '0));

  // A region waits long enough to show the drain bound is near its limit
  long_wait_c :
  cover property (@(posedge clk_bx_i) rst_bx_ni && (32'(wait_q[NumRegions-1]) >= LONG_WAIT));

endmodule
