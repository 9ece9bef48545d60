// Output unit checker

module jr_out_chk
  import jr_pkg::*;
#(
    parameter int unsigned LevelWidth = 8,
    parameter int unsigned HoldWidth = 7,
    localparam int unsigned WindowBits = BlockBits + LaneWidth - 1,
    localparam int unsigned HoldBits = WindowBits - LaneWidth,
    localparam int unsigned QueueAddressWidth = $clog2(128)
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic      [                  7:0]                busy_high,
    input logic      [                  7:0]                busy_low,
    input logic                                             enc_out_valid_i,
    input block_t                                           enc_out_block_i,
    input logic                                             out_enc_ready_o,
    input logic                                             busy_o,
    input logic                                             cfg_out_svc_valid_i,
    input svc_word_t                                        cfg_out_svc_i,
    input logic                                             out_cfg_svc_ready_o,
    input logic                                             mon_out_svc_valid_i,
    input svc_kind_e                                        mon_out_svc_kind,
    input logic      [    MonIndexWidth-1:0]                mon_out_svc_index,
    input logic                                             out_mon_svc_ready_o,
    input logic      [         NumLanes-1:0][LaneWidth-1:0] lane_data_o,
    input logic      [       LevelWidth-1:0]                queue_level,
    input logic                                             queue_pop,
    input logic      [         NumLanes-1:0]                scram_valid,
    input logic      [         NumLanes-1:0]                fifo_push_valid,
    input logic      [         NumLanes-1:0]                fifo_push_ready,
    input logic      [         NumLanes-1:0]                fifo_pop_valid,
    input logic                                             gear_started,
    input logic                                             gear_take,
    input logic      [        HoldWidth-1:0]                gear_held,
    input logic      [         NumLanes-1:0][ HoldBits-1:0] gear_hold_bits,
    input logic      [                  1:0]                stripe_credits,
    input logic                                             ram_write_enable,
    input logic      [QueueAddressWidth-1:0]                ram_write_address,
    input logic                                             ram_read_enable,
    input logic      [QueueAddressWidth-1:0]                ram_read_address
);

  localparam logic [LevelWidth-1:0] QueueDepth = LevelWidth'(128);

  logic enc_push;

  assign enc_push = enc_out_valid_i && out_enc_ready_o;

  // Producer side handshakes
  enc_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_out_valid_i && !out_enc_ready_o |=> enc_out_valid_i && $stable(
      enc_out_block_i
  ));

  cfg_svc_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_out_svc_valid_i && !out_cfg_svc_ready_o |=> cfg_out_svc_valid_i
      && $stable(
      cfg_out_svc_i
  ));

  // The monitor refreshes the value of a waiting word, so only kind and index must hold
  mon_svc_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mon_out_svc_valid_i && !out_mon_svc_ready_o |=> mon_out_svc_valid_i
      && $stable(
      mon_out_svc_kind
  ) && $stable(
      mon_out_svc_index
  ));

  // Service words, register reads first
  cfg_ready_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_cfg_svc_ready_o |-> cfg_out_svc_valid_i);

  mon_ready_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_mon_svc_ready_o |-> mon_out_svc_valid_i && !cfg_out_svc_valid_i);

  one_service_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(out_cfg_svc_ready_o && out_mon_svc_ready_o));

  // Block queue
  level_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_level <= QueueDepth);

  push_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_push |-> queue_level < QueueDepth);

  pop_nonempty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_pop |-> queue_level != '0);

  level_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> queue_level == $past(
      queue_level
  ) + LevelWidth'($past(
      enc_push
  )) - LevelWidth'($past(
      queue_pop
  )));

  // The register-file tiles of the payload RAM leave a read of the word being
  // written in the same cycle undefined, so the queue must never ask for one
  ram_read_write_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ram_write_enable && ram_read_enable && ram_write_address == ram_read_address));

  // Busy watermarks
  busy_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_level >= busy_high |=> busy_o);

  busy_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_level < busy_high && queue_level <= busy_low |=> !busy_o);

  busy_keep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_level < busy_high && queue_level > busy_low |=> $stable(
      busy_o
  ));

  // Lane pipeline
  lane_fifo_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fifo_push_valid & ~fifo_push_ready) == '0);

  credit_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stripe_credits <= 2'd2);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    scrambler_spacing_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        scram_valid[lane] |=> !scram_valid[lane]);

    hold_clean_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gear_take |-> (gear_hold_bits[lane] >> gear_held[2:0]) == '0);
  end

  // Every lane holds its block of the stripe when the gearboxes take it
  take_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gear_take |-> &fifo_pop_valid);

  held_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gear_held < HoldWidth'(BlockBits));

  take_started_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gear_take |-> gear_started);

  // Nothing moves in reset
  reset_quiet_a :
  assert property (@(posedge clk_i)
      !rst_ni |-> lane_data_o == '0 && !out_enc_ready_o && !out_cfg_svc_ready_o
      && !out_mon_svc_ready_o);

endmodule

bind jr_out jr_out_chk #(
    .LevelWidth(LevelWidth),
    .HoldWidth (HoldWidth)
) u_jr_out_chk (
    .clk_i(clk_480_i),
    .rst_ni(rst_ni),
    .busy_high(cfg_i.busy_high),
    .busy_low(cfg_i.busy_low),
    .enc_out_valid_i(enc_out_valid_i),
    .enc_out_block_i(enc_out_block_i),
    .out_enc_ready_o(out_enc_ready_o),
    .busy_o(busy_o),
    .cfg_out_svc_valid_i(cfg_out_svc_valid_i),
    .cfg_out_svc_i(cfg_out_svc_i),
    .out_cfg_svc_ready_o(out_cfg_svc_ready_o),
    .mon_out_svc_valid_i(mon_out_svc_valid_i),
    .mon_out_svc_kind(mon_out_svc_i.kind),
    .mon_out_svc_index(mon_out_svc_i.index),
    .out_mon_svc_ready_o(out_mon_svc_ready_o),
    .lane_data_o(lane_data_o),
    .queue_level(queue_sched_level),
    .queue_pop(sched_queue_pop),
    .scram_valid(sched_scram_valid),
    .fifo_push_valid(scram_fifo_valid),
    .fifo_push_ready(lane_fifo_unused_ready),
    .fifo_pop_valid(fifo_gear_valid),
    .gear_started(gear_started_q),
    .gear_take(gear_take),
    .gear_held(gear_held_q),
    .gear_hold_bits({
      g_lane[3].u_gearbox.hold_q,
      g_lane[2].u_gearbox.hold_q,
      g_lane[1].u_gearbox.hold_q,
      g_lane[0].u_gearbox.hold_q
    }),
    .stripe_credits(u_sched.credit_q),
    .ram_write_enable(u_queue.u_payload_ram.write_enable_i),
    .ram_write_address(u_queue.u_payload_ram.write_address_i),
    .ram_read_enable(u_queue.u_payload_ram.read_enable_i),
    .ram_read_address(u_queue.u_payload_ram.read_address_i)
);
