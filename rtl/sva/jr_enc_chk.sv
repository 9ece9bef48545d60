// Hit encoder checker

module jr_enc_chk
  import jr_pkg::*;
  import jr_evb_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                evb_enc_item_valid_i,
    input evb_item_t                           evb_enc_item_i,
    input logic                                enc_evb_item_ready_o,
    input logic                                enc_out_valid_o,
    input block_t                              enc_out_block_o,
    input logic                                out_enc_ready_i,
    input logic                                enc_trig_tag_free_valid_o,
    input logic                                enc_cfg_event_sent_o,
    input logic                                enc_mon_loss_valid_o,
    input loss_cause_e                         enc_mon_loss_cause_o,
    input logic           [ HitCountWidth-1:0] enc_mon_loss_count_o,
    input logic                                code_pack_valid,
    input evb_item_kind_e                      code_pack_kind,
    input logic           [ RecordBitsMax-1:0] code_pack_record,
    input logic           [RecordLenWidth-1:0] code_pack_length,
    input logic           [ HitCountWidth-1:0] code_pack_hits,
    input logic                                pack_code_advance,
    input logic           [      PackBits-1:0] pack_acc,
    input logic           [ PackFillWidth-1:0] pack_fill,
    input logic                                out_leave,
    input logic                                out_head_end
);

  localparam int unsigned RecordBitsMin = 1 + 1 + 4;

  logic                in_take;
  logic                out_take;
  logic                in_event_q;
  logic                out_event_q;
  logic                out_is_start;
  logic                out_is_end;
  logic                out_is_data;
  logic [PackBits-1:0] acc_above_fill;

  assign in_take = evb_enc_item_valid_i && enc_evb_item_ready_o;
  assign out_take = enc_out_valid_o && out_enc_ready_i;
  assign out_is_start = enc_out_block_o.ctrl && (enc_out_block_o.payload[7:0] == BlkTypeEventStart);
  assign out_is_end = enc_out_block_o.ctrl && (enc_out_block_o.payload[7:0] == BlkTypeEventEnd);
  assign out_is_data = !enc_out_block_o.ctrl;
  assign acc_above_fill = pack_acc >> pack_fill;

  // Track the open event on each side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_event_q <= 1'b0;
    end else if (in_take && (evb_enc_item_i.kind != ITEM_RECORD)) begin
      in_event_q <= (evb_enc_item_i.kind == ITEM_START);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_event_q <= 1'b0;
    end else if (out_take && (out_is_start || out_is_end)) begin
      out_event_q <= out_is_start;
    end
  end

  // Handshakes hold until taken
  item_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evb_enc_item_valid_i && !enc_evb_item_ready_o |=>
      evb_enc_item_valid_i && $stable(
      evb_enc_item_i
  ));

  block_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_out_valid_o && !out_enc_ready_i |=> enc_out_valid_o && $stable(
      enc_out_block_o
  ));

  // Items arrive as start, records, end
  item_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_take |-> (in_event_q == (evb_enc_item_i.kind != ITEM_START)));

  item_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evb_enc_item_valid_i |-> evb_enc_item_i.kind inside {ITEM_START, ITEM_RECORD, ITEM_END});

  record_hits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_take && (evb_enc_item_i.kind == ITEM_RECORD) |-> evb_enc_item_i.record.hitmap != '0);

  // Blocks leave as one event at a time, data only inside it
  block_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take |-> (out_is_start && !out_event_q) || (out_is_end && out_event_q) ||
      (out_is_data && out_event_q));

  // Coded records fit their length
  record_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code_pack_valid && (code_pack_kind == ITEM_RECORD) |->
      (32'(code_pack_length) >= RecordBitsMin) && (32'(code_pack_length) <= RecordBitsMax) &&
      ((code_pack_record >> code_pack_length) == '0));

  record_hit_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code_pack_valid && (code_pack_kind == ITEM_RECORD) |->
      (code_pack_hits != '0) && (32'(code_pack_hits) <= RegionPixels));

  // Packer bits above the fill level stay zero
  pack_clean_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_above_fill == '0);

  // Side outputs follow the leaving entry
  tag_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_trig_tag_free_valid_o |-> out_leave && out_head_end);

  event_sent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_cfg_event_sent_o |-> out_take && out_is_end);

  event_end_sent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && out_is_end |-> enc_cfg_event_sent_o);

  loss_report_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_mon_loss_valid_o |->
      (enc_mon_loss_count_o != '0) && (32'(enc_mon_loss_count_o) <= RegionPixels) &&
      (enc_mon_loss_cause_o inside {LOSS_TAG_TIMEOUT, LOSS_TRUNCATED}));

  // Nothing leaves in reset
  reset_quiet_a :
  assert property (@(posedge clk_i) rst_ni || (!enc_out_valid_o && !enc_evb_item_ready_o));

  // Pipeline advances whenever the packer is empty
  stall_reason_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) code_pack_valid && !pack_code_advance);

endmodule

bind jr_enc jr_enc_chk u_jr_enc_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .evb_enc_item_valid_i     (evb_enc_item_valid_i),
    .evb_enc_item_i           (evb_enc_item_i),
    .enc_evb_item_ready_o     (enc_evb_item_ready_o),
    .enc_out_valid_o          (enc_out_valid_o),
    .enc_out_block_o          (enc_out_block_o),
    .out_enc_ready_i          (out_enc_ready_i),
    .enc_trig_tag_free_valid_o(enc_trig_tag_free_valid_o),
    .enc_cfg_event_sent_o     (enc_cfg_event_sent_o),
    .enc_mon_loss_valid_o     (enc_mon_loss_valid_o),
    .enc_mon_loss_cause_o     (enc_mon_loss_cause_o),
    .enc_mon_loss_count_o     (enc_mon_loss_count_o),
    .code_pack_valid          (code_pack_valid),
    .code_pack_kind           (code_pack_kind),
    .code_pack_record         (code_pack_record),
    .code_pack_length         (code_pack_length),
    .code_pack_hits           (code_pack_hits),
    .pack_code_advance        (pack_code_advance),
    .pack_acc                 (u_pack.acc_q),
    .pack_fill                (u_pack.fill_q),
    .out_leave                (u_pack.out_leave),
    .out_head_end             (u_pack.out_head.event_end)
);
