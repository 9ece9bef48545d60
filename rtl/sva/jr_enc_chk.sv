// Hit encoder checker

module jr_enc_chk
  import jr_pkg::*;
  import jr_evb_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 evb_enc_item_valid_i,
    input evb_item_t                            evb_enc_item_i,
    input logic                                 enc_evb_item_ready_o,
    input logic                                 enc_out_valid_o,
    input block_t                               enc_out_block_o,
    input logic                                 out_enc_ready_i,
    input logic                                 enc_trig_tag_free_valid_o,
    input logic                                 enc_cfg_event_sent_o,
    input logic                                 enc_mon_loss_valid_o,
    input loss_cause_e                          enc_mon_loss_cause_o,
    input logic           [LossReportWidth-1:0] enc_mon_loss_count_o,
    input logic                                 code_pack_valid,
    input evb_item_kind_e                       code_pack_kind,
    input logic           [  RecordBitsMax-1:0] code_pack_record,
    input logic           [ RecordLenWidth-1:0] code_pack_length,
    input logic           [  HitCountWidth-1:0] code_pack_hits,
    input logic                                 pack_code_advance,
    input logic           [       PackBits-1:0] pack_acc,
    input logic           [  PackFillWidth-1:0] pack_fill,
    input logic                                 out_leave,
    input logic                                 out_head_end
);

  localparam int unsigned RecordBitsMin = 1 + 1 + 4;
  localparam int unsigned FlightDepth = 8;
  localparam int unsigned FlightIndexWidth = $clog2(FlightDepth);
  localparam int unsigned FlightCountWidth = $clog2(FlightDepth + 1);
  localparam int unsigned OffsetBitsMin = $clog2(FrameLengthMin);

  // Record as it entered the encoder, with what its header must say
  typedef struct packed {
    logic                        new_column;
    logic [CoreColWidth-1:0]     column;
    logic [RegionIndexWidth-1:0] region;
    logic [RegionIndexWidth-1:0] previous;
    logic [BeatTsWidth-1:0]      offset;
    logic                        stream;
    logic [FrameCodeWidth-1:0]   frame_code;
  } flight_t;

  // Header fields read back from a coded record
  typedef struct packed {
    logic                        new_column;
    logic [CoreColWidth-1:0]     column;
    logic [1:0]                  step_kind;
    logic [RegionIndexWidth-1:0] region;
    logic [BeatTsWidth-1:0]      offset;
  } header_t;

  localparam logic [1:0] StepOne = 2'd0;
  localparam logic [1:0] StepShort = 2'd1;
  localparam logic [1:0] StepRepeat = 2'd2;
  localparam logic [1:0] StepLong = 2'd3;

  logic                               in_take;
  logic                               out_take;
  logic                               in_event_q;
  logic                               out_event_q;
  logic                               out_is_start;
  logic                               out_is_end;
  logic                               out_is_data;
  logic        [        PackBits-1:0] acc_above_fill;
  logic                               in_stream_q;
  logic        [  FrameCodeWidth-1:0] in_frame_code_q;
  logic                               in_first_q;
  logic        [    CoreColWidth-1:0] in_column_q;
  logic        [RegionIndexWidth-1:0] in_region_q;
  flight_t                            in_flight;
  logic                               in_push;
  logic                               code_pop;
  flight_t     [     FlightDepth-1:0] flight_q;
  logic        [FlightIndexWidth-1:0] flight_head_q;
  logic        [FlightCountWidth-1:0] flight_count_q;
  flight_t                            code_expect;
  header_t                            code_header;
  int unsigned                        code_step;
  logic        [                 1:0] code_step_kind;

  // Read the header of a coded record as a receiver would, from its first bit
  function automatic header_t read_header(
      input logic [RecordBitsMax-1:0] record, input logic new_column,
      input logic [RegionIndexWidth-1:0] previous_region, input logic stream,
      input logic [FrameCodeWidth-1:0] frame_code);
    int unsigned position;
    int unsigned previous;
    int unsigned offset_bits;
    read_header = '0;
    read_header.new_column = record[0];
    position = 1;
    previous = new_column ? 32'hFFFF_FFFF : 32'(previous_region);
    if (read_header.new_column) begin
      for (int unsigned bit_index = 0; bit_index < CoreColWidth; bit_index++) begin
        read_header.column = {read_header.column[CoreColWidth-2:0], record[position]};
        position++;
      end
    end
    if (record[position]) begin
      read_header.step_kind = StepOne;
      read_header.region = RegionIndexWidth'(previous + 1);
      position += 1;
    end else if (record[position+1]) begin
      read_header.step_kind = StepShort;
      read_header.region = RegionIndexWidth'(previous + 2 + 32'({
        record[position+2], record[position+3], record[position+4]
      }));
      position += 5;
    end else if (stream && record[position+2]) begin
      read_header.step_kind = StepRepeat;
      read_header.region = RegionIndexWidth'(previous);
      position += 3;
    end else begin
      read_header.step_kind = StepLong;
      position += stream ? 3 : 2;
      for (int unsigned bit_index = 0; bit_index < RegionIndexWidth; bit_index++) begin
        read_header.region = {read_header.region[RegionIndexWidth-2:0], record[position]};
        position++;
      end
    end
    if (stream) begin
      offset_bits = OffsetBitsMin + 32'(frame_code);
      for (int unsigned bit_index = 0; bit_index < offset_bits; bit_index++) begin
        read_header.offset = {read_header.offset[BeatTsWidth-2:0], record[position]};
        position++;
      end
    end
  endfunction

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
      (enc_mon_loss_count_o != '0) && (32'(enc_mon_loss_count_o) <= ClusterItemHitsMax) &&
      (enc_mon_loss_cause_o inside {LOSS_TAG_TIMEOUT, LOSS_TRUNCATED}));

  // Nothing leaves in reset
  reset_quiet_a :
  assert property (@(posedge clk_i) rst_ni || (!enc_out_valid_o && !enc_evb_item_ready_o));

  // ---------------------------------------------------------------------------
  // Record headers

  // Follow the frame fields and the previous record of the event at the input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_stream_q     <= 1'b0;
      in_frame_code_q <= '0;
      in_first_q      <= 1'b1;
      in_column_q     <= '0;
      in_region_q     <= '0;
    end else if (in_take && (evb_enc_item_i.kind == ITEM_START)) begin
      in_stream_q     <= evb_enc_item_i.info.stream;
      in_frame_code_q <= evb_enc_item_i.info.frame_code;
      in_first_q      <= 1'b1;
    end else if (in_push) begin
      in_first_q  <= 1'b0;
      in_column_q <= evb_enc_item_i.record.column;
      in_region_q <= evb_enc_item_i.record.region;
    end
  end

  always_comb begin
    in_flight.new_column = in_first_q || (evb_enc_item_i.record.column != in_column_q);
    in_flight.column = evb_enc_item_i.record.column;
    in_flight.region = evb_enc_item_i.record.region;
    in_flight.previous = in_region_q;
    in_flight.offset = evb_enc_item_i.record.offset;
    in_flight.stream = in_stream_q;
    in_flight.frame_code = in_frame_code_q;
  end

  // Queue records until their code leaves the last code stage
  assign in_push  = in_take && (evb_enc_item_i.kind == ITEM_RECORD);
  assign code_pop = code_pack_valid && pack_code_advance && (code_pack_kind == ITEM_RECORD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q       <= '0;
      flight_head_q  <= '0;
      flight_count_q <= '0;
    end else begin
      if (in_push) begin
        flight_q[flight_head_q+FlightIndexWidth'(flight_count_q)] <= in_flight;
      end
      if (code_pop) begin
        flight_head_q <= flight_head_q + 1'b1;
      end
      flight_count_q <= flight_count_q + FlightCountWidth'(in_push) - FlightCountWidth'(code_pop);
    end
  end

  assign code_expect = flight_q[flight_head_q];
  assign code_header = read_header(
      code_pack_record,
      code_expect.new_column,
      code_expect.previous,
      code_expect.stream,
      code_expect.frame_code
  );
  assign code_step = code_expect.new_column ? 32'(code_expect.region) + 1 :
      32'(code_expect.region) - 32'(code_expect.previous);

  always_comb begin
    if (code_step == 1) begin
      code_step_kind = StepOne;
    end else if ((code_step >= 2) && (code_step <= 9)) begin
      code_step_kind = StepShort;
    end else if (code_expect.stream && (code_step == 0)) begin
      code_step_kind = StepRepeat;
    end else begin
      code_step_kind = StepLong;
    end
  end

  flight_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(flight_count_q) < FlightDepth) && !(code_pop && (flight_count_q == '0)));

  // Each header reads back as its record, with the code its step calls for
  record_header_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code_pop |->
      (code_header.new_column == code_expect.new_column) &&
      (!code_expect.new_column || (code_header.column == code_expect.column)) &&
      (code_header.region == code_expect.region) && (code_header.step_kind == code_step_kind));

  // A repeated region only follows a record of the same region and column in a frame event
  record_repeat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code_pop && (code_header.step_kind == StepRepeat) |->
      code_expect.stream && !code_expect.new_column &&
      (code_expect.region == code_expect.previous));

  // The window offset is written in full and lies in the frame
  record_offset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code_pop && code_expect.stream |->
      (code_header.offset == code_expect.offset) &&
      ((32'(code_expect.offset) >> (OffsetBitsMin + 32'(code_expect.frame_code))) == 0));

  record_repeat_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      code_pop && (code_header.step_kind == StepRepeat));

  // Frame fields hold through an event and show in its start block
  frame_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_take && (evb_enc_item_i.kind == ITEM_END) |->
      (evb_enc_item_i.info.stream == in_stream_q) &&
      (evb_enc_item_i.info.frame_code == in_frame_code_q));

  frame_code_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && out_is_start && !enc_out_block_o.payload[32] |->
      enc_out_block_o.payload[34:33] == '0);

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
