// Output unit

module jr_out
  import jr_pkg::*;
(
    input  logic                                      clk_480_i,
    input  logic                                      rst_ni,
    input  periph_cfg_t                               cfg_i,
    input  logic                                      enc_out_valid_i,
    input  block_t                                    enc_out_block_i,
    output logic                                      out_enc_ready_o,
    output logic                                      out_evb_busy_o,
    output logic                                      out_cfg_busy_o,
    output logic                                      busy_o,
    input  logic                                      cfg_out_svc_valid_i,
    input  svc_word_t                                 cfg_out_svc_i,
    output logic                                      out_cfg_svc_ready_o,
    input  logic                                      mon_out_svc_valid_i,
    input  svc_word_t                                 mon_out_svc_i,
    output logic                                      out_mon_svc_ready_o,
    output logic        [NumLanes-1:0][LaneWidth-1:0] lane_data_o
);

  localparam int unsigned QueueDepth = 128;
  localparam int unsigned LevelWidth = $clog2(QueueDepth + 1);
  localparam int unsigned LaneFifoDepth = 2;
  localparam int unsigned OffsetWidth = $clog2(LaneWidth);
  localparam int unsigned HoldWidth = $clog2(BlockBits);
  localparam logic [HoldWidth-1:0] BlockStep = HoldWidth'(BlockBits);
  localparam logic [HoldWidth-1:0] ByteStep = HoldWidth'(LaneWidth);

  logic                                                  sched_queue_pop;
  block_t                                                queue_sched_block;
  logic   [ LevelWidth-1:0]                              queue_sched_level;
  logic                                                  queue_busy;

  logic   [   NumLanes-1:0]                              sched_scram_valid;
  logic                                                  sched_scram_active;
  logic                                                  sched_scram_ctrl;
  logic   [PayloadBits-1:0]                              sched_scram_payload;

  logic   [   NumLanes-1:0]                              scram_fifo_valid;
  logic   [   NumLanes-1:0][              BlockBits-1:0] scram_fifo_block;
  logic   [   NumLanes-1:0]                              lane_fifo_unused_ready;
  logic   [   NumLanes-1:0]                              fifo_gear_valid;
  logic   [   NumLanes-1:0][              BlockBits-1:0] fifo_gear_block;

  logic   [   NumLanes-1:0][$clog2(LaneFifoDepth+1)-1:0] lane_fifo_unused_count;
  logic                                                  gear_started_q;
  logic                                                  gear_take;
  logic   [  HoldWidth-1:0]                              gear_held_q;
  logic   [  HoldWidth-1:0]                              gear_held_d;
  logic                                                  cfg_unused_fields;

  // Block queue and busy
  jr_out_queue u_queue (
      .clk_i              (clk_480_i),
      .rst_ni             (rst_ni),
      .busy_high_i        (cfg_i.busy_high),
      .busy_low_i         (cfg_i.busy_low),
      .enc_queue_valid_i  (enc_out_valid_i),
      .queue_enc_ready_o  (out_enc_ready_o),
      .enc_queue_block_i  (enc_out_block_i),
      .sched_queue_pop_i  (sched_queue_pop),
      .queue_sched_block_o(queue_sched_block),
      .queue_level_o      (queue_sched_level),
      .queue_busy_o       (queue_busy)
  );

  assign busy_o = queue_busy;
  assign out_evb_busy_o = queue_busy;
  assign out_cfg_busy_o = queue_busy;

  // Slot scheduler
  jr_out_sched #(
      .LevelWidth(LevelWidth)
  ) u_sched (
      .clk_i                    (clk_480_i),
      .rst_ni                   (rst_ni),
      .cfg_sched_lanes_i        (cfg_i.lanes),
      .cfg_sched_service_ratio_i(cfg_i.service_ratio),
      .cfg_sched_align_period_i (cfg_i.align_period),
      .queue_sched_level_i      (queue_sched_level),
      .sched_queue_pop_o        (sched_queue_pop),
      .queue_sched_block_i      (queue_sched_block),
      .cfg_out_svc_valid_i      (cfg_out_svc_valid_i),
      .cfg_out_svc_i            (cfg_out_svc_i),
      .out_cfg_svc_ready_o      (out_cfg_svc_ready_o),
      .mon_out_svc_valid_i      (mon_out_svc_valid_i),
      .mon_out_svc_i            (mon_out_svc_i),
      .out_mon_svc_ready_o      (out_mon_svc_ready_o),
      .gear_sched_take_i        (gear_take),
      .sched_scram_valid_o      (sched_scram_valid),
      .sched_scram_active_o     (sched_scram_active),
      .sched_scram_ctrl_o       (sched_scram_ctrl),
      .sched_scram_payload_o    (sched_scram_payload)
  );

  // Start the gearboxes once every lane holds the first stripe
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_started_q <= 1'b0;
    end else if (&fifo_gear_valid) begin
      gear_started_q <= 1'b1;
    end
  end

  // Take a stripe whenever fewer than eight bits are held
  assign gear_take   = gear_started_q && (gear_held_q < ByteStep);
  assign gear_held_d = gear_take ? gear_held_q + BlockStep - ByteStep : gear_held_q - ByteStep;

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_held_q <= '0;
    end else if (gear_started_q) begin
      gear_held_q <= gear_held_d;
    end
  end

  // Lanes
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    jr_out_scrambler u_scrambler (
        .clk_i                (clk_480_i),
        .rst_ni               (rst_ni),
        .sched_scram_valid_i  (sched_scram_valid[lane]),
        .sched_scram_active_i (sched_scram_active),
        .sched_scram_ctrl_i   (sched_scram_ctrl),
        .sched_scram_payload_i(sched_scram_payload),
        .scram_lane_valid_o   (scram_fifo_valid[lane]),
        .scram_lane_block_o   (scram_fifo_block[lane])
    );

    jr_fifo #(
        .Width(BlockBits),
        .Depth(LaneFifoDepth)
    ) u_lane_fifo (
        .clk_i       (clk_480_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(scram_fifo_valid[lane]),
        .push_ready_o(lane_fifo_unused_ready[lane]),
        .push_data_i (scram_fifo_block[lane]),
        .pop_valid_o (fifo_gear_valid[lane]),
        .pop_ready_i (gear_take),
        .pop_data_o  (fifo_gear_block[lane]),
        .count_o     (lane_fifo_unused_count[lane])
    );

    jr_out_gearbox u_gearbox (
        .clk_i             (clk_480_i),
        .rst_ni            (rst_ni),
        .gear_advance_i    (gear_started_q),
        .gear_take_i       (gear_take),
        .gear_offset_i     (gear_held_q[OffsetWidth-1:0]),
        .lane_gear_block_i (fifo_gear_block[lane]),
        .gear_serdes_data_o(lane_data_o[lane])
    );
  end

  // Fields of the register set that other units use
  assign cfg_unused_fields = ^{
    cfg_i.latency,
    cfg_i.tot_mode,
    cfg_i.tot_knee,
    cfg_i.toa_enable,
    cfg_i.window_phase,
    cfg_i.size_cap,
    cfg_i.tag_timeout,
    cfg_i.tot_suppress,
    cfg_i.cluster,
    cfg_i.mon_enable,
    cfg_i.hitor_mask,
    cfg_i.cal_delay,
    cfg_i.cal_phase,
    cfg_i.cal_width,
    cfg_i.cal_amp,
    cfg_i.stream_enable,
    cfg_i.frame_code
  };

endmodule
