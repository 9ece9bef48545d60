// Tag states of the trigger proofs

module jr_trig_tag_states
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input  logic [NumTags-1:0][1:0] state_i,
    output logic [NumTags-1:0]      reading_o,
    output logic [NumTags-1:0]      busy_o
);

  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      reading_o[tag] = (tag_state_e'(state_i[tag]) == TAG_READING);
      busy_o[tag]    = (tag_state_e'(state_i[tag]) != TAG_FREE);
    end
  end

endmodule
