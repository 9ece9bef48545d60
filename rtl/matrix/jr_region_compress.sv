// Region slot compressor

module jr_region_compress
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
(
    input  logic         [     RegionPixels-1:0]               staging_compress_hitmap_i,
    input  slot_layout_t                                       staging_compress_layout_i,
    input  logic         [     RegionPixels-1:0][TotWidth-1:0] staging_compress_tot_i,
    input  logic         [     RegionPixels-1:0][ToaWidth-1:0] staging_compress_toa_i,
    output entry_slots_t                                       compress_lbuf_slots_o,
    output logic         [    HitCountWidth-1:0]               compress_lbuf_hits_o,
    output logic         [SlotRowCountWidth-1:0]               compress_lbuf_rows_o
);

  localparam int unsigned RankWidth = $clog2(RegionPixels);
  localparam int unsigned FieldCountWidth = $clog2(EntrySlotsMax + SlotsPerRow);
  localparam int unsigned RowShift = $clog2(SlotsPerRow);

  logic         [      RankWidth-1:0]                rank_running;
  logic         [   RegionPixels-1:0][RankWidth-1:0] pixel_rank;
  logic         [   RegionPixels-1:0][ TotWidth-1:0] slot_tot;
  logic         [   RegionPixels-1:0][ ToaWidth-1:0] slot_toa;
  logic         [  HitCountWidth-1:0]                toa_first;
  logic         [FieldCountWidth-1:0]                field_count;
  entry_slots_t                                      slots_tot;
  entry_slots_t                                      slots_toa;

  // Rank each hit among the hits below it
  always_comb begin
    rank_running = '0;
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      pixel_rank[pixel] = rank_running;
      rank_running = rank_running + RankWidth'(staging_compress_hitmap_i[pixel]);
    end
  end

  // Place each ToT and ToA at its rank
  always_comb begin
    slot_tot = '0;
    slot_toa = '0;
    for (int unsigned slot = 0; slot < RegionPixels; slot++) begin
      for (int unsigned pixel = slot; pixel < RegionPixels; pixel++) begin
        if (staging_compress_hitmap_i[pixel] && (pixel_rank[pixel] == RankWidth'(slot))) begin
          slot_tot[slot] |= staging_compress_tot_i[pixel];
          slot_toa[slot] |= staging_compress_toa_i[pixel];
        end
      end
    end
  end

  assign compress_lbuf_hits_o = hit_count(staging_compress_hitmap_i);

  // Follow the ToT fields with the ToA fields, which start right after the last ToT field
  assign toa_first = staging_compress_layout_i.tot ? compress_lbuf_hits_o : '0;
  assign slots_tot = staging_compress_layout_i.tot ? entry_slots_t'(slot_tot) : '0;
  assign slots_toa = staging_compress_layout_i.toa ?
      entry_slots_t'(slot_toa) << (TotWidth * 32'(toa_first)) : '0;
  assign compress_lbuf_slots_o = slots_tot | slots_toa;

  // Count the slot rows the fields fill
  always_comb begin
    case ({
      staging_compress_layout_i.tot, staging_compress_layout_i.toa
    })
      2'b00:   field_count = '0;
      2'b11:   field_count = FieldCountWidth'(compress_lbuf_hits_o) << 1;
      default: field_count = FieldCountWidth'(compress_lbuf_hits_o);
    endcase
  end

  assign compress_lbuf_rows_o = SlotRowCountWidth'(
      (field_count + FieldCountWidth'(SlotsPerRow - 1)) >> RowShift);

endmodule
