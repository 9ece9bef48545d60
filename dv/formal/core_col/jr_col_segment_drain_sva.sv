// Segment drain assertions

module jr_col_segment_drain_sva
  import jr_pkg::*;
#(
    parameter int unsigned NUM_REGIONS = 32
) (
    input logic                   clk_bx_i,
    input logic                   rst_bx_ni,
    input logic                   periph_rst_i,
    input logic                   bcast_seg_read_valid_i,
    input logic                   tag_queue_push_ready,
    input logic [NUM_REGIONS-1:0] region_seg_pend_i,
    input logic [NUM_REGIONS-1:0] region_seg_ready_i,
    input logic [NUM_REGIONS-1:0] seg_region_grant_o,
    input logic                   own_active,
    input logic                   hold_valid_q,
    input logic                   down_push_ready,
    input logic                   tag_done
);

  localparam int unsigned CountWidth = 16;

  // Two beats for each lower region are the most a region can wait for in triggered mode
  // without ToA. A lower region that sends more beats for the tag adds the beats beyond two: an
  // entry with ToA sends up to four, and in streaming mode a region can send several entries.
  localparam int unsigned BeatsPerRegion = 2;
  localparam int unsigned DrainBound = BeatsPerRegion * (NUM_REGIONS - 1);

  logic                                   pend_any;
  logic [NUM_REGIONS-1:0]                 pend_lowest;
  logic                                   staging_wait;
  logic                                   path_wait;
  logic [NUM_REGIONS-1:0][CountWidth-1:0] wait_q;
  logic [NUM_REGIONS-1:0][CountWidth-1:0] grants_q;
  logic [NUM_REGIONS-1:0][  CountWidth:0] drain_bound;

  assign pend_any = |region_seg_pend_i;
  assign pend_lowest = region_seg_pend_i & (~region_seg_pend_i + 1'b1);
  assign staging_wait = own_active && pend_any && ((pend_lowest & region_seg_ready_i) == '0);
  assign path_wait = own_active && hold_valid_q && !down_push_ready;

  // The tag queue never overflows under the issue credits
  queue_room_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni || periph_rst_i)
      bcast_seg_read_valid_i |-> tag_queue_push_ready);

  // Grants go to a ready region only
  grant_ready_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      (seg_region_grant_o & ~region_seg_ready_i) == '0);

  // A segment ends its tag only once no region of it pends for the tag
  closed_drained_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) tag_done |-> !pend_any);

  // Count the grants of each region for the head tag
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_grants
    always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
      if (!rst_bx_ni) begin
        grants_q[region] <= '0;
      end else if (periph_rst_i || tag_done) begin
        grants_q[region] <= '0;
      end else if (seg_region_grant_o[region] && (grants_q[region] != '1)) begin
        grants_q[region] <= grants_q[region] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      drain_bound[region] = (CountWidth + 1)'(DrainBound);
      for (int unsigned lower = 0; lower < region; lower++) begin
        if (32'(grants_q[lower]) > BeatsPerRegion) begin
          drain_bound[region] += (CountWidth + 1)'(grants_q[lower] - BeatsPerRegion);
        end
      end
    end
  end

  // A pending region waits only for lower regions, a row in staging, or a full output path
  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_drain
    always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
      if (!rst_bx_ni) begin
        wait_q[region] <= '0;
      end else if (periph_rst_i || !region_seg_pend_i[region] || seg_region_grant_o[region]) begin
        wait_q[region] <= '0;
      end else if (!staging_wait && !path_wait && (wait_q[region] != '1)) begin
        wait_q[region] <= wait_q[region] + 1'b1;
      end
    end

    drain_bound_a :
    assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni || periph_rst_i)
        region_seg_pend_i[region] && !seg_region_grant_o[region]
        |-> 32'(wait_q[region]) <= 32'(drain_bound[region]));
  end

endmodule

bind jr_col_segment jr_col_segment_drain_sva #(
    .NUM_REGIONS(NUM_REGIONS)
) u_jr_col_segment_drain_sva (
    .clk_bx_i              (clk_bx_i),
    .rst_bx_ni             (rst_bx_ni),
    .periph_rst_i          (periph_rst_i),
    .bcast_seg_read_valid_i(bcast_seg_read_valid_i),
    .tag_queue_push_ready  (tag_queue_push_ready),
    .region_seg_pend_i     (region_seg_pend_i),
    .region_seg_ready_i    (region_seg_ready_i),
    .seg_region_grant_o    (seg_region_grant_o),
    .own_active            (own_active),
    .hold_valid_q          (hold_valid_q),
    .down_push_ready       (down_push_ready),
    .tag_done              (tag_done)
);
