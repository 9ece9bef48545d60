// Column segment read control

module jr_col_segment
  import jr_pkg::*;
#(
    parameter int unsigned NUM_REGIONS  = 32,
    parameter int unsigned FIRST_REGION = 0,
    parameter bit          HAS_UPPER    = 1'b1
) (
    input  logic                        clk_bx_i,
    input  logic                        rst_bx_ni,
    input  logic                        periph_rst_i,
    input  logic                        bcast_seg_read_valid_i,
    input  logic      [   TagWidth-1:0] bcast_seg_read_tag_i,
    output logic                        seg_region_read_valid_o,
    output logic      [   TagWidth-1:0] seg_region_read_tag_o,
    input  logic      [NUM_REGIONS-1:0] region_seg_pend_i,
    input  logic      [NUM_REGIONS-1:0] region_seg_ready_i,
    input  col_beat_t [NUM_REGIONS-1:0] region_seg_beat_i,
    output logic      [NUM_REGIONS-1:0] seg_region_grant_o,
    input  logic                        up_seg_beat_valid_i,
    output logic                        seg_up_beat_ready_o,
    input  col_beat_t                   up_seg_beat_i,
    output logic                        seg_down_beat_valid_o,
    input  logic                        down_seg_beat_ready_i,
    output col_beat_t                   seg_down_beat_o
);

  localparam int unsigned QueueCountWidth = $clog2(SegTagQueueDepth + 1);

  typedef enum logic {
    PhaseOwn     = 1'b0,
    PhaseForward = 1'b1
  } seg_phase_e;

  logic                              head_valid;
  logic       [        TagWidth-1:0] head_tag;
  logic                              tag_done;

  // Queue status is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              tag_queue_push_ready;
  logic       [ QueueCountWidth-1:0] tag_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [     NUM_REGIONS-1:0] pend_lowest;
  logic                              pend_any;
  logic                              lowest_ready;
  logic       [RegionIndexWidth-1:0] lowest_index;
  col_beat_t                         lowest_beat;
  col_beat_t                         granted_beat;
  seg_phase_e                        phase_d;
  seg_phase_e                        phase_q;
  logic                              phase_enable;
  logic                              own_active;
  logic                              own_grant;
  logic                              own_done;
  logic                              hold_valid_enable;
  logic                              hold_valid_d;
  logic                              hold_valid_q;
  col_beat_t                         hold_beat_q;
  logic                              up_valid;
  col_beat_t                         up_beat;
  logic                              forward_active;
  logic                              forward_step;
  logic                              forward_hold;
  logic                              forward_up;
  logic                              down_push_valid;
  logic                              down_push_ready;
  col_beat_t                         down_push_beat;

  // Read tag queue
  jr_fifo #(
      .Width(TagWidth),
      .Depth(SegTagQueueDepth)
  ) u_tag_queue (
      .clk_i       (clk_bx_i),
      .rst_ni      (rst_bx_ni),
      .flush_i     (periph_rst_i),
      .push_valid_i(bcast_seg_read_valid_i),
      .push_ready_o(tag_queue_push_ready),
      .push_data_i (bcast_seg_read_tag_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (tag_done),
      .pop_data_o  (head_tag),
      .count_o     (tag_queue_count)
  );

  assign seg_region_read_valid_o = head_valid;
  assign seg_region_read_tag_o = head_tag;

  // Pick the lowest pending region, ready or not
  assign pend_lowest = region_seg_pend_i & (~region_seg_pend_i + 1'b1);
  assign pend_any = |region_seg_pend_i;
  assign lowest_ready = |(pend_lowest & region_seg_ready_i);

  always_comb begin
    lowest_index = '0;
    lowest_beat  = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      if (pend_lowest[region]) begin
        lowest_index |= RegionIndexWidth'(region);
        lowest_beat |= region_seg_beat_i[region];
      end
    end
  end

  // Fill the fields the segment owns
  always_comb begin
    granted_beat        = lowest_beat;
    granted_beat.region = RegionIndexWidth'(FIRST_REGION) + lowest_index;
    granted_beat.tag    = head_tag;
    granted_beat.last   = 1'b0;
    granted_beat.empty  = 1'b0;
  end

  // Serve own regions; a region still in staging holds back every higher one
  assign own_active = head_valid && (phase_q == PhaseOwn);
  assign own_grant = own_active && pend_any && lowest_ready && (!hold_valid_q || down_push_ready);
  assign own_done = own_active && !pend_any;
  assign seg_region_grant_o = own_grant ? pend_lowest : '0;

  // Segment above, or an empty marker at the top of the column
  if (HAS_UPPER) begin : g_upper

    assign up_valid = up_seg_beat_valid_i;
    assign up_beat = up_seg_beat_i;

    // Build the upward ready from flops of this segment and the registered beat above, so that
    // no ready ripples from the column foot through the segments
    assign seg_up_beat_ready_o = forward_active && down_push_ready &&
        (!hold_valid_q || up_seg_beat_i.empty);

  end else begin : g_top

    logic up_input_unused;

    assign up_input_unused = up_seg_beat_valid_i ^ (^up_seg_beat_i);
    assign up_valid = 1'b1;

    always_comb begin
      up_beat       = '0;
      up_beat.tag   = head_tag;
      up_beat.empty = 1'b1;
      up_beat.last  = 1'b1;
    end

    assign seg_up_beat_ready_o = 1'b0;

  end

  // Hand on the beats from above after the own ones
  assign forward_active = head_valid && (phase_q == PhaseForward);
  assign forward_step = forward_active && up_valid && down_push_ready;
  assign forward_hold = forward_step && hold_valid_q;
  assign forward_up = forward_step && !hold_valid_q;

  // Close the tag on the last beat from above, or drop its empty marker behind own beats
  assign tag_done = forward_step && (hold_valid_q ? up_beat.empty : up_beat.last);

  // Hold back the newest own beat until it is known whether it ends the column part
  assign hold_valid_enable = periph_rst_i || own_grant || forward_hold;
  assign hold_valid_d = !periph_rst_i && own_grant;

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      hold_valid_q <= 1'b0;
    end else if (hold_valid_enable) begin
      hold_valid_q <= hold_valid_d;
    end
  end

  always_ff @(posedge clk_bx_i) begin
    if (own_grant) begin
      hold_beat_q <= granted_beat;
    end
  end

  // Phase of the head tag
  assign phase_enable = periph_rst_i || own_done || tag_done;

  always_comb begin
    if (periph_rst_i || tag_done) begin
      phase_d = PhaseOwn;
    end else begin
      phase_d = PhaseForward;
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      phase_q <= PhaseOwn;
    end else if (phase_enable) begin
      phase_q <= phase_d;
    end
  end

  // Push toward the periphery
  assign down_push_valid = (own_grant && hold_valid_q) || forward_step;

  always_comb begin
    if (forward_up) begin
      down_push_beat = up_beat;
    end else begin
      down_push_beat      = hold_beat_q;
      down_push_beat.last = forward_hold && up_beat.empty;
    end
  end

  jr_col_repeater u_repeater (
      .clk_bx_i    (clk_bx_i),
      .rst_bx_ni   (rst_bx_ni),
      .flush_i     (periph_rst_i),
      .push_valid_i(down_push_valid),
      .push_ready_o(down_push_ready),
      .push_beat_i (down_push_beat),
      .pop_valid_o (seg_down_beat_valid_o),
      .pop_ready_i (down_seg_beat_ready_i),
      .pop_beat_o  (seg_down_beat_o)
  );

endmodule
