// Cluster stage hit ranks

module jr_enc_cluster_rank
  import jr_pkg::*;
  import jr_enc_cluster_pkg::*;
(
    input  logic       [RegionPixels-1:0] hitmap_i,
    output hit_ranks_t                    ranks_o
);

  localparam int unsigned RowCountWidth = $clog2(RegionPixelCols + 1);

  logic [RegionPixelRows-1:0][RowCountWidth-1:0] row_count;
  logic [RegionPixelRows-1:0][HitCountWidth-1:0] row_base;

  // Count the hits of each pixel row, and of the rows below each row
  always_comb begin
    for (int unsigned row = 0; row < RegionPixelRows; row++) begin
      row_count[row] = RowCountWidth'($countones(hitmap_i[row*RegionPixelCols+:RegionPixelCols]));
    end
    row_base[0] = '0;
    row_base[1] = HitCountWidth'(row_count[0]);
    row_base[2] = HitCountWidth'(row_count[0]) + HitCountWidth'(row_count[1]);
    row_base[3] = (HitCountWidth'(row_count[0]) + HitCountWidth'(row_count[1])) +
        HitCountWidth'(row_count[2]);
    ranks_o.count = (HitCountWidth'(row_count[0]) + HitCountWidth'(row_count[1])) +
        (HitCountWidth'(row_count[2]) + HitCountWidth'(row_count[3]));
  end

  // Add the hits left of each pixel in its row, so that the rank is the slot of its ToT field
  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      logic [RegionPixelCols-1:0] left;
      left = hitmap_i[(pixel/RegionPixelCols)*RegionPixelCols+:RegionPixelCols] &
          ((RegionPixelCols'(1) << (pixel % RegionPixelCols)) - 1'b1);
      ranks_o.rank[pixel] = row_base[pixel/RegionPixelCols] + HitCountWidth'($countones(left));
    end
  end

endmodule
