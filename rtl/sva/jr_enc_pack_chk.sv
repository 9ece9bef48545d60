// Packer fill decode checker

module jr_enc_pack_chk
  import jr_pkg::*;
  import jr_evb_pkg::*;
#(
    parameter int unsigned ShiftSteps = 8
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic           [   PackFillWidth-1:0] fill,
    input logic           [     PayloadBits-1:0] fill_onehot,
    input logic           [      ShiftSteps-1:0] shift_fine,
    input logic           [      ShiftSteps-1:0] shift_coarse,
    input logic                                  code_valid,
    input evb_item_kind_e                        code_kind,
    input logic           [   RecordBitsMax-1:0] code_record,
    input logic           [  RecordLenWidth-1:0] code_length,
    input logic                                  code_keep,
    input logic                                  advance,
    input logic                                  take,
    input logic                                  pack_valid,
    input evb_item_kind_e                        pack_kind,
    input logic                                  pack_keep,
    input logic                                  pack_last,
    input logic           [ PackPartBitsMax-1:0] pack_record,
    input logic           [PackPartLenWidth-1:0] pack_length,
    input logic           [     PayloadBits-1:0] pack_completes,
    input logic                                  word_pending,
    input logic                                  word_complete
);

  localparam int unsigned ShiftStepWidth = $clog2(ShiftSteps);
  localparam int unsigned RestBits = RecordBitsMax - PackPartBitsMax;

  logic [WordOffsetWidth-1:0] offset;
  logic [    PayloadBits-1:0] completes_expected;
  logic                       word_reached;
  logic                       record_taken;
  logic                       record_loaded;

  // Whole record in the input register, and the parts taken of it
  logic [  RecordBitsMax-1:0] item_record_q;
  logic [ RecordLenWidth-1:0] item_length_q;
  logic                       item_kept_q;
  logic [                1:0] item_parts_q;
  logic [ RecordLenWidth-1:0] item_taken_q;
  logic [PackPartBitsMax-1:0] part_expected;
  logic                       item_two_parts;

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

  assign record_loaded  = advance && code_valid && (code_kind == ITEM_RECORD);
  assign record_taken   = take && pack_valid && (pack_kind == ITEM_RECORD);
  assign item_two_parts = item_kept_q && (32'(item_length_q) > PackPartBitsMax);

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
      item_taken_q <= item_taken_q + RecordLenWidth'(pack_length);
    end
  end

  assign part_expected = (item_parts_q == '0) ? item_record_q[PackPartBitsMax-1:0] :
      PackPartBitsMax'(item_record_q[PackPartBitsMax+:RestBits]);

  // Each part is the next slice of its record: the first part bits, then the rest
  part_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && pack_keep |-> (pack_record == part_expected) && (item_parts_q < 2'd2));

  // A kept record takes one step, or two steps when it is longer than a part
  record_parts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && pack_keep |->
      (pack_last == (item_parts_q == (item_two_parts ? 2'd1 : 2'd0))) &&
      (!pack_last || (32'(item_taken_q) + 32'(pack_length) == 32'(item_length_q))));

  first_part_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_last |-> 32'(pack_length) == PackPartBitsMax);

  // A dropped record takes one step
  record_dropped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_keep |-> pack_last && !item_kept_q);

  // The code stages wait until the last part is taken, and nothing is taken in between
  record_whole_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pack_last |-> pack_valid && !advance && (pack_kind == ITEM_RECORD) && pack_keep);

  second_part_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_last |=> pack_valid && pack_last && (pack_kind == ITEM_RECORD));

  two_parts_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_taken && pack_keep && !pack_last);

  two_parts_partial_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_last && (offset != '0) && (32'(offset) + PackPartBitsMax >= 2 * PayloadBits));

  second_part_word_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && pack_last && (item_parts_q == 2'd1) && word_reached);

  long_record_dropped_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_taken && !pack_keep && (32'(item_length_q) > PackPartBitsMax));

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
    .code_valid    (code_pack_valid_i),
    .code_kind     (code_pack_kind_i),
    .code_record   (code_pack_record_i),
    .code_length   (code_pack_length_i),
    .code_keep     (cap_keep),
    .advance       (advance),
    .take          (take),
    .pack_valid    (pack_valid_q),
    .pack_kind     (pack_kind_q),
    .pack_keep     (pack_keep_q),
    .pack_last     (pack_last_q),
    .pack_record   (pack_record_q),
    .pack_length   (pack_length_q),
    .pack_completes(pack_completes_q),
    .word_pending  (word_pending),
    .word_complete (word_complete_q)
);
