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

  // Count the hits of each pixel row, of the rows below each row, and of the record
  always_comb begin
    for (int unsigned row = 0; row < RegionPixelRows; row++) begin
      row_count[row] = RowCountWidth'($countones(hitmap_i[row*RegionPixelCols+:RegionPixelCols]));
    end
    ranks_o.below[0] = '0;
    ranks_o.below[1] = HitCountWidth'(row_count[0]);
    ranks_o.below[2] = HitCountWidth'(row_count[0]) + HitCountWidth'(row_count[1]);
    ranks_o.below[3] = (HitCountWidth'(row_count[0]) + HitCountWidth'(row_count[1])) +
        HitCountWidth'(row_count[2]);
    ranks_o.count = (HitCountWidth'(row_count[0]) + HitCountWidth'(row_count[1])) +
        (HitCountWidth'(row_count[2]) + HitCountWidth'(row_count[3]));
  end

  // Count the hits left of each pixel in its row
  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      logic [RegionPixelCols-1:0] left;
      left = hitmap_i[(pixel/RegionPixelCols)*RegionPixelCols+:RegionPixelCols] &
          ((RegionPixelCols'(1) << (pixel % RegionPixelCols)) - 1'b1);
      ranks_o.left[pixel] = LeftCountWidth'($countones(left));
    end
  end

endmodule
