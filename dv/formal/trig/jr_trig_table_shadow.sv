// Tag ownership shadow of the table proofs

module jr_trig_table_shadow
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input  logic                          clk_480_i,
    input  logic                          rst_ni,
    input  logic        [ PhaseWidth-1:0] phase_i,
    input  logic        [    NumTags-1:0] accept_i,
    input  logic                          push_valid_i,
    input  read_entry_t                   push_i,
    input  logic                          free_valid_i,
    input  logic        [   TagWidth-1:0] free_tag_i,
    input  logic        [NumTags-1:0][1:0] state_i,
    input  logic                          age_valid_i,
    input  logic                          expired_valid_i,
    output logic        [    NumTags-1:0] owner_pushed_o,
    output logic        [    NumTags-1:0] held_o,
    output logic        [    NumTags-1:0] owner_out_o,
    output logic        [    NumTags-1:0] reading_o,
    output logic        [    NumTags-1:0] busy_o,
    output logic                          scan_ok_o
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  assign owner_pushed_o = (push_valid_i && push_i.owner) ? (NumTags'(1) << push_i.tag) : '0;

  // Tags issued to a trigger or a frame, and owner reads pushed, until the owner read ends
  jr_trig_tag_flags u_held (
      .clk_480_i   (clk_480_i),
      .rst_ni      (rst_ni),
      .set_i       (accept_i),
      .free_valid_i(free_valid_i),
      .free_tag_i  (free_tag_i),
      .flags_o     (held_o)
  );

  jr_trig_tag_flags u_owner_out (
      .clk_480_i   (clk_480_i),
      .rst_ni      (rst_ni),
      .set_i       (owner_pushed_o),
      .free_valid_i(free_valid_i),
      .free_tag_i  (free_tag_i),
      .flags_o     (owner_out_o)
  );

  jr_trig_tag_states u_states (
      .state_i  (state_i),
      .reading_o(reading_o),
      .busy_o   (busy_o)
  );

  // Timeout scan stages run in their own phases, away from the command phase, and only a read
  // decoded in that phase pushes a non-owner entry
  assign scan_ok_o = (!push_valid_i || push_i.owner || (phase_i == LastPhase))
      && (!age_valid_i || ((phase_i >= PhaseWidth'(1)) && (phase_i <= PhaseWidth'(8))))
      && (!expired_valid_i || ((phase_i >= PhaseWidth'(2)) && (phase_i <= PhaseWidth'(9))));

endmodule
