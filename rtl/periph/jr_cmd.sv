// Command decoder

module jr_cmd
  import jr_pkg::*;
(
    input  logic                       clk_480_i,
    input  logic                       rst_480_ni,
    input  logic                       cmd_i,
    input  logic                       bx_valid_i,
    input  logic      [PhaseWidth-1:0] bx_phase_i,
    output cmd_trig_t                  cmd_trig_trigger_o,
    output logic                       cmd_trig_read_valid_o,
    output logic      [  TagWidth-1:0] cmd_trig_read_tag_o,
    output logic                       cmd_trig_bcr_o,
    output reg_req_t                   cmd_cfg_reg_o,
    output logic                       cmd_cal_valid_o,
    output logic      [           1:0] cmd_cal_mode_o,
    output logic                       cmd_cfg_locked_o,
    output logic                       cmd_cfg_bad_frame_o,
    output logic                       cmd_cfg_lock_loss_o
);

  logic        sampler_frame_bit_valid;
  logic        sampler_frame_bit;
  logic        frame_locked;
  logic        frame_decode_valid;
  logic [15:0] frame_decode_frame;
  logic        decode_frame_lock_loss;

  // Sample and pick the bit phase
  jr_cmd_sampler u_sampler (
      .clk_i                    (clk_480_i),
      .rst_ni                   (rst_480_ni),
      .cmd_i                    (cmd_i),
      .frame_sampler_locked_i   (frame_locked),
      .sampler_frame_bit_valid_o(sampler_frame_bit_valid),
      .sampler_frame_bit_o      (sampler_frame_bit)
  );

  // Find and keep frame lock
  jr_cmd_framer u_framer (
      .clk_i                    (clk_480_i),
      .rst_ni                   (rst_480_ni),
      .sampler_frame_bit_valid_i(sampler_frame_bit_valid),
      .sampler_frame_bit_i      (sampler_frame_bit),
      .decode_frame_lock_loss_i (decode_frame_lock_loss),
      .frame_locked_o           (frame_locked),
      .frame_decode_valid_o     (frame_decode_valid),
      .frame_decode_frame_o     (frame_decode_frame)
  );

  // Decode symbols and commands
  jr_cmd_decode u_decode (
      .clk_i                   (clk_480_i),
      .rst_ni                  (rst_480_ni),
      .bx_valid_i              (bx_valid_i),
      .bx_phase_i              (bx_phase_i),
      .frame_decode_valid_i    (frame_decode_valid),
      .frame_decode_frame_i    (frame_decode_frame),
      .decode_frame_lock_loss_o(decode_frame_lock_loss),
      .decode_bad_frame_o      (cmd_cfg_bad_frame_o),
      .decode_trigger_o        (cmd_trig_trigger_o),
      .decode_read_valid_o     (cmd_trig_read_valid_o),
      .decode_read_tag_o       (cmd_trig_read_tag_o),
      .decode_bcr_o            (cmd_trig_bcr_o),
      .decode_reg_o            (cmd_cfg_reg_o),
      .decode_cal_valid_o      (cmd_cal_valid_o),
      .decode_cal_mode_o       (cmd_cal_mode_o)
  );

  assign cmd_cfg_locked_o = frame_locked;
  assign cmd_cfg_lock_loss_o = decode_frame_lock_loss;

endmodule
