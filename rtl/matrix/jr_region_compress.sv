// Region ToT compressor

module jr_region_compress
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
(
    input  logic       [ RegionPixels-1:0]               staging_compress_hitmap_i,
    input  logic       [ RegionPixels-1:0][TotWidth-1:0] staging_compress_tot_i,
    output slot_pair_t                                   compress_lbuf_slots_o,
    output logic       [HitCountWidth-1:0]               compress_lbuf_hits_o,
    output logic                                         compress_lbuf_two_rows_o
);

  localparam int unsigned RankWidth = $clog2(RegionPixels);

  logic [    RankWidth-1:0]                rank_running;
  logic [ RegionPixels-1:0][RankWidth-1:0] pixel_rank;
  logic [2*SlotsPerRow-1:0][ TotWidth-1:0] slot_tot;

  // Rank each hit among the hits below it
  always_comb begin
    rank_running = '0;
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      pixel_rank[pixel] = rank_running;
      rank_running = rank_running + RankWidth'(staging_compress_hitmap_i[pixel]);
    end
  end

  // Place each ToT at its rank
  always_comb begin
    slot_tot = '0;
    for (int unsigned slot = 0; slot < 2 * SlotsPerRow; slot++) begin
      for (int unsigned pixel = slot; pixel < RegionPixels; pixel++) begin
        if (staging_compress_hitmap_i[pixel] && (pixel_rank[pixel] == RankWidth'(slot))) begin
          slot_tot[slot] |= staging_compress_tot_i[pixel];
        end
      end
    end
  end

  assign compress_lbuf_slots_o = slot_tot;
  assign compress_lbuf_hits_o = hit_count(staging_compress_hitmap_i);
  assign compress_lbuf_two_rows_o = (compress_lbuf_hits_o > HitCountWidth'(SlotsPerRow));

endmodule
