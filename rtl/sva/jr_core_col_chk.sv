// Core column checker

module jr_core_col_chk
  import jr_pkg::*;
#(
    parameter int unsigned NUM_REGION_ROWS = 8,
    // Longest wait on a row that holds the tag and is still in staging, in BCs
    parameter int unsigned STAGING_WAIT_BOUND = 64,
    localparam int unsigned NumRegions = CoreRegionCols * NUM_REGION_ROWS,
    localparam int unsigned NumSegments       =
      (NUM_REGION_ROWS + SegmentRegionRows - 1) / SegmentRegionRows
) (
    input logic                                                   clk_bx_i,
    input logic                                                   rst_bx_ni,
    input logic                                                   periph_rst_i,
    input bcast_t                                                 bcast_i,
    input bcast_t         [   NumSegments-1:0]                    seg_bcast,
    input logic           [   NumSegments-1:0]                    seg_region_read_valid,
    input logic           [   NumSegments-1:0][     TagWidth-1:0] seg_region_read_tag,
    input logic           [    NumRegions-1:0]                    region_seg_pend,
    input region_report_t [    NumRegions-1:0]                    region_col_report,
    input logic           [    NumRegions-1:0][NumHitOrLines-1:0] region_col_hit_or,
    input col_report_t                                            col_mon_report_o,
    input logic           [ NumHitOrLines-1:0]                    col_mon_hit_or_o,
    input logic                                                   col_evb_beat_valid_o,
    // Only the flags and the tag of a beat are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input col_beat_t                                              col_evb_beat_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [ColCreditWidth-1:0]                    credit_q
);

  localparam int unsigned ReportLag = 7;
  localparam int unsigned SegmentRegions = CoreRegionCols * SegmentRegionRows;
  localparam int unsigned TagQueueDepth = 8;
  localparam int unsigned TagPointerWidth = $clog2(TagQueueDepth);
  localparam int unsigned CountWidth = 16;
  localparam int unsigned ColumnGapBound =
      STAGING_WAIT_BOUND + ColBcastStages + 3 * NumSegments + 4;

  bcast_t      [ ColBcastStages-1:0]               bcast_history_q;
  logic        [     CountWidth-1:0]               quiet_count_q;
  col_report_t                                     region_sum;
  col_report_t [      ReportLag-1:0]               region_sum_q;
  logic        [  NumHitOrLines-1:0]               hit_or_any;
  logic        [  NumHitOrLines-1:0]               hit_or_q;
  logic        [  TagQueueDepth-1:0][TagWidth-1:0] tag_queue_q;
  logic        [TagPointerWidth-1:0]               tag_write_q;
  logic        [TagPointerWidth-1:0]               tag_read_q;
  logic        [  TagPointerWidth:0]               outstanding_q;
  logic                                            tag_push;
  logic                                            tag_pop;
  logic                                            stalled;
  logic        [     CountWidth-1:0]               gap_count_q;
  logic        [     NumRegions-1:0][ NumTags-1:0] read_done_q;
  logic        [     NumRegions-1:0]               region_done;
  logic        [        NumTags-1:0]               read_out_q;
  logic                                            seg_read_push;
  logic                                            seg_trig_tagged;

  // Every segment sees the same word, ColBcastStages BCs after the column input
  for (genvar segment = 1; segment < NumSegments; segment++) begin : g_same_word
    same_word_a :
    assert property (@(posedge clk_bx_i) !rst_bx_ni || (seg_bcast[segment] == seg_bcast[0]));
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      bcast_history_q <= '0;
      quiet_count_q   <= '0;
    end else begin
      bcast_history_q[0] <= bcast_i;
      for (int unsigned stage = 1; stage < ColBcastStages; stage++) begin
        bcast_history_q[stage] <= bcast_history_q[stage-1];
      end
      if (periph_rst_i) begin
        quiet_count_q <= '0;
      end else if (quiet_count_q != '1) begin
        quiet_count_q <= quiet_count_q + 1'b1;
      end
    end
  end

  bcast_delay_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || (32'(quiet_count_q) < ColBcastStages) ||
      (seg_bcast[0] == bcast_history_q[ColBcastStages-1]));

  // Report sums of one BC over every region
  always_comb begin
    region_sum = '0;
    for (int unsigned region = 0; region < NumRegions; region++) begin
      region_sum.hits_written += ColSumWidth'(region_col_report[region].hits_written);
      region_sum.lost_staging += ColSumWidth'(region_col_report[region].lost_staging);
      region_sum.lost_buffer += ColSumWidth'(region_col_report[region].lost_buffer);
      region_sum.lost_refused += ColSumWidth'(region_col_report[region].lost_refused);
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      region_sum_q <= '0;
    end else begin
      region_sum_q[0] <= region_sum;
      for (int unsigned stage = 1; stage < ReportLag; stage++) begin
        region_sum_q[stage] <= region_sum_q[stage-1];
      end
    end
  end

  report_sum_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || (col_mon_report_o == region_sum_q[ReportLag-1]));

  // Hit-OR one BC after the regions
  always_comb begin
    hit_or_any = '0;
    for (int unsigned region = 0; region < NumRegions; region++) begin
      hit_or_any |= region_col_hit_or[region];
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      hit_or_q <= '0;
    end else begin
      hit_or_q <= hit_or_any;
    end
  end

  hit_or_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (col_mon_hit_or_o == hit_or_q));

  // Column output follows the read requests in order
  assign tag_push = bcast_i.read_valid && !periph_rst_i;
  assign tag_pop  = col_evb_beat_valid_o && col_evb_beat_o.last;

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      tag_write_q   <= '0;
      tag_read_q    <= '0;
      outstanding_q <= '0;
    end else if (periph_rst_i) begin
      tag_write_q   <= '0;
      tag_read_q    <= '0;
      outstanding_q <= '0;
    end else begin
      if (tag_push) begin
        tag_write_q <= tag_write_q + 1'b1;
      end
      if (tag_pop) begin
        tag_read_q <= tag_read_q + 1'b1;
      end
      outstanding_q <= outstanding_q + (TagPointerWidth + 1)'(tag_push) -
          (TagPointerWidth + 1)'(tag_pop);
    end
  end

  always_ff @(posedge clk_bx_i) begin
    if (tag_push) begin
      tag_queue_q[tag_write_q] <= bcast_i.read_tag;
    end
  end

  outstanding_limit_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (32'(outstanding_q) <= SegTagQueueDepth));

  beat_has_request_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || !col_evb_beat_valid_o || (outstanding_q != '0));

  beat_tag_order_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || !col_evb_beat_valid_o ||
      (col_evb_beat_o.tag == tag_queue_q[tag_read_q]));

  empty_marker_form_a :
  assert property (@(posedge clk_bx_i)
      !rst_bx_ni || !col_evb_beat_valid_o || !col_evb_beat_o.empty ||
      (col_evb_beat_o.last && (col_evb_beat_o.hitmap == '0)));

  // Mark a region done with a tag in a BC in which its segment reads the tag and it does not
  // pend, until the tag reaches the segments again
  assign seg_read_push = seg_bcast[0].read_valid && !periph_rst_i;

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      read_done_q <= '0;
    end else begin
      for (int unsigned region = 0; region < NumRegions; region++) begin
        if (seg_region_read_valid[region/SegmentRegions] && !periph_rst_i
            && !region_seg_pend[region]) begin
          read_done_q[region][seg_region_read_tag[region/SegmentRegions]] <= 1'b1;
        end
        if (seg_read_push) begin
          read_done_q[region][seg_bcast[0].read_tag] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned region = 0; region < NumRegions; region++) begin
      region_done[region] = read_done_q[region][col_evb_beat_o.tag];
    end
  end

  // The column ends a tag only after every region has been done with it
  closed_done_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      col_evb_beat_valid_o && col_evb_beat_o.last && !periph_rst_i |-> region_done == '1);

  // Keep a trigger of a tag away from the regions while the column reads the tag, which keeps a
  // region done with the tag empty of it until the column ends it
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      read_out_q <= '0;
    end else if (periph_rst_i) begin
      read_out_q <= '0;
    end else begin
      if (tag_pop) begin
        read_out_q[col_evb_beat_o.tag] <= 1'b0;
      end
      if (seg_read_push) begin
        read_out_q[seg_bcast[0].read_tag] <= 1'b1;
      end
    end
  end

  assign seg_trig_tagged = seg_bcast[0].trig_valid && !seg_bcast[0].trig_discard && !periph_rst_i;

  no_trigger_in_read_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      seg_trig_tagged |-> !read_out_q[seg_bcast[0].trig_tag]
      && !(seg_read_push && (seg_bcast[0].read_tag == seg_bcast[0].trig_tag)));

  // With a tag outstanding and credit left, the column sends within a bounded gap
  assign stalled = (outstanding_q != '0) && (credit_q != '0) && !periph_rst_i;

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      gap_count_q <= '0;
    end else if (!stalled || col_evb_beat_valid_o) begin
      gap_count_q <= '0;
    end else if (gap_count_q != '1) begin
      gap_count_q <= gap_count_q + 1'b1;
    end
  end

  column_gap_bound_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (32'(gap_count_q) <= ColumnGapBound));

endmodule

bind jr_core_col jr_core_col_chk #(
    .NUM_REGION_ROWS(NUM_REGION_ROWS)
) u_jr_core_col_chk (
    .clk_bx_i             (clk_bx_i),
    .rst_bx_ni            (rst_bx_ni),
    .periph_rst_i         (periph_rst_i),
    .bcast_i              (bcast_i),
    .seg_bcast            (seg_bcast),
    .seg_region_read_valid(seg_region_read_valid),
    .seg_region_read_tag  (seg_region_read_tag),
    .region_seg_pend      (region_seg_pend),
    .region_col_report    (region_col_report),
    .region_col_hit_or    (region_col_hit_or),
    .col_mon_report_o     (col_mon_report_o),
    .col_mon_hit_or_o     (col_mon_hit_or_o),
    .col_evb_beat_valid_o (col_evb_beat_valid_o),
    .col_evb_beat_o       (col_evb_beat_o),
    .credit_q             (u_output.credit_q)
);
