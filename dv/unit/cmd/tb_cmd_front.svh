// BC timer and command decoder of the control unit testbenches

logic                  bx_valid;
logic [PhaseWidth-1:0] bx_phase;
logic                  bx_start;
logic [   TsWidth-1:0] bx_ts;
cmd_trig_t             trigger;
logic                  read_valid;
logic [  TagWidth-1:0] read_tag;
logic                  bcr;
reg_req_t              reg_request;
logic                  cal_valid;
logic [           1:0] cal_mode;
logic                  locked;
logic                  bad_frame;
logic                  lock_loss;

jr_bx_timer u_bx_timer (
    .clk_bx_i  (clk_bx),
    .clk_480_i (clk_480),
    .rst_480_ni(rst_n),
    .bx_valid_o(bx_valid),
    .bx_phase_o(bx_phase),
    .bx_start_o(bx_start),
    .bx_ts_o   (bx_ts)
);

jr_cmd u_cmd (
    .clk_480_i            (clk_480),
    .rst_480_ni           (rst_n),
    .cmd_i                (cmd_line),
    .bx_valid_i           (bx_valid),
    .bx_phase_i           (bx_phase),
    .cmd_trig_trigger_o   (trigger),
    .cmd_trig_read_valid_o(read_valid),
    .cmd_trig_read_tag_o  (read_tag),
    .cmd_trig_bcr_o       (bcr),
    .cmd_cfg_reg_o        (reg_request),
    .cmd_cal_valid_o      (cal_valid),
    .cmd_cal_mode_o       (cal_mode),
    .cmd_cfg_locked_o     (locked),
    .cmd_cfg_bad_frame_o  (bad_frame),
    .cmd_cfg_lock_loss_o  (lock_loss)
);
