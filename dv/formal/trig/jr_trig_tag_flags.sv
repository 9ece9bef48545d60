// Per-tag flags of the trigger proofs

module jr_trig_tag_flags
  import jr_pkg::*;
(
    input  logic                clk_480_i,
    input  logic                rst_ni,
    input  logic [ NumTags-1:0] set_i,
    input  logic                free_valid_i,
    input  logic [TagWidth-1:0] free_tag_i,
    output logic [ NumTags-1:0] flags_o
);

  logic [NumTags-1:0] flags_q;

  // Set a tag's flag, and clear it when the event builder frees the tag
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        if (set_i[tag]) begin
          flags_q[tag] <= 1'b1;
        end else if (free_valid_i && (free_tag_i == TagWidth'(tag))) begin
          flags_q[tag] <= 1'b0;
        end
      end
    end
  end

  assign flags_o = flags_q;

endmodule
