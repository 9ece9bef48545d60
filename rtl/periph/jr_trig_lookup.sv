// BCID lookup in the BCR history

module jr_trig_lookup
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  history_block_t [HistoryBlocks-1:0] history_i,
    input  logic           [HistoryBlocks-1:0] block_valid_i,
    input  logic           [ HistoryWidth-1:0] window_i,
    output logic           [    BcidWidth-1:0] bcid_o
);

  logic           [ HistoryBlockWidth-1:0] lookup_block;
  logic           [HistoryOffsetWidth-1:0] lookup_offset;
  logic                                    lookup_valid_q;
  history_block_t                          lookup_word_q;
  logic           [HistoryOffsetWidth-1:0] lookup_offset_q;
  logic           [   HistoryBlockBcs-1:0] earlier_marks;
  logic                                    mark_found;
  logic           [HistoryOffsetWidth-1:0] mark_offset;
  logic                                    found_q;
  logic           [HistoryOffsetWidth-1:0] found_offset_q;
  logic           [HistoryOffsetWidth-1:0] search_offset_q;
  logic           [         BcidWidth-1:0] search_first_q;
  logic                                    search_valid_q;
  logic           [         BcidWidth-1:0] bcid_q;

  assign lookup_block  = window_i[HistoryWidth-1:HistoryOffsetWidth];
  assign lookup_offset = window_i[HistoryOffsetWidth-1:0];

  // Read the word of the window; a word not written since the reset holds no marks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q  <= 1'b0;
      lookup_word_q   <= '0;
      lookup_offset_q <= '0;
    end else begin
      lookup_valid_q  <= block_valid_i[lookup_block];
      lookup_word_q   <= block_valid_i[lookup_block] ? history_i[lookup_block] : '0;
      lookup_offset_q <= lookup_offset;
    end
  end

  // Find the last BCR at or before the window within its word
  always_comb begin
    for (int unsigned offset = 0; offset < HistoryBlockBcs; offset++) begin
      earlier_marks[offset] = lookup_word_q.marks[offset]
          && (HistoryOffsetWidth'(offset) <= lookup_offset_q);
    end
  end

  always_comb begin
    mark_found  = 1'b0;
    mark_offset = '0;
    for (int unsigned offset = 0; offset < HistoryBlockBcs; offset++) begin
      if (earlier_marks[offset]) begin
        mark_found  = 1'b1;
        mark_offset = HistoryOffsetWidth'(offset);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q         <= 1'b0;
      found_offset_q  <= '0;
      search_offset_q <= '0;
      search_first_q  <= '0;
      search_valid_q  <= 1'b0;
    end else begin
      found_q         <= mark_found;
      found_offset_q  <= mark_offset;
      search_offset_q <= lookup_offset_q;
      search_first_q  <= lookup_word_q.first_bcid;
      search_valid_q  <= lookup_valid_q;
    end
  end

  // Count from that BCR, or from the first BC of the word; unspecified before any history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcid_q <= '0;
    end else if (found_q) begin
      bcid_q <= BcidWidth'(search_offset_q - found_offset_q);
    end else if (search_valid_q) begin
      bcid_q <= search_first_q + BcidWidth'(search_offset_q);
    end else begin
      bcid_q <= '0;
    end
  end

  assign bcid_o = bcid_q;

endmodule
