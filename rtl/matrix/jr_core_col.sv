// Core column

module jr_core_col
  import jr_pkg::*;
#(
    parameter  int unsigned NUM_REGION_ROWS = 8,
    parameter  int unsigned NUM_ENTRIES     = DefaultNumEntries,
    parameter  int unsigned NUM_SLOT_ROWS   = DefaultNumSlotRows,
    localparam int unsigned NumPixRows      = NUM_REGION_ROWS * RegionPixelRows,
    localparam int unsigned OccupancyWidth  = $clog2(NUM_ENTRIES + 1)
) (
    input  logic                                                             clk_bx_i,
    input  logic                                                             clk_480_i,
    input  logic                                                             rst_bx_ni,
    input  logic                                                             periph_rst_i,
    input  logic         [ CorePixelCols-1:0][NumPixRows-1:0]                pix_disc_i,
    output logic         [ CorePixelCols-1:0][NumPixRows-1:0][TrimWidth-1:0] pix_trim_o,
    output logic         [ CorePixelCols-1:0][NumPixRows-1:0]                pix_inj_en_o,
    input  bcast_t                                                           bcast_i,
    input  matrix_cfg_t                                                      cfg_i,
    output logic                                                             col_evb_beat_valid_o,
    output col_beat_t                                                        col_evb_beat_o,
    input  logic         [ColCreditWidth-1:0]                                evb_col_credit_i,
    output col_report_t                                                      col_mon_report_o,
    output logic         [OccupancyWidth-1:0]                                col_mon_occupancy_o,
    output logic         [ NumHitOrLines-1:0]                                col_mon_hit_or_o,
    input  pixcfg_ctrl_t                                                     cfg_col_pixcfg_i,
    output logic         [ CorePixelCols-1:0]                                col_cfg_tail_o
);

  localparam int unsigned NumRegions = CoreRegionCols * NUM_REGION_ROWS;
  localparam int unsigned SegmentRegions = CoreRegionCols * SegmentRegionRows;
  localparam int unsigned NumSegments =
      (NUM_REGION_ROWS + SegmentRegionRows - 1) / SegmentRegionRows;
  localparam int unsigned MaxSegments = FullRegionRows / SegmentRegionRows;
  localparam int unsigned FootBcastStages = ColBcastStages - MaxSegments;
  localparam logic [RegionIndexWidth-1:0] LastRegion = RegionIndexWidth'(NumRegions - 1);

  // Check the build size
  if (!((NUM_REGION_ROWS == SegmentRegionRows / 2) ||
        ((NUM_REGION_ROWS % SegmentRegionRows == 0) && (NUM_REGION_ROWS <= FullRegionRows) &&
         (NUM_REGION_ROWS > 0)))) begin : g_size_check
    $error("jr_core_col takes 8 region rows or a multiple of 16 up to 96");
  end

  bcast_t                                                     foot_bcast;
  bcast_t         [     NumSegments-1:0]                      hop_bcast;
  bcast_t         [     NumSegments-1:0]                      seg_bcast;
  logic           [     NumSegments-1:0]                      seg_region_read_valid;
  logic           [     NumSegments-1:0][       TagWidth-1:0] seg_region_read_tag;
  logic           [      NumRegions-1:0]                      region_seg_pend;
  logic           [      NumRegions-1:0]                      region_seg_ready;
  col_beat_t      [      NumRegions-1:0]                      region_seg_beat;
  logic           [      NumRegions-1:0]                      seg_region_grant;
  region_report_t [      NumRegions-1:0]                      region_col_report;
  logic           [      NumRegions-1:0][ OccupancyWidth-1:0] region_col_occupancy;
  logic           [      NumRegions-1:0][  NumHitOrLines-1:0] region_col_hit_or;
  logic           [      NumRegions-1:0][RegionPixelCols-1:0] col_region_cfg_chain;
  logic           [      NumRegions-1:0][RegionPixelCols-1:0] region_col_cfg_chain;
  logic           [     NumSegments-1:0]                      seg_down_beat_valid;
  col_beat_t      [     NumSegments-1:0]                      seg_down_beat;
  logic           [     NumSegments-1:0]                      down_seg_beat_ready;
  col_report_t    [       NumSegments:0]                      seg_report_chain;
  logic           [   CorePixelCols-1:0]                      cfg_chain_head;
  logic           [RegionIndexWidth-1:0]                      occupancy_pointer_d;
  logic           [RegionIndexWidth-1:0]                      occupancy_pointer_q;
  logic           [  OccupancyWidth-1:0]                      occupancy_selected;
  logic           [  OccupancyWidth-1:0]                      occupancy_sample_q;
  logic           [   NumHitOrLines-1:0]                      hit_or_any;
  logic           [   NumHitOrLines-1:0]                      hit_or_q;

  // Broadcast foot stages
  jr_col_bcast_delay #(
      .STAGES(FootBcastStages)
  ) u_bcast_foot (
      .clk_bx_i    (clk_bx_i),
      .rst_bx_ni   (rst_bx_ni),
      .periph_rst_i(periph_rst_i),
      .bcast_i     (bcast_i),
      .bcast_o     (foot_bcast)
  );

  // Segments
  assign seg_report_chain[NumSegments] = '0;

  for (genvar segment = 0; segment < NumSegments; segment++) begin : g_segment

    localparam int unsigned FirstRegion = segment * SegmentRegions;
    localparam int unsigned Regions = (NumRegions - FirstRegion < SegmentRegions) ?
        NumRegions - FirstRegion : SegmentRegions;

    bcast_t hop_input;

    // Broadcast hop, padded so that every segment sees the word in the same BC
    if (segment == 0) begin : g_hop_foot
      assign hop_input = foot_bcast;
    end else begin : g_hop_chain
      assign hop_input = hop_bcast[segment-1];
    end

    jr_col_bcast_delay #(
        .STAGES(1)
    ) u_bcast_hop (
        .clk_bx_i    (clk_bx_i),
        .rst_bx_ni   (rst_bx_ni),
        .periph_rst_i(periph_rst_i),
        .bcast_i     (hop_input),
        .bcast_o     (hop_bcast[segment])
    );

    if (segment == MaxSegments - 1) begin : g_no_pad
      assign seg_bcast[segment] = hop_bcast[segment];
    end else begin : g_pad
      jr_col_bcast_delay #(
          .STAGES(MaxSegments - 1 - segment)
      ) u_bcast_pad (
          .clk_bx_i    (clk_bx_i),
          .rst_bx_ni   (rst_bx_ni),
          .periph_rst_i(periph_rst_i),
          .bcast_i     (hop_bcast[segment]),
          .bcast_o     (seg_bcast[segment])
      );
    end

    // Read control; the top segment closes each tag with an empty marker
    if (segment == NumSegments - 1) begin : g_top

      logic top_up_ready_unused;

      jr_col_segment #(
          .NUM_REGIONS (Regions),
          .FIRST_REGION(FirstRegion),
          .HAS_UPPER   (1'b0)
      ) u_segment (
          .clk_bx_i               (clk_bx_i),
          .rst_bx_ni              (rst_bx_ni),
          .periph_rst_i           (periph_rst_i),
          .bcast_seg_read_valid_i (seg_bcast[segment].read_valid),
          .bcast_seg_read_tag_i   (seg_bcast[segment].read_tag),
          .seg_region_read_valid_o(seg_region_read_valid[segment]),
          .seg_region_read_tag_o  (seg_region_read_tag[segment]),
          .region_seg_pend_i      (region_seg_pend[FirstRegion+:Regions]),
          .region_seg_ready_i     (region_seg_ready[FirstRegion+:Regions]),
          .region_seg_beat_i      (region_seg_beat[FirstRegion+:Regions]),
          .seg_region_grant_o     (seg_region_grant[FirstRegion+:Regions]),
          .up_seg_beat_valid_i    (1'b0),
          .seg_up_beat_ready_o    (top_up_ready_unused),
          .up_seg_beat_i          ('0),
          .seg_down_beat_valid_o  (seg_down_beat_valid[segment]),
          .down_seg_beat_ready_i  (down_seg_beat_ready[segment]),
          .seg_down_beat_o        (seg_down_beat[segment])
      );

    end else begin : g_inner

      jr_col_segment #(
          .NUM_REGIONS (Regions),
          .FIRST_REGION(FirstRegion),
          .HAS_UPPER   (1'b1)
      ) u_segment (
          .clk_bx_i               (clk_bx_i),
          .rst_bx_ni              (rst_bx_ni),
          .periph_rst_i           (periph_rst_i),
          .bcast_seg_read_valid_i (seg_bcast[segment].read_valid),
          .bcast_seg_read_tag_i   (seg_bcast[segment].read_tag),
          .seg_region_read_valid_o(seg_region_read_valid[segment]),
          .seg_region_read_tag_o  (seg_region_read_tag[segment]),
          .region_seg_pend_i      (region_seg_pend[FirstRegion+:Regions]),
          .region_seg_ready_i     (region_seg_ready[FirstRegion+:Regions]),
          .region_seg_beat_i      (region_seg_beat[FirstRegion+:Regions]),
          .seg_region_grant_o     (seg_region_grant[FirstRegion+:Regions]),
          .up_seg_beat_valid_i    (seg_down_beat_valid[segment+1]),
          .seg_up_beat_ready_o    (down_seg_beat_ready[segment+1]),
          .up_seg_beat_i          (seg_down_beat[segment+1]),
          .seg_down_beat_valid_o  (seg_down_beat_valid[segment]),
          .down_seg_beat_ready_i  (down_seg_beat_ready[segment]),
          .seg_down_beat_o        (seg_down_beat[segment])
      );

    end

    // Reports, aligned to one BC over the whole column in every build size
    jr_col_report_adder #(
        .NUM_REGIONS(Regions),
        .PAD_STAGES (MaxSegments - 1 - segment)
    ) u_report_adder (
        .clk_bx_i           (clk_bx_i),
        .rst_bx_ni          (rst_bx_ni),
        .region_col_report_i(region_col_report[FirstRegion+:Regions]),
        .up_seg_report_i    (seg_report_chain[segment+1]),
        .seg_down_report_o  (seg_report_chain[segment])
    );

  end

  assign col_mon_report_o = seg_report_chain[0];

  // Output register and credits
  jr_col_output u_output (
      .clk_bx_i            (clk_bx_i),
      .rst_bx_ni           (rst_bx_ni),
      .periph_rst_i        (periph_rst_i),
      .seg_out_beat_valid_i(seg_down_beat_valid[0]),
      .out_seg_beat_ready_o(down_seg_beat_ready[0]),
      .seg_out_beat_i      (seg_down_beat[0]),
      .col_evb_beat_valid_o(col_evb_beat_valid_o),
      .col_evb_beat_o      (col_evb_beat_o),
      .evb_col_credit_i    (evb_col_credit_i)
  );

  // Configuration chain heads take new data or the returning tails
  assign cfg_chain_head = cfg_col_pixcfg_i.recirculate ? col_cfg_tail_o : cfg_col_pixcfg_i.data;

  // Regions
  for (genvar row = 0; row < NUM_REGION_ROWS; row++) begin : g_row
    for (genvar col = 0; col < CoreRegionCols; col++) begin : g_col

      localparam int unsigned Region = CoreRegionCols * row + col;
      localparam int unsigned Segment = row / SegmentRegionRows;

      logic [RegionPixels-1:0]                region_pix_disc;
      logic [RegionPixels-1:0][TrimWidth-1:0] region_pix_trim;
      logic [RegionPixels-1:0]                region_pix_inj_en;

      // Map region pixel i to pixel row i/4 and pixel column i%4
      for (genvar pixel = 0; pixel < RegionPixels; pixel++) begin : g_pixel
        localparam int unsigned PixCol = RegionPixelCols * col + pixel % RegionPixelCols;
        localparam int unsigned PixRow = RegionPixelRows * row + pixel / RegionPixelCols;

        assign region_pix_disc[pixel] = pix_disc_i[PixCol][PixRow];
        assign pix_trim_o[PixCol][PixRow] = region_pix_trim[pixel];
        assign pix_inj_en_o[PixCol][PixRow] = region_pix_inj_en[pixel];
      end

      // Chain from the region below, or from the column foot
      if (row == 0) begin : g_chain_foot
        assign col_region_cfg_chain[Region] = cfg_chain_head[RegionPixelCols*col+:RegionPixelCols];
      end else begin : g_chain_link
        assign col_region_cfg_chain[Region] = region_col_cfg_chain[Region-CoreRegionCols];
      end

      jr_pix_region #(
          .NUM_ENTRIES  (NUM_ENTRIES),
          .NUM_SLOT_ROWS(NUM_SLOT_ROWS)
      ) u_region (
          .clk_bx_i               (clk_bx_i),
          .clk_480_i              (clk_480_i),
          .rst_bx_ni              (rst_bx_ni),
          .periph_rst_i           (periph_rst_i),
          .pix_disc_i             (region_pix_disc),
          .pix_trim_o             (region_pix_trim),
          .pix_inj_en_o           (region_pix_inj_en),
          .bcast_i                (seg_bcast[Segment]),
          .cfg_i                  (cfg_i),
          .seg_region_read_valid_i(seg_region_read_valid[Segment]),
          .seg_region_read_tag_i  (seg_region_read_tag[Segment]),
          .region_seg_pend_o      (region_seg_pend[Region]),
          .region_seg_ready_o     (region_seg_ready[Region]),
          .region_seg_beat_o      (region_seg_beat[Region]),
          .seg_region_grant_i     (seg_region_grant[Region]),
          .region_col_report_o    (region_col_report[Region]),
          .region_col_occupancy_o (region_col_occupancy[Region]),
          .region_col_hit_or_o    (region_col_hit_or[Region]),
          .col_region_cfg_shift_i (cfg_col_pixcfg_i.shift),
          .col_region_cfg_chain_i (col_region_cfg_chain[Region]),
          .region_col_cfg_chain_o (region_col_cfg_chain[Region])
      );

    end
  end

  // Chain tails return from the top region row without a register
  for (genvar col = 0; col < CoreRegionCols; col++) begin : g_tail
    assign col_cfg_tail_o[RegionPixelCols*col+:RegionPixelCols] =
        region_col_cfg_chain[NumRegions-CoreRegionCols+col];
  end

  // Sample one region occupancy per BC in ascending q
  assign occupancy_pointer_d =
      (occupancy_pointer_q == LastRegion) ? '0 : occupancy_pointer_q + 1'b1;

  always_comb begin
    occupancy_selected = '0;
    for (int unsigned region = 0; region < NumRegions; region++) begin
      if (occupancy_pointer_q == RegionIndexWidth'(region)) begin
        occupancy_selected |= region_col_occupancy[region];
      end
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      occupancy_pointer_q <= '0;
      occupancy_sample_q  <= '0;
    end else begin
      occupancy_pointer_q <= occupancy_pointer_d;
      occupancy_sample_q  <= occupancy_selected;
    end
  end

  assign col_mon_occupancy_o = occupancy_sample_q;

  // Hit-OR lines over the column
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

  assign col_mon_hit_or_o = hit_or_q;

endmodule
