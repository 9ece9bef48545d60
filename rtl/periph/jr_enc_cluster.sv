// Cluster stage

module jr_enc_cluster
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             pack_cluster_advance_i,
    input  logic                             in_cluster_item_valid_i,
    input  evb_item_t                        in_cluster_item_i,
    input  hit_ranks_t                       in_cluster_ranks_i,
    output logic                             cluster_pack_valid_o,
    output logic       [    ItemBitsMax-1:0] cluster_pack_bits_o,
    output logic       [   ItemLenWidth-1:0] cluster_pack_length_o,
    output logic       [   ItemLenWidth-1:0] cluster_pack_tail_length_o,
    output logic       [ ItemPartsWidth-1:0] cluster_pack_parts_o,
    output logic       [LossReportWidth-1:0] cluster_pack_hits_o,
    output logic       [   CoreColWidth-1:0] cluster_pack_column_o
);

  logic                                                                   update_valid;
  update_t                                                                update;
  logic                                                                   slots_valid;
  logic                                                                   slots_region_col;
  logic        [CoreColWidth-1:0]                                         slots_column;
  logic        [GroupColumns-1:0][       OwnRuns-1:0][RunLengthWidth-1:0] slots_own_pixels;
  logic        [GroupColumns-1:0][RunLengthWidth-1:0]                     slots_other_pixels;
  run_code_t   [GroupColumns-1:0]                                         slots_own;
  fresh_code_t [GroupColumns-1:0]                                         slots_low;
  fresh_code_t [GroupColumns-1:0]                                         slots_high;
  run_code_t   [GroupColumns-1:0]                                         slots_other;

  // Open runs, updated as each record enters the first code stage
  jr_enc_cluster_runs u_runs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .advance_i      (pack_cluster_advance_i),
      .in_item_valid_i(in_cluster_item_valid_i),
      .in_item_i      (in_cluster_item_i),
      .in_ranks_i     (in_cluster_ranks_i),
      .update_valid_o (update_valid),
      .update_o       (update)
  );

  // Runs ended, with their codes, into the second code stage
  jr_enc_cluster_slots u_slots (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .advance_i           (pack_cluster_advance_i),
      .update_valid_i      (update_valid),
      .update_i            (update),
      .slots_valid_o       (slots_valid),
      .slots_region_col_o  (slots_region_col),
      .slots_column_o      (slots_column),
      .slots_own_pixels_o  (slots_own_pixels),
      .slots_other_pixels_o(slots_other_pixels),
      .slots_own_o         (slots_own),
      .slots_low_o         (slots_low),
      .slots_high_o        (slots_high),
      .slots_other_o       (slots_other)
  );

  // Run records joined into the item through the third and fourth code stages
  jr_enc_cluster_item u_item (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .advance_i           (pack_cluster_advance_i),
      .slots_valid_i       (slots_valid),
      .slots_region_col_i  (slots_region_col),
      .slots_column_i      (slots_column),
      .slots_own_pixels_i  (slots_own_pixels),
      .slots_other_pixels_i(slots_other_pixels),
      .slots_own_i         (slots_own),
      .slots_low_i         (slots_low),
      .slots_high_i        (slots_high),
      .slots_other_i       (slots_other),
      .item_valid_o        (cluster_pack_valid_o),
      .item_bits_o         (cluster_pack_bits_o),
      .item_length_o       (cluster_pack_length_o),
      .item_tail_length_o  (cluster_pack_tail_length_o),
      .item_parts_o        (cluster_pack_parts_o),
      .item_hits_o         (cluster_pack_hits_o),
      .item_column_o       (cluster_pack_column_o)
  );

endmodule
