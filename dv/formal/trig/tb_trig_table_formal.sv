// Tag table formal harness

module tb_trig_table_formal
  import jr_pkg::*;
  import jr_trig_pkg::*;
(
    input logic                    clk_480_i,
    input logic                    reset_i,
    input logic [BcCountWidth-1:0] bc_count_i,
    input logic [            15:0] tag_timeout_i,
    input logic                    matrix_in_reset_i,
    input logic                    trig_valid_i,
    input logic [             3:0] trig_pattern_i,
    input logic [             3:0] trig_base_i,
    input logic                    read_valid_i,
    input logic [    TagWidth-1:0] read_tag_i,
    input logic                    other_full_i,
    input logic                    bcid_valid_i,
    input logic [    TagWidth-1:0] bcid_tag_i,
    input logic [   BcidWidth-1:0] bcid_i,
    input logic                    bcid_matrix_reset_i,
    input logic [    TagWidth-1:0] lookup_tag_i,
    input logic                    free_valid_i,
    input logic [    TagWidth-1:0] free_tag_i
);

  localparam logic [PhaseWidth-1:0] CommandPhase = PhaseWidth'(10);

  logic                                rst_ni;
  logic           [    PhaseWidth-1:0] phase;
  cmd_trig_t                           trigger;
  logic                                push_valid;
  read_entry_t                         push;
  logic                                positions_valid;
  trig_position_t [FramePositions-1:0] positions;
  logic           [  BcCountWidth-1:0] start;
  logic           [     BcidWidth-1:0] bcid;
  logic                                matrix_reset;
  logic           [               2:0] accepted_count;
  logic           [               2:0] refused_count;
  logic                                timeout_event;
  logic                                read_unknown;
  logic                                read_dropped;
  logic           [        TagWidth:0] tags_pending;

  logic           [       NumTags-1:0] accept;
  logic                                copies_ok;

  // Reset for the first cycle and from the input, and phases from an arbitrary start
  jr_trig_formal_clock u_clock (
      .clk_480_i(clk_480_i),
      .reset_i  (reset_i),
      .started_o(),
      .rst_no   (rst_ni),
      .phase_o  (phase)
  );

  // ---------------------------------------------------------------------------
  // Environment

  // Decoded commands arrive in their release phase, one per BC, and not in reset
  command_phase_m :
  assume property (@(posedge clk_480_i) !(trig_valid_i || read_valid_i)
      || ((phase == CommandPhase) && rst_ni && !(trig_valid_i && read_valid_i)));

  assign trigger = '{valid: trig_valid_i, pattern: trig_pattern_i, tag_base: trig_base_i};

  // ---------------------------------------------------------------------------
  // Table under test

  jr_trig_table u_table (
      .clk_i                        (clk_480_i),
      .rst_ni                       (rst_ni),
      .bx_valid_i                   (1'b1),
      .bx_phase_i                   (phase),
      .bcast_table_bc_count_i       (bc_count_i),
      .cfg_table_tag_timeout_i      (tag_timeout_i),
      .matrix_in_reset_i            (matrix_in_reset_i),
      .cmd_table_trigger_i          (trigger),
      .bcast_table_stream_bcs_i     ('0),
      .stream_table_take_i          ('0),
      .stream_table_start_valid_i   (1'b0),
      .stream_table_refresh_valid_i (1'b0),
      .stream_table_read_valid_i    (1'b0),
      .stream_table_tag_i           ('0),
      .stream_table_frame_code_i    ('0),
      .table_stream_free_o          (),
      .cmd_table_read_valid_i       (read_valid_i),
      .cmd_table_read_tag_i         (read_tag_i),
      .queue_table_other_full_i     (other_full_i),
      .table_queue_push_valid_o     (push_valid),
      .table_queue_push_o           (push),
      .table_bcast_positions_valid_o(positions_valid),
      .table_bcast_positions_o      (positions),
      .bcast_table_bcid_valid_i     (bcid_valid_i),
      .bcast_table_bcid_write_i     (1'b1),
      .bcast_table_bcid_tag_i       (bcid_tag_i),
      .bcast_table_bcid_i           (bcid_i),
      .bcast_table_first_ts_i       ('0),
      .bcast_table_matrix_reset_i   (bcid_matrix_reset_i),
      .queue_table_lookup_tag_i     (lookup_tag_i),
      .table_queue_start_o          (start),
      .table_queue_bcid_o           (bcid),
      .table_queue_matrix_reset_o   (matrix_reset),
      .table_queue_stream_o         (),
      .table_queue_frame_code_o     (),
      .table_queue_first_ts_o       (),
      .evb_trig_tag_free_valid_i    (free_valid_i),
      .evb_trig_tag_free_tag_i      (free_tag_i),
      .table_cfg_accepted_o         (accepted_count),
      .table_cfg_refused_o          (refused_count),
      .table_cfg_ignored_o          (),
      .table_cfg_timeout_o          (timeout_event),
      .table_cfg_read_unknown_o     (read_unknown),
      .table_cfg_read_dropped_o     (read_dropped),
      .table_cfg_tags_pending_o     (tags_pending)
  );

  // ---------------------------------------------------------------------------
  // Shadow of tag ownership from the ports, and the table properties

  assign accept = u_table.accept;

  jr_trig_table_shadow u_shadow (
      .clk_480_i      (clk_480_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase),
      .accept_i       (accept),
      .push_valid_i   (push_valid),
      .push_i         (push),
      .free_valid_i   (free_valid_i),
      .free_tag_i     (free_tag_i),
      .state_i        (u_table.state_flat),
      .age_valid_i    (u_table.age_valid_q),
      .expired_valid_i(u_table.expired_valid_q),
      .owner_pushed_o (),
      .held_o         (),
      .owner_out_o    (),
      .reading_o      (),
      .busy_o         ()
  );

  // Triplicated copies agree
  assign copies_ok = (u_table.u_state.u_copy_a.value_q == u_table.u_state.u_copy_b.value_q)
      && (u_table.u_state.u_copy_b.value_q == u_table.u_state.u_copy_c.value_q);

  // ---------------------------------------------------------------------------
  // Properties

  // Invariant that makes the proof inductive
  copies_ok_f :
  assert property (@(posedge clk_480_i) !rst_ni || copies_ok);

endmodule
