// Command decoder checker

module jr_cmd_chk
  import jr_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [PhaseWidth-1:0] bx_phase_i,
    input logic                  trigger_valid_i,
    input logic [           3:0] trigger_pattern_i,
    input logic                  read_valid_i,
    input logic                  bcr_i,
    input logic                  reg_write_i,
    input logic                  reg_read_i,
    input logic                  cal_valid_i,
    input logic                  bad_frame_i,
    input logic                  lock_loss_i,
    input logic                  locked_i,
    input logic                  bit_valid_i,
    input logic                  pick_move_i,
    input logic                  frame_valid_i
);

  localparam logic [PhaseWidth-1:0] ReleasePhase = PhaseWidth'(10);

  logic [5:0] commands;

  assign commands = {trigger_valid_i, read_valid_i, bcr_i, reg_write_i, reg_read_i, cal_valid_i};

  // Commands leave one at a time, in the release phase
  one_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(commands));

  release_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commands != '0) |-> (bx_phase_i == ReleasePhase));

  command_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commands != '0) |=> (commands == '0));

  // A trigger frame names at least one position
  trigger_pattern_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trigger_valid_i |-> (trigger_pattern_i != '0));

  // Lock is lost only on a bad frame
  lock_loss_bad_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_loss_i |-> bad_frame_i);

  // Bits are two to four cycles apart, and three apart away from a move of the pick
  bit_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bit_valid_i |=> !bit_valid_i);

  bit_gap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bit_valid_i |=> ##[1:3] bit_valid_i);

  sequence bit_away_from_move_s;
    bit_valid_i && !$past(
        pick_move_i
    ) && !pick_move_i ##1 !pick_move_i;
  endsequence

  bit_period_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bit_away_from_move_s |-> !bit_valid_i ##1 !bit_valid_i ##1 bit_valid_i);

  // Frames pass only while locked
  frame_locked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_valid_i |-> $past(locked_i));

endmodule

bind jr_cmd jr_cmd_chk u_jr_cmd_chk (
    .clk_i            (clk_480_i),
    .rst_ni           (rst_480_ni),
    .bx_phase_i       (bx_phase_i),
    .trigger_valid_i  (cmd_trig_trigger_o.valid),
    .trigger_pattern_i(cmd_trig_trigger_o.pattern),
    .read_valid_i     (cmd_trig_read_valid_o),
    .bcr_i            (cmd_trig_bcr_o),
    .reg_write_i      (cmd_cfg_reg_o.write),
    .reg_read_i       (cmd_cfg_reg_o.read),
    .cal_valid_i      (cmd_cal_valid_o),
    .bad_frame_i      (cmd_cfg_bad_frame_o),
    .lock_loss_i      (cmd_cfg_lock_loss_o),
    .locked_i         (cmd_cfg_locked_o),
    .bit_valid_i      (sampler_frame_bit_valid),
    .pick_move_i      (u_sampler.pick_enable),
    .frame_valid_i    (frame_decode_valid)
);
