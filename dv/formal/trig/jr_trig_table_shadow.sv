// Tag ownership shadow and properties of the table proofs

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
    output logic        [    NumTags-1:0] busy_o
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  logic scan_ok;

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
  assign scan_ok = (!push_valid_i || push_i.owner || (phase_i == LastPhase))
      && (!age_valid_i || ((phase_i >= PhaseWidth'(1)) && (phase_i <= PhaseWidth'(8))))
      && (!expired_valid_i || ((phase_i >= PhaseWidth'(2)) && (phase_i <= PhaseWidth'(9))));

  // ---------------------------------------------------------------------------
  // Environment

  // The event builder frees a tag only at the end of an owner read that the table pushed; the
  // queue and the event builder may take any time, or none, to get there
  free_owner_m :
  assume property (@(posedge clk_480_i) !free_valid_i || (rst_ni && owner_out_o[free_tag_i]));

  // ---------------------------------------------------------------------------
  // Properties

  // A tag is never given to a second trigger or frame while pending or reading
  accept_free_f :
  assert property (@(posedge clk_480_i) !rst_ni || ((accept_i & held_o) == '0));

  // A tag leaves pending or reading only when its owner read ends
  held_state_f :
  assert property (@(posedge clk_480_i) !rst_ni || (busy_o == held_o));

  // A tag gets a second owner read only after the first has ended
  owner_push_once_f :
  assert property (@(posedge clk_480_i) !rst_ni || ((owner_pushed_o & owner_out_o) == '0));

  // A tag is in reading exactly while its one owner read is on its way or at the event builder
  owner_reading_f :
  assert property (@(posedge clk_480_i) !rst_ni || (reading_o == (owner_out_o | owner_pushed_o)));

  // Invariant that makes the proof inductive
  scan_ok_f :
  assert property (@(posedge clk_480_i) !rst_ni || scan_ok);

endmodule
