// Hit encoder size cap and word packer

module jr_enc_pack
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 code_pack_valid_i,
    input  evb_item_kind_e                       code_pack_kind_i,
    input  evb_event_t                           code_pack_info_i,
    input  logic           [   SizeCapWidth-1:0] code_pack_size_cap_i,
    input  logic           [    ItemBitsMax-1:0] code_pack_record_i,
    input  logic           [   ItemLenWidth-1:0] code_pack_length_i,
    input  logic                                 code_pack_cluster_i,
    input  logic           [   ItemLenWidth-1:0] code_pack_item_length_i,
    input  logic           [ RecordLenWidth-1:0] code_pack_record_length_i,
    input  logic           [   ItemLenWidth-1:0] code_pack_tail_length_i,
    input  logic           [ ItemPartsWidth-1:0] code_pack_parts_i,
    input  logic                                 code_pack_end_item_i,
    input  logic           [LossReportWidth-1:0] code_pack_hits_i,
    input  logic           [   CoreColWidth-1:0] code_pack_column_i,
    output logic                                 pack_code_advance_o,
    output logic                                 enc_out_valid_o,
    output block_t                               enc_out_block_o,
    input  logic                                 out_enc_ready_i,
    output logic                                 enc_trig_tag_free_valid_o,
    output logic           [       TagWidth-1:0] enc_trig_tag_free_tag_o,
    output logic                                 enc_cfg_event_sent_o,
    output logic                                 enc_mon_loss_valid_o,
    output logic           [   CoreColWidth-1:0] enc_mon_loss_column_o,
    output loss_cause_e                          enc_mon_loss_cause_o,
    output logic           [LossReportWidth-1:0] enc_mon_loss_count_o
);

  localparam int unsigned OutFifoDepth = 4;
  localparam int unsigned TotalWidth = $clog2(PayloadBits + PackPartBitsMax);
  localparam logic [EventCountWidth-1:0] EventCountMax = '1;
  localparam logic [ValidBitsWidth-1:0] FullWordBits = ValidBitsWidth'(PayloadBits);
  localparam logic [PackFillWidth-1:0] WordBits = PackFillWidth'(PayloadBits);
  localparam int unsigned ShiftSteps = 8;
  localparam int unsigned ShiftStepWidth = $clog2(ShiftSteps);
  localparam int unsigned FineBits = PackPartBitsMax + ShiftSteps - 1;

  logic                                      advance;
  logic                                      advance_free_q;
  logic                                      advance_free_d;
  logic                                      advance_room_q;
  logic                                      advance_room_d;

  // Size cap state of the current event
  logic                                      cap_start;
  logic                                      cap_item;
  logic                                      cap_busy_q;
  logic                                      cap_silent_q;
  logic                                      cap_truncated_q;
  logic                                      cap_truncated_d;
  logic               [    CapBitsWidth-1:0] cap_remaining_q;
  logic               [    CapBitsWidth-1:0] cap_remaining_d;
  logic                                      cap_remaining_enable;
  logic               [ EventCountWidth-1:0] cap_hits_q;
  logic               [ EventCountWidth-1:0] cap_hits_d;
  logic                                      cap_over;
  logic                                      cap_drop_timeout;
  logic                                      cap_drop_truncate;
  logic                                      cap_keep;
  logic               [ EventCountWidth-1:0] cap_hits_sum;

  // Packer input register, holding the item and the part of it that the packer takes next
  logic                                      pack_valid_q;
  evb_item_kind_e                            pack_kind_q;
  evb_event_t                                pack_info_q;
  logic               [     ItemBitsMax-1:0] pack_item_q;
  logic               [ PackPartBitsMax-1:0] pack_record_q;
  logic               [PackPartLenWidth-1:0] pack_length_q;
  logic               [PackPartLenWidth-1:0] pack_length_d;
  logic                                      pack_last_q;
  logic                                      pack_last_d;
  logic                                      pack_part_q;
  logic                                      pack_end_part_q;
  logic               [     PayloadBits-1:0] pack_completes_q;
  logic               [     PayloadBits-1:0] pack_completes_d;
  logic               [  ItemPartsWidth-1:0] pack_parts_q;
  logic               [  ItemPartsWidth-1:0] pack_parts_d;
  logic                                      pack_next_last_q;
  logic               [PackPartLenWidth-1:0] pack_tail_length_q;
  logic               [PackPartLenWidth-1:0] pack_tail_length_d;
  logic               [     PayloadBits-1:0] pack_tail_completes_q;
  logic               [     PayloadBits-1:0] pack_tail_completes_d;
  logic               [     PayloadBits-1:0] pack_next_completes;
  logic                                      word_complete_q;
  logic                                      word_complete_d;
  logic                                      word_complete_enable;
  logic                                      pack_keep_q;
  logic               [ EventCountWidth-1:0] pack_hits_q;
  logic                                      part_end;
  logic                                      pack_truncated_q;

  // Packer state
  logic               [        PackBits-1:0] acc_q;
  logic               [        PackBits-1:0] acc_d;
  logic               [   PackFillWidth-1:0] fill_q;
  logic               [   PackFillWidth-1:0] fill_d;
  logic                                      acc_enable;
  logic               [     PayloadBits-1:0] fill_onehot_q;
  logic               [     PayloadBits-1:0] fill_onehot_d;
  logic               [      ShiftSteps-1:0] shift_fine_q;
  logic               [      ShiftSteps-1:0] shift_fine_d;
  logic               [      ShiftSteps-1:0] shift_coarse_q;
  logic               [      ShiftSteps-1:0] shift_coarse_d;
  logic               [ WordOffsetWidth-1:0] offset_d;
  logic               [        FineBits-1:0] record_fine;
  logic               [    CombinedBits-1:0] record_shifted;
  logic               [ EventCountWidth-1:0] blocks_q;
  logic               [ EventCountWidth-1:0] blocks_d;
  logic               [  ValidBitsWidth-1:0] last_valid_q;
  logic               [  ValidBitsWidth-1:0] last_valid_d;
  logic                                      count_enable;
  logic                                      word_pending;
  logic               [    CombinedBits-1:0] combined;
  logic               [      TotalWidth-1:0] total;
  logic                                      flush_word;
  logic                                      accept;
  logic                                      take;
  logic                                      take_part;
  logic                                      push;
  logic                                      pushed;
  logic                                      start_taken;
  enc_out_entry_t                            push_entry;
  evb_start_payload_t                        start_payload;
  evb_end_payload_t                          end_payload;
  logic                                      out_room;
  logic                                      out_head_valid;
  enc_out_entry_t                            out_head;
  logic                                      out_pop_ready;
  logic                                      out_leave;

  // Loss reports
  logic                                      loss_valid_q;
  logic               [    CoreColWidth-1:0] loss_column_q;
  loss_cause_e                               loss_cause_q;
  logic               [ LossReportWidth-1:0] loss_count_q;
  logic                                      loss_enable;

  assign pack_code_advance_o = advance;

  // ---------------------------------------------------------------------------
  // Size cap

  // The cap acts on every record, and on the item of an event end that ends runs
  assign cap_start = code_pack_valid_i && (code_pack_kind_i == ITEM_START);
  assign cap_item = code_pack_valid_i && ((code_pack_kind_i == ITEM_RECORD) ||
      ((code_pack_kind_i == ITEM_END) && code_pack_end_item_i));

  // Drop every record of a discard read, and records or items past the cap of a busy event
  // Compare the record and the item with the cap side by side, and pick the result, so that
  // the choice between them stays off the compare
  assign cap_over = code_pack_cluster_i ?
      (CapBitsWidth'(code_pack_item_length_i) > cap_remaining_q) :
      (CapBitsWidth'(code_pack_record_length_i) > cap_remaining_q);
  assign cap_drop_timeout = cap_silent_q;
  assign cap_drop_truncate = !cap_silent_q && cap_busy_q && (cap_truncated_q || cap_over);
  assign cap_keep = !cap_drop_timeout && !cap_drop_truncate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_busy_q   <= 1'b0;
      cap_silent_q <= 1'b0;
    end else if (advance && cap_start) begin
      cap_busy_q   <= code_pack_info_i.busy;
      cap_silent_q <= code_pack_info_i.silent;
    end
  end

  always_comb begin
    cap_truncated_d = cap_truncated_q;
    if (cap_start) begin
      cap_truncated_d = 1'b0;
    end else if (cap_item && cap_drop_truncate) begin
      cap_truncated_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_truncated_q <= 1'b0;
    end else if (advance) begin
      cap_truncated_q <= cap_truncated_d;
    end
  end

  // Bits of hit data left under the cap
  assign cap_remaining_enable = advance && (cap_start || (cap_item && cap_keep && cap_busy_q));

  always_comb begin
    if (cap_start) begin
      cap_remaining_d = {code_pack_size_cap_i, WordOffsetWidth'(0)};
    end else begin
      cap_remaining_d = cap_remaining_q - CapBitsWidth'(code_pack_length_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_remaining_q <= '0;
    end else if (cap_remaining_enable) begin
      cap_remaining_q <= cap_remaining_d;
    end
  end

  // Count sent hits, saturating
  assign cap_hits_sum = cap_hits_q + EventCountWidth'(code_pack_hits_i);

  always_comb begin
    cap_hits_d = cap_hits_q;
    if (cap_start) begin
      cap_hits_d = '0;
    end else if (cap_item && cap_keep) begin
      cap_hits_d = (cap_hits_sum < cap_hits_q) ? EventCountMax : cap_hits_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_hits_q <= '0;
    end else if (advance) begin
      cap_hits_q <= cap_hits_d;
    end
  end

  // Report each dropped record, and each dropped item with hits
  assign loss_enable = advance && cap_item;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_valid_q <= 1'b0;
    end else begin
      loss_valid_q <= loss_enable && !cap_keep && (code_pack_hits_i != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_column_q <= '0;
      loss_cause_q  <= LOSS_TRUNCATED;
      loss_count_q  <= '0;
    end else if (loss_enable) begin
      loss_column_q <= code_pack_column_i;
      loss_cause_q  <= cap_drop_timeout ? LOSS_TAG_TIMEOUT : LOSS_TRUNCATED;
      loss_count_q  <= code_pack_hits_i;
    end
  end

  assign enc_mon_loss_valid_o = loss_valid_q;
  assign enc_mon_loss_column_o = loss_column_q;
  assign enc_mon_loss_cause_o = loss_cause_q;
  assign enc_mon_loss_count_o = loss_count_q;

  // Split a kept record or item past the part size into parts of that size and a last part
  assign pack_last_d = !cap_item || !cap_keep || (code_pack_parts_i <= ItemPartsWidth'(1));
  assign pack_length_d = (code_pack_length_i > ItemLenWidth'(PackPartBitsMax)) ?
      PackPartLenWidth'(PackPartBitsMax) : PackPartLenWidth'(code_pack_length_i);
  assign pack_tail_length_d = PackPartLenWidth'(code_pack_tail_length_i);
  assign pack_parts_d = code_pack_parts_i - 1'b1;

  // Mark each word fill from which the first and the last part complete the word
  always_comb begin
    for (int start = 0; start < PayloadBits; start++) begin
      pack_completes_d[start] = code_pack_length_i >= ItemLenWidth'(PayloadBits - start);
      pack_tail_completes_d[start] = code_pack_tail_length_i >= ItemLenWidth'(PayloadBits - start);
    end
  end

  // Load the packer input register with the next item, or step it to the next part
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_valid_q    <= 1'b0;
      pack_last_q     <= 1'b1;
      pack_part_q     <= 1'b0;
      pack_end_part_q <= 1'b0;
    end else if (advance) begin
      pack_valid_q    <= code_pack_valid_i;
      pack_last_q     <= pack_last_d;
      pack_part_q     <= cap_item;
      pack_end_part_q <= cap_item && (code_pack_kind_i == ITEM_END);
    end else begin
      if (take_part) begin
        pack_last_q <= pack_next_last_q;
      end
      if (part_end) begin
        pack_part_q     <= 1'b0;
        pack_end_part_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      pack_kind_q <= code_pack_kind_i;
      pack_info_q <= code_pack_info_i;
      pack_keep_q <= cap_keep;
      pack_hits_q <= cap_hits_d;
      pack_truncated_q <= cap_truncated_d;
      pack_tail_length_q <= pack_tail_length_d;
      pack_tail_completes_q <= pack_tail_completes_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      pack_item_q <= code_pack_record_i;
      pack_length_q <= pack_length_d;
      pack_completes_q <= pack_completes_d;
      pack_parts_q <= pack_parts_d;
      pack_next_last_q <= (pack_parts_d <= ItemPartsWidth'(1));
    end else if (take_part) begin
      pack_item_q <= pack_item_q >> PackPartBitsMax;
      pack_length_q <= pack_next_last_q ? pack_tail_length_q : PackPartLenWidth'(PackPartBitsMax);
      pack_completes_q <= pack_next_completes;
      pack_parts_q <= pack_parts_q - 1'b1;
      pack_next_last_q <= (pack_parts_q <= ItemPartsWidth'(2));
    end
  end

  assign pack_record_q = pack_item_q[PackPartBitsMax-1:0];

  // Every part before the last is a full part, which completes a word from any fill
  assign pack_next_completes = pack_next_last_q ? pack_tail_completes_q : '1;

  // ---------------------------------------------------------------------------
  // Packer

  // A partial word holds fewer than 64 bits whenever a record is packed
  assign word_pending = (fill_q >= WordBits);
  assign total = TotalWidth'(fill_q[WordOffsetWidth-1:0]) + TotalWidth'(pack_length_q);
  assign flush_word = !word_pending && pack_valid_q && (pack_kind_q == ITEM_END) && !pack_part_q &&
      (fill_q != '0);

  // Shift the record by the fill in two one-hot steps, by bits and then by bytes. The
  // selects are registered decodes, because the path from the count through the fill
  // adder and the shift decode was too slow for clk_480.
  always_comb begin
    record_fine = '0;
    for (int step = 0; step < ShiftSteps; step++) begin
      record_fine |= (FineBits'(pack_record_q) << step) & {FineBits{shift_fine_q[step]}};
    end
  end

  always_comb begin
    record_shifted = '0;
    for (int step = 0; step < ShiftSteps; step++) begin
      record_shifted |= (CombinedBits'(record_fine) << (ShiftSteps * step)) &
          {CombinedBits{shift_coarse_q[step]}};
    end
  end

  assign combined = CombinedBits'(acc_q[PayloadBits-1:0]) | record_shifted;

  // Build control block payloads
  always_comb begin
    start_payload = '0;
    start_payload.block_type = BlkTypeEventStart;
    start_payload.tag = pack_info_q.tag;
    start_payload.bcid = pack_info_q.bcid;
    start_payload.busy = pack_info_q.busy;
    start_payload.tag_unknown = pack_info_q.tag_unknown;
    start_payload.matrix_reset = pack_info_q.matrix_reset;
    start_payload.tot_present = pack_info_q.tot_present;
    start_payload.stream = pack_info_q.stream;
    start_payload.frame_code = pack_info_q.frame_code;
    start_payload.toa_present = pack_info_q.toa_present;
    start_payload.clustered = pack_info_q.clustered;
  end

  always_comb begin
    end_payload = '0;
    end_payload.block_type = BlkTypeEventEnd;
    end_payload.tag = pack_info_q.tag;
    end_payload.hits = pack_hits_q;
    end_payload.valid_bits = last_valid_q;
    end_payload.truncated = pack_truncated_q;
    end_payload.matrix_reset = pack_info_q.matrix_reset;
    end_payload.tag_unknown = pack_info_q.tag_unknown;
    end_payload.blocks = blocks_q;
  end

  // Choose this cycle's block and packer step
  always_comb begin
    accept = 1'b0;
    push = 1'b0;
    push_entry = '0;
    acc_d = acc_q;
    fill_d = fill_q;
    if (word_pending) begin
      push = 1'b1;
      push_entry.block.payload = acc_q[PayloadBits-1:0];
      acc_d = acc_q >> PayloadBits;
      fill_d = fill_q - WordBits;
    end else if (flush_word) begin
      push = 1'b1;
      push_entry.block.payload = acc_q[PayloadBits-1:0];
      acc_d = '0;
      fill_d = '0;
    end else if (pack_valid_q && pack_part_q) begin
      accept = 1'b1;
      if (pack_keep_q) begin
        if (word_complete_q) begin
          push = 1'b1;
          push_entry.block.payload = combined[PayloadBits-1:0];
          acc_d = combined[PayloadBits+:PackBits];
          fill_d = PackFillWidth'(total - TotalWidth'(PayloadBits));
        end else begin
          acc_d  = combined[PackBits-1:0];
          fill_d = PackFillWidth'(total);
        end
      end
    end else if (pack_valid_q && (pack_kind_q == ITEM_START)) begin
      accept = 1'b1;
      push = !pack_info_q.silent;
      push_entry.block.ctrl = 1'b1;
      push_entry.block.payload = start_payload;
    end else if (pack_valid_q) begin
      accept = 1'b1;
      push = 1'b1;
      push_entry.marker = pack_info_q.silent;
      push_entry.event_end = 1'b1;
      push_entry.free_tag = pack_info_q.free_tag;
      push_entry.tag = pack_info_q.tag;
      push_entry.block.ctrl = 1'b1;
      push_entry.block.payload = end_payload;
    end
  end

  // Stall the whole encoder while a needed block cannot be queued, and hold the code stages
  // until the last part of a record or item is taken. An event end with an item of its own
  // stays after that part for its partial block and end block.
  assign pushed = push && out_room;
  assign take = accept && (!push || out_room);
  assign part_end = take && pack_part_q && pack_last_q;
  assign advance = advance_free_q || (advance_room_q && out_room);

  // A part before the last is only ever kept and always completes a word, so its step needs no
  // decode of the item, which keeps the reload off the select path of the accumulator
  assign take_part = !pack_last_q && !word_pending && out_room;
  assign acc_enable = push ? out_room : accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      fill_q <= '0;
    end else if (acc_enable) begin
      acc_q  <= acc_d;
      fill_q <= fill_d;
    end
  end

  // Decode the next fill a cycle ahead
  assign offset_d = fill_d[WordOffsetWidth-1:0];

  always_comb begin
    fill_onehot_d = '0;
    fill_onehot_d[offset_d] = 1'b1;
    shift_fine_d = '0;
    shift_fine_d[offset_d[ShiftStepWidth-1:0]] = 1'b1;
    shift_coarse_d = '0;
    shift_coarse_d[offset_d[WordOffsetWidth-1:ShiftStepWidth]] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_onehot_q  <= PayloadBits'(1);
      shift_fine_q   <= ShiftSteps'(1);
      shift_coarse_q <= ShiftSteps'(1);
    end else if (acc_enable) begin
      fill_onehot_q  <= fill_onehot_d;
      shift_fine_q   <= shift_fine_d;
      shift_coarse_q <= shift_coarse_d;
    end
  end

  // Decide word completion a cycle ahead for the fill and the record that follow. The
  // stall enables only pick among finished decodes, because the completion flag selects
  // every accumulator bit and missed clk_480 when decoded in the same cycle.
  assign word_complete_enable = acc_enable || advance;

  always_comb begin
    if (acc_enable && advance) begin
      word_complete_d = |(fill_onehot_d & pack_completes_d);
    end else if (take_part) begin
      word_complete_d = |(fill_onehot_d & pack_next_completes);
    end else if (acc_enable) begin
      word_complete_d = |(fill_onehot_d & pack_completes_q);
    end else begin
      word_complete_d = |(fill_onehot_q & pack_completes_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_complete_q <= 1'b0;
    end else if (word_complete_enable) begin
      word_complete_q <= word_complete_d;
    end
  end

  // Decide a cycle ahead whether the code stages move, from the packer state that follows: at
  // once, or when the output buffer has room for the block that the step emits. The move
  // enables every code stage register, and decoding it in its own cycle missed clk_480 in the
  // chip.
  always_comb begin
    logic                               valid_next;
    logic                               last_next;
    logic                               part_next;
    logic                               end_part_next;
    logic                               keep_next;
    logic                               silent_next;
    logic                               complete_next;
    evb_item_kind_e                     kind_next;
    logic           [PackFillWidth-1:0] fill_next;
    logic                               pending_next;
    logic                               flush_next;
    logic                               push_next;
    logic                               step_next;
    valid_next = advance ? code_pack_valid_i : pack_valid_q;
    last_next = advance ? pack_last_d : (take_part ? pack_next_last_q : pack_last_q);
    part_next = advance ? cap_item : (pack_part_q && !part_end);
    end_part_next = advance ? (cap_item && (code_pack_kind_i == ITEM_END)) :
        (pack_end_part_q && !part_end);
    keep_next = advance ? cap_keep : pack_keep_q;
    kind_next = advance ? code_pack_kind_i : pack_kind_q;
    silent_next = advance ? code_pack_info_i.silent : pack_info_q.silent;
    complete_next = word_complete_enable ? word_complete_d : word_complete_q;
    fill_next = acc_enable ? fill_d : fill_q;
    pending_next = (fill_next >= WordBits);
    flush_next = !pending_next && valid_next && (kind_next == ITEM_END) && !part_next &&
        (fill_next != '0);
    if (part_next) begin
      push_next = keep_next && complete_next;
    end else begin
      push_next = (kind_next != ITEM_START) || !silent_next;
    end
    step_next = !pending_next && !flush_next && last_next && !end_part_next;
    advance_free_d = !valid_next || (step_next && !push_next);
    advance_room_d = valid_next && step_next && push_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_free_q <= 1'b1;
      advance_room_q <= 1'b0;
    end else begin
      advance_free_q <= advance_free_d;
      advance_room_q <= advance_room_d;
    end
  end

  // Count data blocks and the valid bits of the last one
  assign start_taken  = accept && (pack_kind_q == ITEM_START) && advance;
  assign count_enable = start_taken || (pushed && !push_entry.block.ctrl);

  always_comb begin
    if (start_taken) begin
      blocks_d = '0;
      last_valid_d = '0;
    end else begin
      blocks_d = (blocks_q == EventCountMax) ? blocks_q : blocks_q + 1'b1;
      last_valid_d = flush_word ? fill_q : FullWordBits;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocks_q <= '0;
      last_valid_q <= '0;
    end else if (count_enable) begin
      blocks_q <= blocks_d;
      last_valid_q <= last_valid_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue

  jr_fifo #(
      .Width($bits(enc_out_entry_t)),
      .Depth(OutFifoDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(push),
      .push_ready_o(out_room),
      .push_data_i (push_entry),
      .pop_valid_o (out_head_valid),
      .pop_ready_i (out_pop_ready),
      .pop_data_o  (out_head),
      // Only the handshakes are used, so the count stays open
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Markers leave without a block
  assign enc_out_valid_o = out_head_valid && !out_head.marker;
  assign enc_out_block_o = out_head.block;
  assign out_pop_ready = out_head.marker || out_enc_ready_i;
  assign out_leave = out_head_valid && out_pop_ready;

  assign enc_trig_tag_free_valid_o = out_leave && out_head.free_tag;
  assign enc_trig_tag_free_tag_o = out_head.tag;
  assign enc_cfg_event_sent_o = out_leave && out_head.event_end && !out_head.marker;

endmodule
