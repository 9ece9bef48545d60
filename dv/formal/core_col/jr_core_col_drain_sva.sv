// Column drain assertions

module jr_core_col_drain_sva
  import jr_pkg::*;
#(
    parameter int unsigned NUM_REGION_ROWS = 8,
    localparam int unsigned NumRegions = CoreRegionCols * NUM_REGION_ROWS,
    localparam int unsigned NumSegments     =
        (NUM_REGION_ROWS + SegmentRegionRows - 1) / SegmentRegionRows
) (
    input logic                           clk_bx_i,
    input logic                           rst_bx_ni,
    input logic                           periph_rst_i,
    input bcast_t    [   NumSegments-1:0] seg_bcast,
    input logic      [    NumRegions-1:0] region_seg_pend,
    input logic      [    NumRegions-1:0] region_seg_ready,
    input logic                           col_evb_beat_valid_o,
    // Only the flags, the tag and the region of a beat are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input col_beat_t                      col_evb_beat_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [ColCreditWidth-1:0] evb_col_credit_i,
    input logic      [ColCreditWidth-1:0] credit_q
);

  localparam int unsigned OrderWidth = $clog2(SegTagQueueDepth);
  localparam int unsigned OrderCountWidth = $clog2(SegTagQueueDepth + 1);
  localparam int unsigned CountWidth = 16;
  localparam int unsigned SumWidth = ColCreditWidth + 2;

  // The oldest tag needs two beats per region in triggered mode without ToA, and the beat
  // pipeline refills once per segment. A region that sends more beats for the tag adds the beats
  // beyond two: an entry with ToA sends up to four, and in streaming mode a region can send
  // several entries.
  localparam int unsigned BeatsPerRegion = 2;
  localparam int unsigned CloseBound = BeatsPerRegion * NumRegions + 3 * NumSegments + 4;

  logic                                        read_push;
  logic                                        tag_closed;
  logic [SegTagQueueDepth-1:0][  TagWidth-1:0] order_q;
  logic [      OrderWidth-1:0]                 order_read_q;
  logic [      OrderWidth-1:0]                 order_write_q;
  logic [ OrderCountWidth-1:0]                 order_count_q;
  logic [        SumWidth-1:0]                 credit_away_q;
  logic                                        stall;
  logic [      CountWidth-1:0]                 close_wait_q;
  logic [      NumRegions-1:0][CountWidth-1:0] sent_q;
  logic [        CountWidth:0]                 close_bound;

  assign read_push  = seg_bcast[0].read_valid && !periph_rst_i;
  assign tag_closed = col_evb_beat_valid_o && col_evb_beat_o.last;

  // Read tags in request order, until the column closes them
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      order_read_q  <= '0;
      order_write_q <= '0;
      order_count_q <= '0;
    end else if (periph_rst_i) begin
      order_read_q  <= '0;
      order_write_q <= '0;
      order_count_q <= '0;
    end else begin
      if (read_push) begin
        order_write_q <= order_write_q + 1'b1;
      end
      if (tag_closed) begin
        order_read_q <= order_read_q + 1'b1;
      end
      order_count_q <= order_count_q + OrderCountWidth'(read_push) - OrderCountWidth'(tag_closed);
    end
  end

  always_ff @(posedge clk_bx_i) begin
    if (read_push) begin
      order_q[order_write_q] <= seg_bcast[0].read_tag;
    end
  end

  // Beats sent less credits returned, since the last periphery reset
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      credit_away_q <= '0;
    end else if (periph_rst_i) begin
      credit_away_q <= '0;
    end else begin
      credit_away_q <= credit_away_q + SumWidth'(col_evb_beat_valid_o) - SumWidth'(evb_col_credit_i);
    end
  end

  // Wait on the oldest tag, not counting BCs without credit or with a row in staging
  assign stall = (credit_q == '0) || ((region_seg_pend & ~region_seg_ready) != '0);

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      close_wait_q <= '0;
    end else if (periph_rst_i || tag_closed || (order_count_q == '0)) begin
      close_wait_q <= '0;
    end else if (!stall && (close_wait_q != '1)) begin
      close_wait_q <= close_wait_q + 1'b1;
    end
  end

  // Count the beats each region sent for the oldest tag
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      sent_q <= '0;
    end else if (periph_rst_i || tag_closed) begin
      sent_q <= '0;
    end else if (col_evb_beat_valid_o && !col_evb_beat_o.empty) begin
      for (int unsigned region = 0; region < NumRegions; region++) begin
        if ((32'(col_evb_beat_o.region) == region) && (sent_q[region] != '1)) begin
          sent_q[region] <= sent_q[region] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    close_bound = (CountWidth + 1)'(CloseBound);
    for (int unsigned region = 0; region < NumRegions; region++) begin
      if (32'(sent_q[region]) > BeatsPerRegion) begin
        close_bound += (CountWidth + 1)'(sent_q[region] - BeatsPerRegion);
      end
    end
  end

  // Credits, the beat in the output register, beats in the FIFO and credits on their way back
  // add up to the FIFO depth
  credit_sum_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni || periph_rst_i)
      SumWidth'(credit_q) + SumWidth'(col_evb_beat_valid_o) + credit_away_q
      == SumWidth'(ColFifoDepth));

  // Beats leave for the oldest outstanding tag only, and a last beat closes it
  beat_order_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni || periph_rst_i)
      col_evb_beat_valid_o |-> (order_count_q != '0) && (col_evb_beat_o.tag == order_q[order_read_q]));

  // Never more read tags outstanding than a segment queue holds
  outstanding_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni || periph_rst_i)
      32'(order_count_q) <= SegTagQueueDepth);

  // The oldest tag is closed within the bound
  close_bound_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni || periph_rst_i)
      (order_count_q != '0) |-> 32'(close_wait_q) <= 32'(close_bound));

endmodule

bind jr_core_col jr_core_col_drain_sva #(
    .NUM_REGION_ROWS(NUM_REGION_ROWS)
) u_jr_core_col_drain_sva (
    .clk_bx_i            (clk_bx_i),
    .rst_bx_ni           (rst_bx_ni),
    .periph_rst_i        (periph_rst_i),
    .seg_bcast           (seg_bcast),
    .region_seg_pend     (region_seg_pend),
    .region_seg_ready    (region_seg_ready),
    .col_evb_beat_valid_o(col_evb_beat_valid_o),
    .col_evb_beat_o      (col_evb_beat_o),
    .evb_col_credit_i    (evb_col_credit_i),
    .credit_q            (u_output.credit_q)
);
