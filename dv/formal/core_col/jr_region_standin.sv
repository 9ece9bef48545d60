// Formal stand-in region

module jr_region_standin
  import jr_pkg::*;
#(
    parameter  int unsigned NUM_TAGS       = 4,
    parameter  int unsigned STAGING_WAIT   = 2,
    // Streaming mode: a region can hold several single-beat entries of a tag, or one of two
    // beats, and wait on a row in staging again after any of its grants
    parameter  bit          STREAM         = 1'b0,
    localparam int unsigned TagIndexWidth  = $clog2(NUM_TAGS),
    localparam int unsigned WaitWidth      = $clog2(STAGING_WAIT + 1),
    localparam int unsigned BeatCountWidth = $clog2(EntrySlotRowsMax + 1)
) (
    input  logic                           clk_bx_i,
    input  logic                           rst_bx_ni,
    input  logic                           periph_rst_i,
    input  logic                           load_valid_i,
    input  logic      [      TagWidth-1:0] load_tag_i,
    input  logic      [BeatCountWidth-1:0] load_beats_i,
    input  logic      [     WaitWidth-1:0] load_wait_i,
    input  logic                           drop_i,
    input  logic      [     WaitWidth-1:0] restage_wait_i,
    input  logic                           seg_region_read_valid_i,
    input  logic      [      TagWidth-1:0] seg_region_read_tag_i,
    output logic                           region_seg_pend_o,
    output logic                           region_seg_ready_o,
    output col_beat_t                      region_seg_beat_o,
    input  logic                           seg_region_grant_i,
    output logic      [      NUM_TAGS-1:0] region_held_o
);

  typedef struct packed {
    logic [BeatCountWidth-1:0] beats;
    logic [BeatCountWidth-1:0] total;
    logic [WaitWidth-1:0]      wait_count;
  } tag_hold_t;

  tag_hold_t [     NUM_TAGS-1:0] hold_q;
  tag_hold_t [     NUM_TAGS-1:0] hold_d;
  logic      [TagIndexWidth-1:0] load_index;
  logic      [TagIndexWidth-1:0] read_index;
  tag_hold_t                     read_hold;
  logic                          in_staging;

  // Only the low tag bits index the hold table; the harness keeps tags below NUM_TAGS
  assign load_index = load_tag_i[TagIndexWidth-1:0];
  assign read_index = seg_region_read_tag_i[TagIndexWidth-1:0];
  assign read_hold = hold_q[read_index];
  assign in_staging = (read_hold.wait_count != '0);

  // Pend for the head tag while beats are held, ready once out of staging
  assign region_seg_pend_o = seg_region_read_valid_i && !periph_rst_i && (read_hold.beats != '0);
  assign region_seg_ready_o = region_seg_pend_o && !in_staging;

  always_comb begin
    region_seg_beat_o       = '0;
    region_seg_beat_o.tag   = seg_region_read_tag_i;
    region_seg_beat_o.index = BeatIndexWidth'(read_hold.total - read_hold.beats);
    if (STREAM && (read_hold.total != BeatCountWidth'(2))) begin
      region_seg_beat_o.index = '0;
    end
    region_seg_beat_o.hitmap = RegionPixels'(1);
  end

  // Load a new tag, count down staging at the head, send or drop
  always_comb begin
    hold_d = hold_q;
    if (region_seg_pend_o && in_staging) begin
      if (drop_i) begin
        hold_d[read_index] = '0;
      end else begin
        hold_d[read_index].wait_count = read_hold.wait_count - 1'b1;
      end
    end
    if (seg_region_grant_i) begin
      hold_d[read_index].beats = read_hold.beats - 1'b1;
      if (STREAM && (read_hold.beats > BeatCountWidth'(1))) begin
        hold_d[read_index].wait_count = restage_wait_i;
      end
    end
    if (load_valid_i) begin
      hold_d[load_index].beats      = load_beats_i;
      hold_d[load_index].total      = load_beats_i;
      hold_d[load_index].wait_count = load_wait_i;
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      hold_q <= '0;
    end else if (periph_rst_i) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  // Report which tags still hold beats
  always_comb begin
    for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
      region_held_o[tag] = (hold_q[tag].beats != '0);
    end
  end

endmodule
