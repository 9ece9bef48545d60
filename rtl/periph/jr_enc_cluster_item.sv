// Cluster stage item assembly

module jr_enc_cluster_item
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic slots_valid_i,
    input logic slots_region_col_i,
    input logic [CoreColWidth-1:0] slots_column_i,
    input logic [GroupColumns-1:0][OwnRuns-1:0][RunLengthWidth-1:0] slots_own_pixels_i,
    input logic [GroupColumns-1:0][RunLengthWidth-1:0] slots_other_pixels_i,
    input run_code_t [GroupColumns-1:0] slots_own_i,
    input fresh_code_t [GroupColumns-1:0] slots_low_i,
    input fresh_code_t [GroupColumns-1:0] slots_high_i,
    input run_code_t [GroupColumns-1:0] slots_other_i,
    output logic item_valid_o,
    output logic [ItemBitsMax-1:0] item_bits_o,
    output logic [ItemLenWidth-1:0] item_length_o,
    output logic [ItemLenWidth-1:0] item_tail_length_o,
    output logic [ItemPartsWidth-1:0] item_parts_o,
    output logic [LossReportWidth-1:0] item_hits_o,
    output logic [CoreColWidth-1:0] item_column_o
);

  localparam int unsigned PairCount = GroupColumns / 2;
  localparam int unsigned OtherColumnLenWidth = $clog2(OtherColumnBitsMax + 1);
  localparam int unsigned OtherPairLenWidth = $clog2(OtherPairBitsMax + 1);

  // Stage 3: run records joined per pixel column
  logic [     GroupColumns-1:0][   OwnColumnBitsMax-1:0] own_column;
  logic [     GroupColumns-1:0][  OwnColumnLenWidth-1:0] own_column_length;
  logic [     GroupColumns-1:0][ OtherColumnBitsMax-1:0] other_column;
  logic [     GroupColumns-1:0][OtherColumnLenWidth-1:0] other_column_length;
  logic [        PairCount-1:0][    OwnPairLenWidth-1:0] own_pair_length;
  logic [        PairCount-1:0][  OtherPairLenWidth-1:0] other_pair_length;
  logic [  LossReportWidth-1:0]                          hits;
  logic                                                  valid_s3;
  logic                                                  region_col_s3;
  logic [     CoreColWidth-1:0]                          column_s3;
  logic [  LossReportWidth-1:0]                          hits_s3;
  logic [     GroupColumns-1:0][   OwnColumnBitsMax-1:0] own_column_s3;
  logic [     GroupColumns-1:0][  OwnColumnLenWidth-1:0] own_column_length_s3;
  logic [     GroupColumns-1:0][ OtherColumnBitsMax-1:0] other_column_s3;
  logic [     GroupColumns-1:0][OtherColumnLenWidth-1:0] other_column_length_s3;
  logic [    GroupLenWidth-1:0]                          own_length;
  logic [    GroupLenWidth-1:0]                          other_length;

  // Stage 4: both region column groups, in item order
  logic [        PairCount-1:0][     OwnPairBitsMax-1:0] own_pair;
  logic [        PairCount-1:0][   OtherPairBitsMax-1:0] other_pair;
  logic [  OwnGroupBitsMax-1:0]                          own_group;
  logic [OtherGroupBitsMax-1:0]                          other_group;
  logic [     ItemLenWidth-1:0]                          total;
  logic [     ItemLenWidth-1:0]                          tail;
  logic [   ItemPartsWidth-1:0]                          parts;
  logic                                                  valid_s4;
  logic [     CoreColWidth-1:0]                          column_s4;
  logic [  LossReportWidth-1:0]                          hits_s4;
  logic [  OwnGroupBitsMax-1:0]                          first_s4;
  logic [  OwnGroupBitsMax-1:0]                          second_s4;
  logic [    GroupLenWidth-1:0]                          first_length_s4;
  logic [     ItemLenWidth-1:0]                          total_s4;

  // ---------------------------------------------------------------------------
  // Stage 3

  // Join the ToT and ToA fields to each code, and the runs of each pixel column in row order
  always_comb begin
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      logic [RunBitsMax-1:0] run_bits;
      logic [FreshBitsMax-1:0] low_bits;
      logic [FreshBitsMax-1:0] high_bits;
      logic [OwnColumnLenWidth-1:0] low_offset;
      logic [OwnColumnLenWidth-1:0] high_offset;
      run_bits = RunBitsMax'(slots_own_i[index].code) |
          (RunBitsMax'(slots_own_i[index].tot) << slots_own_i[index].code_length) |
          (RunBitsMax'(slots_own_i[index].toa) << slots_own_i[index].toa_offset);
      low_bits = FreshBitsMax'(slots_low_i[index].code) |
          (FreshBitsMax'(slots_low_i[index].tot) << slots_low_i[index].code_length) |
          (FreshBitsMax'(slots_low_i[index].toa) << slots_low_i[index].toa_offset);
      high_bits = FreshBitsMax'(slots_high_i[index].code) |
          (FreshBitsMax'(slots_high_i[index].tot) << slots_high_i[index].code_length) |
          (FreshBitsMax'(slots_high_i[index].toa) << slots_high_i[index].toa_offset);
      low_offset = slots_own_i[index].length;
      high_offset = low_offset + OwnColumnLenWidth'(slots_low_i[index].length);
      own_column[index] = OwnColumnBitsMax'(run_bits) |
          (OwnColumnBitsMax'(low_bits) << low_offset) |
          (OwnColumnBitsMax'(high_bits) << high_offset);
      own_column_length[index] = slots_own_i[index].length +
          (OwnColumnLenWidth'(slots_low_i[index].length) +
          OwnColumnLenWidth'(slots_high_i[index].length));

      run_bits = RunBitsMax'(slots_other_i[index].code) |
          (RunBitsMax'(slots_other_i[index].tot) << slots_other_i[index].code_length) |
          (RunBitsMax'(slots_other_i[index].toa) << slots_other_i[index].toa_offset);
      other_column[index] = OtherColumnBitsMax'(run_bits);
      other_column_length[index] = slots_other_i[index].length;
    end
  end

  // Count the hits of the item
  always_comb begin
    hits = '0;
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      for (int unsigned run_index = 0; run_index < OwnRuns; run_index++) begin
        hits = hits + LossReportWidth'(slots_own_pixels_i[index][run_index]);
      end
      hits = hits + LossReportWidth'(slots_other_pixels_i[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
    end else if (advance_i) begin
      valid_s3 <= slots_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      region_col_s3 <= slots_region_col_i;
      column_s3 <= slots_column_i;
      hits_s3 <= hits;
      own_column_s3 <= own_column;
      own_column_length_s3 <= own_column_length;
      other_column_s3 <= other_column;
      other_column_length_s3 <= other_column_length;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4

  // Sum the lengths of pairs, of both groups and of the item
  always_comb begin
    for (int unsigned pair = 0; pair < PairCount; pair++) begin
      own_pair_length[pair] = OwnPairLenWidth'(own_column_length_s3[2*pair]) +
          OwnPairLenWidth'(own_column_length_s3[2*pair+1]);
      other_pair_length[pair] = OtherPairLenWidth'(other_column_length_s3[2*pair]) +
          OtherPairLenWidth'(other_column_length_s3[2*pair+1]);
    end
  end

  assign own_length = GroupLenWidth'(own_pair_length[0]) + GroupLenWidth'(own_pair_length[1]);
  assign other_length = GroupLenWidth'(other_pair_length[0]) + GroupLenWidth'(other_pair_length[1]);
  // Sum the item length from the pixel columns in one adder tree, beside the pair and group sums
  // that the shifts need
  always_comb begin
    total = '0;
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      total = total + ItemLenWidth'(own_column_length_s3[index]) +
          ItemLenWidth'(other_column_length_s3[index]);
    end
  end

  // Join pixel columns in pairs, and the pairs of each region column group
  always_comb begin
    for (int unsigned pair = 0; pair < PairCount; pair++) begin
      own_pair[pair] = OwnPairBitsMax'(own_column_s3[2*pair]) |
          (OwnPairBitsMax'(own_column_s3[2*pair+1]) << own_column_length_s3[2*pair]);
      other_pair[pair] = OtherPairBitsMax'(other_column_s3[2*pair]) |
          (OtherPairBitsMax'(other_column_s3[2*pair+1]) << other_column_length_s3[2*pair]);
    end
    own_group = OwnGroupBitsMax'(own_pair[0]) |
        (OwnGroupBitsMax'(own_pair[1]) << own_pair_length[0]);
    other_group = OtherGroupBitsMax'(other_pair[0]) |
        (OtherGroupBitsMax'(other_pair[1]) << other_pair_length[0]);
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4 <= 1'b0;
    end else if (advance_i) begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      column_s4 <= column_s3;
      hits_s4 <= hits_s3;
      first_s4 <= region_col_s3 ? OwnGroupBitsMax'(other_group) : own_group;
      second_s4 <= region_col_s3 ? own_group : OwnGroupBitsMax'(other_group);
      first_length_s4 <= region_col_s3 ? other_length : own_length;
      total_s4 <= total;
    end
  end

  // ---------------------------------------------------------------------------
  // Item at the packer input

  // Count the packer parts of 118 bits and the length of the last one. This is left to the
  // packer's load, because the pair lengths of stage 4 drive every shift of the merge.
  always_comb begin
    parts = ItemPartsWidth'(1);
    tail  = total_s4;
    for (int unsigned part = 1; part < ItemPartsMax; part++) begin
      if (total_s4 > ItemLenWidth'(part * PackPartBitsMax)) begin
        parts = ItemPartsWidth'(part + 1);
        tail  = total_s4 - ItemLenWidth'(part * PackPartBitsMax);
      end
    end
  end

  assign item_valid_o = valid_s4;
  assign item_bits_o = ItemBitsMax'(first_s4) | (ItemBitsMax'(second_s4) << first_length_s4);
  assign item_length_o = total_s4;
  assign item_tail_length_o = tail;
  assign item_parts_o = parts;
  assign item_hits_o = hits_s4;
  assign item_column_o = column_s4;

endmodule
