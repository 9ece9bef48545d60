// Packer fill decode checker

module jr_enc_pack_chk
  import jr_pkg::*;
  import jr_evb_pkg::*;
#(
    parameter int unsigned ShiftSteps = 8
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [ PackFillWidth-1:0] fill,
    input logic [   PayloadBits-1:0] fill_onehot,
    input logic [    ShiftSteps-1:0] shift_fine,
    input logic [    ShiftSteps-1:0] shift_coarse,
    input logic                      pack_valid,
    input logic [RecordLenWidth-1:0] pack_length,
    input logic [   PayloadBits-1:0] pack_completes,
    input logic                      word_pending,
    input logic                      word_complete
);

  localparam int unsigned ShiftStepWidth = $clog2(ShiftSteps);

  logic [WordOffsetWidth-1:0] offset;
  logic [    PayloadBits-1:0] completes_expected;
  logic                       word_reached;

  assign offset = fill[WordOffsetWidth-1:0];
  assign word_reached = (32'(offset) + 32'(pack_length)) >= PayloadBits;

  always_comb begin
    for (int start = 0; start < PayloadBits; start++) begin
      completes_expected[start] = 32'(pack_length) >= (PayloadBits - start);
    end
  end

  // Fill stays below one record, so a pending word never holds a second one
  fill_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill) < RecordBitsMax);

  // Decoded fill follows the count
  fill_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_onehot == (PayloadBits'(1) << offset));

  shift_select_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (shift_fine == (ShiftSteps'(1) << offset[ShiftStepWidth-1:0])) &&
      (shift_coarse == (ShiftSteps'(1) << offset[WordOffsetWidth-1:ShiftStepWidth])));

  // Completion marks follow the held record length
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
    .pack_valid    (pack_valid_q),
    .pack_length   (pack_length_q),
    .pack_completes(pack_completes_q),
    .word_pending  (word_pending),
    .word_complete (word_complete_q)
);
