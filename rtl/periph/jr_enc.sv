// Hit encoder

module jr_enc
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              evb_enc_item_valid_i,
    input  evb_item_t                         evb_enc_item_i,
    output logic                              enc_evb_item_ready_o,
    output logic                              enc_out_valid_o,
    output block_t                            enc_out_block_o,
    input  logic                              out_enc_ready_i,
    output logic                              enc_trig_tag_free_valid_o,
    output logic        [       TagWidth-1:0] enc_trig_tag_free_tag_o,
    output logic                              enc_cfg_event_sent_o,
    output logic                              enc_mon_loss_valid_o,
    output logic        [   CoreColWidth-1:0] enc_mon_loss_column_o,
    output loss_cause_e                       enc_mon_loss_cause_o,
    output logic        [LossReportWidth-1:0] enc_mon_loss_count_o
);

  localparam int unsigned InFifoDepth = 2;

  // Input buffer entry: the item, and the hit ranks of its record for the cluster stage
  typedef struct packed {
    hit_ranks_t ranks;
    evb_item_t  item;
  } in_entry_t;

  logic                                 pack_code_advance;
  logic                                 in_code_item_valid;
  evb_item_t                            in_code_item;
  in_entry_t                            in_push_entry;
  in_entry_t                            in_pop_entry;
  logic                                 code_pack_valid;
  evb_item_kind_e                       code_pack_kind;
  evb_event_t                           code_pack_info;
  logic           [   SizeCapWidth-1:0] code_pack_size_cap;
  logic           [  RecordBitsMax-1:0] code_pack_record;
  logic           [ RecordLenWidth-1:0] code_pack_length;
  logic           [  HitCountWidth-1:0] code_pack_hits;
  logic           [   CoreColWidth-1:0] code_pack_column;
  logic                                 cluster_pack_valid;
  logic           [    ItemBitsMax-1:0] cluster_pack_bits;
  logic           [   ItemLenWidth-1:0] cluster_pack_length;
  logic           [   ItemLenWidth-1:0] cluster_pack_tail_length;
  logic           [ ItemPartsWidth-1:0] cluster_pack_parts;
  logic           [LossReportWidth-1:0] cluster_pack_hits;
  logic           [   CoreColWidth-1:0] cluster_pack_column;
  logic           [    ItemBitsMax-1:0] pack_record;
  logic           [   ItemLenWidth-1:0] pack_length;
  logic           [   ItemLenWidth-1:0] pack_tail_length;
  logic           [ ItemPartsWidth-1:0] pack_parts;
  logic                                 pack_end_item;
  logic           [LossReportWidth-1:0] pack_hits;
  logic           [   CoreColWidth-1:0] pack_column;

  // Count the hits below every pixel on the way into the input buffer, which keeps the counts
  // out of the run update's cycle
  jr_enc_cluster_rank u_rank (
      .hitmap_i(evb_enc_item_i.record.hitmap),
      .ranks_o (in_push_entry.ranks)
  );

  assign in_push_entry.item = evb_enc_item_i;

  // Decouple the builder from the encoder stall
  jr_fifo #(
      .Width($bits(in_entry_t)),
      .Depth(InFifoDepth)
  ) u_in_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(evb_enc_item_valid_i),
      .push_ready_o(enc_evb_item_ready_o),
      .push_data_i (in_push_entry),
      .pop_valid_o (in_code_item_valid),
      .pop_ready_i (pack_code_advance),
      .pop_data_o  (in_pop_entry),
      // Only the handshakes are used, so the count stays open
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign in_code_item = in_pop_entry.item;

  jr_enc_code u_code (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pack_code_advance_i (pack_code_advance),
      .in_code_item_valid_i(in_code_item_valid),
      .in_code_item_i      (in_code_item),
      .code_pack_valid_o   (code_pack_valid),
      .code_pack_kind_o    (code_pack_kind),
      .code_pack_info_o    (code_pack_info),
      .code_pack_size_cap_o(code_pack_size_cap),
      .code_pack_record_o  (code_pack_record),
      .code_pack_length_o  (code_pack_length),
      .code_pack_hits_o    (code_pack_hits),
      .code_pack_column_o  (code_pack_column)
  );

  // Runs of clustered events, beside the record coder and in step with it
  jr_enc_cluster u_cluster (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .pack_cluster_advance_i    (pack_code_advance),
      .in_cluster_item_valid_i   (in_code_item_valid),
      .in_cluster_item_i         (in_code_item),
      .in_cluster_ranks_i        (in_pop_entry.ranks),
      .cluster_pack_valid_o      (cluster_pack_valid),
      .cluster_pack_bits_o       (cluster_pack_bits),
      .cluster_pack_length_o     (cluster_pack_length),
      .cluster_pack_tail_length_o(cluster_pack_tail_length),
      .cluster_pack_parts_o      (cluster_pack_parts),
      .cluster_pack_hits_o       (cluster_pack_hits),
      .cluster_pack_column_o     (cluster_pack_column)
  );

  // Give the packer the item of a clustered record or event end, or else the record, which
  // takes a second part past the part size
  always_comb begin
    if (cluster_pack_valid) begin
      pack_record = cluster_pack_bits;
      pack_length = cluster_pack_length;
      pack_tail_length = cluster_pack_tail_length;
      pack_parts = cluster_pack_parts;
      pack_hits = cluster_pack_hits;
      pack_column = cluster_pack_column;
    end else begin
      pack_record = ItemBitsMax'(code_pack_record);
      pack_length = ItemLenWidth'(code_pack_length);
      pack_tail_length = ItemLenWidth'(code_pack_length) - ItemLenWidth'(PackPartBitsMax);
      pack_parts = (code_pack_length > RecordLenWidth'(PackPartBitsMax)) ?
          ItemPartsWidth'(2) : ItemPartsWidth'(1);
      pack_hits = LossReportWidth'(code_pack_hits);
      pack_column = code_pack_column;
    end
  end

  assign pack_end_item = cluster_pack_valid && (cluster_pack_hits != '0);

  jr_enc_pack u_pack (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .code_pack_valid_i        (code_pack_valid),
      .code_pack_kind_i         (code_pack_kind),
      .code_pack_info_i         (code_pack_info),
      .code_pack_size_cap_i     (code_pack_size_cap),
      .code_pack_record_i       (pack_record),
      .code_pack_length_i       (pack_length),
      .code_pack_cluster_i      (cluster_pack_valid),
      .code_pack_item_length_i  (cluster_pack_length),
      .code_pack_record_length_i(code_pack_length),
      .code_pack_tail_length_i  (pack_tail_length),
      .code_pack_parts_i        (pack_parts),
      .code_pack_end_item_i     (pack_end_item),
      .code_pack_hits_i         (pack_hits),
      .code_pack_column_i       (pack_column),
      .pack_code_advance_o      (pack_code_advance),
      .enc_out_valid_o          (enc_out_valid_o),
      .enc_out_block_o          (enc_out_block_o),
      .out_enc_ready_i          (out_enc_ready_i),
      .enc_trig_tag_free_valid_o(enc_trig_tag_free_valid_o),
      .enc_trig_tag_free_tag_o  (enc_trig_tag_free_tag_o),
      .enc_cfg_event_sent_o     (enc_cfg_event_sent_o),
      .enc_mon_loss_valid_o     (enc_mon_loss_valid_o),
      .enc_mon_loss_column_o    (enc_mon_loss_column_o),
      .enc_mon_loss_cause_o     (enc_mon_loss_cause_o),
      .enc_mon_loss_count_o     (enc_mon_loss_count_o)
  );

endmodule
