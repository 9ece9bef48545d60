// Packer fill decode checker

module jr_enc_pack_chk
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;
#(
    parameter int unsigned ShiftSteps = 8
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [   PackFillWidth-1:0] fill,
    input logic [     PayloadBits-1:0] fill_onehot,
    input logic [      ShiftSteps-1:0] shift_fine,
    input logic [      ShiftSteps-1:0] shift_coarse,
    input logic                        code_item,
    input logic [     ItemBitsMax-1:0] code_record,
    input logic [    ItemLenWidth-1:0] code_length,
    input logic                        code_keep,
    input logic                        advance,
    input logic                        take,
    input logic                        pack_valid,
    input logic                        pack_part,
    input logic                        pack_end_part,
    input logic                        pack_keep,
    input logic                        pack_last,
    input logic [ PackPartBitsMax-1:0] pack_record,
    input logic [PackPartLenWidth-1:0] pack_length,
    input logic [     PayloadBits-1:0] pack_completes,
    input logic                        word_pending,
    input logic                        word_complete
);

  localparam int unsigned ShiftStepWidth = $clog2(ShiftSteps);

  logic [WordOffsetWidth-1:0] offset;
  logic [    PayloadBits-1:0] completes_expected;
  logic                       word_reached;
  logic                       record_taken;
  logic                       record_loaded;

  // Whole record or item in the input register, and the parts taken of it
  logic [    ItemBitsMax-1:0] item_record_q;
  logic [   ItemLenWidth-1:0] item_length_q;
  logic                       item_kept_q;
  logic [ ItemPartsWidth-1:0] item_parts_q;
  logic [   ItemLenWidth-1:0] item_taken_q;
  logic [PackPartBitsMax-1:0] part_expected;
  logic [ ItemPartsWidth-1:0] item_parts_expected;

  assign offset = fill[WordOffsetWidth-1:0];
  assign word_reached = (32'(offset) + 32'(pack_length)) >= PayloadBits;

  always_comb begin
    for (int start = 0; start < PayloadBits; start++) begin
      completes_expected[start] = 32'(pack_length) >= (PayloadBits - start);
    end
  end

  // Fill stays below one part, so a pending word never holds a second one
  fill_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill) < PackPartBitsMax);

  // A part never exceeds the packer width, and nothing lies above its length
  part_width_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_valid |-> (32'(pack_length) <= PackPartBitsMax) && ((pack_record >> pack_length) == '0));

  // Decoded fill follows the count
  fill_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_onehot == (PayloadBits'(1) << offset));

  shift_select_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (shift_fine == (ShiftSteps'(1) << offset[ShiftStepWidth-1:0])) &&
      (shift_coarse == (ShiftSteps'(1) << offset[WordOffsetWidth-1:ShiftStepWidth])));

  // Completion marks follow the length of the held part
  completes_decode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_valid |-> pack_completes == completes_expected);

  word_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_valid && !word_pending |-> word_complete == word_reached);

  // A record completes a word from a partial fill
  word_complete_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pack_valid && !word_pending && word_complete && (offset != '0));

  // ---------------------------------------------------------------------------
  // Records whole at the packer

  assign record_loaded = advance && code_item;
  assign record_taken  = take && pack_valid && pack_part;

  // A kept record or item takes one step per 118 bits or part of them, and at least one
  always_comb begin
    item_parts_expected = ItemPartsWidth'(1);
    for (int unsigned part = 1; part < ItemPartsMax; part++) begin
      if (item_kept_q && (32'(item_length_q) > part * PackPartBitsMax)) begin
        item_parts_expected = ItemPartsWidth'(part + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_record_q <= '0;
      item_length_q <= '0;
      item_kept_q   <= 1'b0;
      item_parts_q  <= '0;
      item_taken_q  <= '0;
    end else if (record_loaded) begin
      item_record_q <= code_record;
      item_length_q <= code_length;
      item_kept_q   <= code_keep;
      item_parts_q  <= '0;
      item_taken_q  <= '0;
    end else if (record_taken) begin
      item_parts_q <= item_parts_q + 1'b1;
      item_taken_q <= item_taken_q + ItemLenWidth'(pack_length);
    end
  end

  assign part_expected = PackPartBitsMax'(item_record_q >> (32'(item_parts_q) * PackPartBitsMax));

  // The move decided a cycle ahead is the move of the packer's step
  advance_ahead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance == (!pack_valid || (take && pack_last && !pack_end_part)));

  // Each part is the next slice of its record or item
  part_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && pack_keep |-> (pack_record == part_expected) &&
      (item_parts_q < item_parts_expected));

  // A kept record or item takes its parts in order, the last one ending it
  record_parts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && pack_keep |->
      (pack_last == (item_parts_q + 1'b1 == item_parts_expected)) &&
      (!pack_last || (32'(item_taken_q) + 32'(pack_length) == 32'(item_length_q))));

  first_part_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_last |-> 32'(pack_length) == PackPartBitsMax);

  // A dropped record or item takes one step
  record_dropped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_keep |-> pack_last && !item_kept_q);

  // The code stages wait until the last part is taken, and nothing is taken in between
  record_whole_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pack_last |-> pack_valid && !advance && pack_part && pack_keep);

  second_part_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_last |=> pack_valid && pack_part);

  two_parts_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_taken && pack_keep && !pack_last);

  two_parts_partial_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_last && (offset != '0) && (32'(offset) + PackPartBitsMax >= 2 * PayloadBits));

  second_part_word_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && pack_last && (item_parts_q == ItemPartsWidth'(1)) && word_reached);

  long_record_dropped_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_keep && (32'(item_length_q) > PackPartBitsMax));

  many_parts_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && pack_keep && pack_last && (item_parts_q >= ItemPartsWidth'(2)));

endmodule

bind jr_enc_pack jr_enc_pack_chk #(
    .ShiftSteps(ShiftSteps)
) u_jr_enc_pack_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fill          (fill_q),
    .fill_onehot   (fill_onehot_q),
    .shift_fine    (shift_fine_q),
    .shift_coarse  (shift_coarse_q),
    .code_item     (cap_item),
    .code_record   (code_pack_record_i),
    .code_length   (code_pack_length_i),
    .code_keep     (cap_keep),
    .advance       (advance),
    .take          (take),
    .pack_valid    (pack_valid_q),
    .pack_part     (pack_part_q),
    .pack_end_part (pack_end_part_q),
    .pack_keep     (pack_keep_q),
    .pack_last     (pack_last_q),
    .pack_record   (pack_record_q),
    .pack_length   (pack_length_q),
    .pack_completes(pack_completes_q),
    .word_pending  (word_pending),
    .word_complete (word_complete_q)
);
