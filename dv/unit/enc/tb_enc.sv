// Hit encoder testbench

module tb_enc;

  import jr_pkg::*;
  import jr_evb_pkg::*;

  localparam time ClockPeriod = 2ns;
  localparam int unsigned StallLimit = 20_000;
  localparam int unsigned CycleLimit = 3_000_000;
  localparam int unsigned MessagesMax = 12;
  localparam int unsigned RandomEvents = 4000;
  localparam int unsigned MaxRegion = 2 * FullRegionRows - 1;
  localparam int unsigned NumFrameCodes = 1 << FrameCodeWidth;
  localparam int unsigned TriggeredRecordBitsMax = RecordBitsMax - OffsetBitsMax - 1;

  // ---------------------------------------------------------------------------
  // Test stimulus

  class test_record;
    int unsigned column;
    int unsigned region;
    bit [RegionPixels-1:0] hitmap;
    int unsigned tot[RegionPixels];
    int unsigned offset;

    function int unsigned hits();
      hits = 0;
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        hits += hitmap[pixel];
      end
    endfunction
  endclass

  class test_event;
    bit [TagWidth-1:0] tag;
    bit [BcidWidth-1:0] bcid;
    bit busy;
    bit owner;
    bit silent;
    bit start_reset;
    bit end_reset;
    bit tot_present;
    bit stream;
    int unsigned frame_code;
    int unsigned size_cap;
    test_record records[$];

    function int unsigned frame_length();
      return FrameLengthMin << frame_code;
    endfunction
  endclass

  // Expected side reports
  typedef struct {
    int unsigned column;
    loss_cause_e cause;
    int unsigned count;
  } loss_t;

  typedef struct {
    bit [TagWidth-1:0] tag;
    bit with_block;
  } free_t;

  // ---------------------------------------------------------------------------
  // Reference encoder, written from the hit data format

  class enc_model;
    bit stream[$];

    function void put(int unsigned value, int unsigned width);
      for (int index = int'(width) - 1; index >= 0; index--) begin
        stream.push_back(bit'((value >> index) & 1));
      end
    endfunction

    function void put_split(bit first, bit second);
      if (first && !second) begin
        put(0, 1);
      end else if (!first && second) begin
        put(2, 2);
      end else if (first && second) begin
        put(3, 2);
      end
    endfunction

    static function bit pixel_hit(bit [RegionPixels-1:0] hitmap, int row, int col);
      return hitmap[row*RegionPixelCols+col];
    endfunction

    static function bit row_hit(bit [RegionPixels-1:0] hitmap, int row);
      row_hit = 0;
      for (int col = 0; col < RegionPixelCols; col++) begin
        row_hit |= pixel_hit(hitmap, row, col);
      end
    endfunction

    // Rows 0-1 against 2-3, each row, column pairs, single pixels
    function void put_tree(bit [RegionPixels-1:0] hitmap);
      put_split(row_hit(hitmap, 0) || row_hit(hitmap, 1), row_hit(hitmap, 2) || row_hit(hitmap, 3));
      for (int half = 0; half < 2; half++) begin
        if (row_hit(hitmap, 2 * half) || row_hit(hitmap, 2 * half + 1)) begin
          put_split(row_hit(hitmap, 2 * half), row_hit(hitmap, 2 * half + 1));
          for (int row = 2 * half; row < 2 * half + 2; row++) begin
            if (row_hit(hitmap, row)) begin
              put_split(pixel_hit(hitmap, row, 0) || pixel_hit(hitmap, row, 1), pixel_hit(
                        hitmap, row, 2) || pixel_hit(hitmap, row, 3));
              for (int pair = 0; pair < 2; pair++) begin
                if (pixel_hit(hitmap, row, 2 * pair) || pixel_hit(hitmap, row, 2 * pair + 1)) begin
                  put_split(pixel_hit(hitmap, row, 2 * pair), pixel_hit(hitmap, row, 2 * pair + 1));
                end
              end
            end
          end
        end
      end
    endfunction

    // Code one record; returns the step class (0 one, 1 short, 2 long, 3 repeated region).
    // A frame event codes a step of 0 as 001, any other long step as 000 and the region, and
    // writes the window offset with log2 of the frame length bits.
    function int code_record(test_record record, bit new_column, int previous, bit tot_present,
                             bit stream = 0, int unsigned frame_code = 0);
      int step;
      put(new_column, 1);
      if (new_column) begin
        put(record.column, CoreColWidth);
      end
      step = int'(record.region) - previous;
      if (step == 1) begin
        put(1, 1);
        code_record = 0;
      end else if (step >= 2 && step <= 9) begin
        put(1, 2);
        put(step - 2, 3);
        code_record = 1;
      end else if (stream && step == 0) begin
        put(1, 3);
        code_record = 3;
      end else begin
        put(0, stream ? 3 : 2);
        put(record.region, RegionIndexWidth);
        code_record = 2;
      end
      if (stream) begin
        put(record.offset, 3 + frame_code);
      end
      put_tree(record.hitmap);
      if (tot_present) begin
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (record.hitmap[pixel]) begin
            put(record.tot[pixel], TotWidth);
          end
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Bench signals

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  logic item_valid;
  evb_item_t item;
  logic item_ready;
  logic out_valid;
  block_t out_block;
  logic out_ready;
  logic free_valid;
  logic [TagWidth-1:0] free_tag;
  logic event_sent;
  logic loss_valid;
  logic [CoreColWidth-1:0] loss_column;
  loss_cause_e loss_cause;
  logic [HitCountWidth-1:0] loss_count;

  evb_item_t item_queue[$];
  block_t expect_blocks[$];
  loss_t expect_losses[$];
  free_t expect_frees[$];
  int unsigned expect_sent;

  int unsigned in_rate;
  int unsigned out_rate;
  int unsigned events_queued;
  int unsigned blocks_checked;
  int unsigned losses_checked;
  int unsigned frees_checked;
  int unsigned sent_checked;
  int unsigned last_progress;

  // Corner coverage
  int unsigned cover_pixel[RegionPixels];
  int unsigned cover_all_pixels;
  int unsigned cover_step[4];
  int unsigned cover_frame_code[NumFrameCodes];
  int unsigned cover_frame_empty;
  int unsigned cover_frame_truncated;
  int unsigned cover_frame_last_offset;
  int unsigned cover_repeat_two_beats;
  int unsigned cover_new_column_same_region;
  int unsigned cover_mixed;
  int unsigned cover_triggered_longest;
  bit last_event_stream;
  int unsigned cover_new_column;
  int unsigned cover_tot_on;
  int unsigned cover_tot_off;
  int unsigned cover_word_full;
  int unsigned cover_span;
  int unsigned cover_two_words;
  int unsigned cover_truncated;
  int unsigned cover_cap_zero;
  int unsigned cover_silent;
  int unsigned cover_unknown;
  int unsigned cover_saturated_record;

  always #(ClockPeriod / 2) clk = ~clk;

  jr_enc u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .evb_enc_item_valid_i     (item_valid),
      .evb_enc_item_i           (item),
      .enc_evb_item_ready_o     (item_ready),
      .enc_out_valid_o          (out_valid),
      .enc_out_block_o          (out_block),
      .out_enc_ready_i          (out_ready),
      .enc_trig_tag_free_valid_o(free_valid),
      .enc_trig_tag_free_tag_o  (free_tag),
      .enc_cfg_event_sent_o     (event_sent),
      .enc_mon_loss_valid_o     (loss_valid),
      .enc_mon_loss_column_o    (loss_column),
      .enc_mon_loss_cause_o     (loss_cause),
      .enc_mon_loss_count_o     (loss_count)
  );

  function automatic void fail(string message);
    errors++;
    if (errors <= MessagesMax) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected blocks of one event

  function automatic block_t control_block(bit [PayloadBits-1:0] payload);
    control_block.ctrl = 1'b1;
    control_block.payload = payload;
  endfunction

  function automatic void expect_event(test_event event_item);
    enc_model model;
    bit [PayloadBits-1:0] payload;
    int unsigned used;
    int unsigned kept_hits;
    bit truncated;
    int unsigned previous_column;
    int unsigned previous_region;
    int unsigned blocks;
    int unsigned valid_bits;
    free_t free;

    model = new();
    used = 0;
    kept_hits = 0;
    truncated = 0;

    // Event start
    if (!event_item.silent) begin
      payload = '0;
      payload[7:0] = 8'h78;
      payload[13:8] = event_item.tag;
      payload[27:16] = event_item.bcid;
      payload[28] = event_item.busy;
      payload[29] = !event_item.owner;
      payload[30] = event_item.start_reset;
      payload[31] = event_item.tot_present;
      payload[32] = event_item.stream;
      payload[34:33] = event_item.stream ? 2'(event_item.frame_code) : 2'd0;
      expect_blocks.push_back(control_block(payload));
      if (!event_item.owner) begin
        cover_unknown++;
      end
      if (event_item.tot_present) begin
        cover_tot_on++;
      end else begin
        cover_tot_off++;
      end
    end else begin
      cover_silent++;
    end

    // Records, dropped past the size cap of a busy event
    foreach (event_item.records[index]) begin
      test_record record;
      enc_model record_model;
      bit new_column;
      int step_class;
      int unsigned length;
      int unsigned start;
      record = event_item.records[index];
      new_column = (index == 0) || (record.column != previous_column);
      record_model = new();
      step_class = record_model.code_record(
          record,
          new_column,
          new_column ? -1 : int'(previous_region),
          event_item.tot_present,
          event_item.stream,
          event_item.frame_code
      );
      length = record_model.stream.size();
      previous_column = record.column;
      previous_region = record.region;
      if (event_item.silent) begin
        expect_losses.push_back('{record.column, LOSS_TAG_TIMEOUT, record.hits()});
      end else if (event_item.busy && (truncated || (used + length > event_item.size_cap * 64))) begin
        truncated = 1;
        expect_losses.push_back('{record.column, LOSS_TRUNCATED, record.hits()});
      end else begin
        start = used;
        foreach (record_model.stream[bit_index]) begin
          model.stream.push_back(record_model.stream[bit_index]);
        end
        used += length;
        kept_hits += record.hits();
        cover_step[step_class]++;
        if (new_column) begin
          cover_new_column++;
        end
        if (record.hits() == 1) begin
          for (int pixel = 0; pixel < RegionPixels; pixel++) begin
            if (record.hitmap[pixel]) begin
              cover_pixel[pixel]++;
            end
          end
        end
        if (record.hits() == RegionPixels) begin
          cover_all_pixels++;
        end
        if (used % PayloadBits == 0) begin
          cover_word_full++;
        end
        if ((start / PayloadBits) != ((used - 1) / PayloadBits)) begin
          cover_span++;
        end
        if ((used / PayloadBits) - (start / PayloadBits) >= 2) begin
          cover_two_words++;
        end
        if (length == RecordBitsMax) begin
          cover_saturated_record++;
        end
        if (!event_item.stream && (length == TriggeredRecordBitsMax)) begin
          cover_triggered_longest++;
        end
        if (event_item.stream && (record.offset == event_item.frame_length() - 1)) begin
          cover_frame_last_offset++;
        end
        if ((step_class == 3) && (record.hits() > SlotsPerRow)) begin
          cover_repeat_two_beats++;
        end
        if (new_column && (index != 0) &&
            (record.region == event_item.records[index-1].region)) begin
          cover_new_column_same_region++;
        end
      end
    end
    if (event_item.stream) begin
      cover_frame_code[event_item.frame_code]++;
      if (event_item.records.size() == 0) begin
        cover_frame_empty++;
      end
      if (truncated) begin
        cover_frame_truncated++;
      end
    end
    if (!event_item.silent && (events_queued != 0) &&
        (event_item.stream != last_event_stream)) begin
      cover_mixed++;
    end
    last_event_stream = event_item.stream;
    if (truncated) begin
      cover_truncated++;
      if (event_item.size_cap == 0) begin
        cover_cap_zero++;
      end
    end

    // Data blocks, last one padded
    blocks = (used + PayloadBits - 1) / PayloadBits;
    for (int word = 0; word < int'(blocks); word++) begin
      block_t block;
      block.ctrl = 1'b0;
      block.payload = '0;
      for (int bit_index = 0; bit_index < int'(PayloadBits); bit_index++) begin
        if (word * PayloadBits + bit_index < used) begin
          block.payload[bit_index] = model.stream[word*PayloadBits+bit_index];
        end
      end
      if (!event_item.silent) begin
        expect_blocks.push_back(block);
      end
    end
    valid_bits = (used == 0) ? 0 : (((used - 1) % PayloadBits) + 1);

    // Event end
    if (!event_item.silent) begin
      payload = '0;
      payload[7:0] = 8'hB4;
      payload[13:8] = event_item.tag;
      payload[31:16] = (kept_hits > 65535) ? 16'hFFFF : 16'(kept_hits);
      payload[38:32] = 7'(valid_bits);
      payload[40] = truncated;
      payload[41] = event_item.end_reset;
      payload[42] = !event_item.owner;
      payload[59:44] = 16'(blocks);
      expect_blocks.push_back(control_block(payload));
      expect_sent++;
    end
    if (event_item.owner) begin
      free.tag = event_item.tag;
      free.with_block = !event_item.silent;
      expect_frees.push_back(free);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Items for one event

  function automatic void queue_event(test_event event_item);
    evb_item_t start_item;
    evb_item_t end_item;

    start_item = '0;
    start_item.kind = ITEM_START;
    start_item.info.tag = event_item.tag;
    start_item.info.bcid = event_item.bcid;
    start_item.info.busy = event_item.busy;
    start_item.info.tag_unknown = !event_item.owner;
    start_item.info.matrix_reset = event_item.start_reset;
    start_item.info.tot_present = event_item.tot_present;
    start_item.info.stream = event_item.stream;
    start_item.info.frame_code = event_item.stream ? FrameCodeWidth'(event_item.frame_code) : '0;
    start_item.info.silent = event_item.silent;
    start_item.info.free_tag = event_item.owner;
    start_item.size_cap = SizeCapWidth'(event_item.size_cap);
    item_queue.push_back(start_item);

    foreach (event_item.records[index]) begin
      evb_item_t   record_item;
      int unsigned slot;
      record_item = '0;
      record_item.kind = ITEM_RECORD;
      record_item.record.column = CoreColWidth'(event_item.records[index].column);
      record_item.record.region = RegionIndexWidth'(event_item.records[index].region);
      record_item.record.hitmap = event_item.records[index].hitmap;
      record_item.record.offset = BeatTsWidth'(event_item.records[index].offset);
      slot = 0;
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        if (event_item.records[index].hitmap[pixel]) begin
          record_item.record.tot[slot] = TotWidth'(event_item.records[index].tot[pixel]);
          slot++;
        end
      end
      item_queue.push_back(record_item);
    end

    end_item = start_item;
    end_item.kind = ITEM_END;
    end_item.info.busy = 1'b0;
    end_item.info.tot_present = 1'b0;
    end_item.info.matrix_reset = event_item.end_reset;
    end_item.size_cap = '0;
    item_queue.push_back(end_item);

    expect_event(event_item);
    events_queued++;
  endfunction

  // ---------------------------------------------------------------------------
  // Random stimulus

  function automatic test_event new_event(bit owner, bit silent);
    test_event event_item;
    event_item = new();
    event_item.tag = TagWidth'($urandom);
    event_item.bcid = BcidWidth'($urandom);
    event_item.busy = 1'b0;
    event_item.owner = owner;
    event_item.silent = silent;
    event_item.start_reset = ($urandom_range(0, 9) == 0);
    event_item.end_reset = event_item.start_reset || ($urandom_range(0, 9) == 0);
    event_item.tot_present = 1'b1;
    event_item.stream = 1'b0;
    event_item.frame_code = 0;
    event_item.size_cap = 256;
    return event_item;
  endfunction

  // Frame event of an owner read
  function automatic test_event new_frame(int unsigned frame_code);
    test_event event_item;
    event_item = new_event(1, 0);
    event_item.stream = 1'b1;
    event_item.frame_code = frame_code;
    return event_item;
  endfunction

  function automatic test_record new_frame_record(
      int unsigned column, int unsigned region, bit [RegionPixels-1:0] hitmap, int unsigned offset);
    test_record record;
    record = new_record(column, region, hitmap);
    record.offset = offset;
    return record;
  endfunction

  function automatic test_record new_record(int unsigned column, int unsigned region,
                                            bit [RegionPixels-1:0] hitmap);
    test_record record;
    record = new();
    record.column = column;
    record.region = region;
    record.hitmap = hitmap;
    foreach (record.tot[pixel]) begin
      record.tot[pixel] = $urandom_range(0, TotMax);
    end
    return record;
  endfunction

  function automatic bit [RegionPixels-1:0] random_hitmap();
    case ($urandom_range(
        0, 5
    ))
      0: random_hitmap = RegionPixels'(1) << $urandom_range(0, RegionPixels - 1);
      1: random_hitmap = '1;
      2:
      random_hitmap = RegionPixels'($urandom) & RegionPixels'($urandom) & RegionPixels'($urandom);
      default: random_hitmap = RegionPixels'($urandom);
    endcase
    if (random_hitmap == '0) begin
      random_hitmap[$urandom_range(0, RegionPixels-1)] = 1'b1;
    end
  endfunction

  // Columns ascending, regions ascending with steps of every code range
  function automatic void fill_records(test_event event_item, int unsigned count);
    int unsigned column;
    int unsigned region;
    column = $urandom_range(0, 3);
    region = $urandom_range(0, 12);
    for (int index = 0; index < int'(count); index++) begin
      event_item.records.push_back(new_record(column, region, random_hitmap()));
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: region += 1;
        4, 5, 6: region += $urandom_range(2, 9);
        7, 8: region += $urandom_range(10, 60);
        default: region = MaxRegion + 1;
      endcase
      if (region > MaxRegion) begin
        column += $urandom_range(1, 4);
        region = $urandom_range(0, 20);
        if (column >= FullCoreCols) begin
          break;
        end
      end
    end
  endfunction

  // Regions ascending as in fill_records, each with one or more windows in ascending offset
  function automatic void fill_frame_records(test_event event_item, int unsigned count);
    int unsigned column;
    int unsigned region;
    int unsigned length;
    length = event_item.frame_length();
    column = $urandom_range(0, 3);
    region = $urandom_range(0, 12);
    while (event_item.records.size() < count) begin
      int unsigned offset;
      offset = $urandom_range(0, length - 1);
      while (offset < length) begin
        event_item.records.push_back(new_frame_record(column, region, random_hitmap(), offset));
        offset += ($urandom_range(0, 2) == 0) ? 1 : $urandom_range(1, length / 2);
        if ($urandom_range(0, 2) == 0) begin
          break;
        end
      end
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: region += 1;
        4, 5, 6: region += $urandom_range(2, 9);
        7, 8: region += $urandom_range(10, 60);
        default: region = MaxRegion + 1;
      endcase
      if (region > MaxRegion) begin
        column += $urandom_range(1, 4);
        region = $urandom_range(0, 20);
        if (column >= FullCoreCols) begin
          break;
        end
      end
    end
  endfunction

  function automatic test_event random_event();
    test_event   event_item;
    int unsigned kind;
    kind = $urandom_range(0, 19);
    event_item = new_event(kind != 0, kind == 1);
    if ((kind >= 10) && (kind < 16)) begin
      event_item.stream = 1'b1;
      event_item.frame_code = $urandom_range(0, NumFrameCodes - 1);
    end
    event_item.busy = ($urandom_range(0, 3) == 0);
    event_item.tot_present = ($urandom_range(0, 3) != 0);
    case ($urandom_range(
        0, 3
    ))
      0: event_item.size_cap = $urandom_range(0, 3);
      1: event_item.size_cap = $urandom_range(0, 20);
      default: event_item.size_cap = $urandom_range(0, (1 << SizeCapWidth) - 1);
    endcase
    if (event_item.stream) begin
      fill_frame_records(event_item, $urandom_range(0, 3) == 0 ? $urandom_range(0, 3
                         ) : $urandom_range(1, 40));
    end else if (event_item.owner) begin
      fill_records(event_item, $urandom_range(0, 3) == 0 ? $urandom_range(0, 3) : $urandom_range(
                   1, 40));
    end
    return event_item;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed events

  task automatic queue_directed();
    test_event event_item;
    bit [RegionPixels-1:0] hitmap;

    // One hit in each pixel, ToT on and off
    for (int tot_present = 1; tot_present >= 0; tot_present--) begin
      event_item = new_event(1, 0);
      event_item.tot_present = bit'(tot_present);
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        event_item.records.push_back(new_record(3, 2 * pixel, RegionPixels'(1) << pixel));
      end
      queue_event(event_item);
    end

    // All sixteen pixels, ToT on and off
    for (int tot_present = 1; tot_present >= 0; tot_present--) begin
      event_item = new_event(1, 0);
      event_item.tot_present = bit'(tot_present);
      event_item.records.push_back(new_record(0, 0, '1));
      foreach (event_item.records[0].tot[pixel]) begin
        event_item.records[0].tot[pixel] = pixel;
      end
      event_item.records.push_back(new_record(FullCoreCols - 1, MaxRegion, '1));
      queue_event(event_item);
    end

    // Every step range, and new columns at region 0, 8 and 9
    event_item = new_event(1, 0);
    hitmap = 16'h0421;
    event_item.records.push_back(new_record(0, 0, hitmap));
    event_item.records.push_back(new_record(0, 1, hitmap));
    event_item.records.push_back(new_record(0, 3, hitmap));
    event_item.records.push_back(new_record(0, 12, hitmap));
    event_item.records.push_back(new_record(0, 13, hitmap));
    event_item.records.push_back(new_record(0, 23, hitmap));
    event_item.records.push_back(new_record(0, 191, hitmap));
    event_item.records.push_back(new_record(1, 8, hitmap));
    event_item.records.push_back(new_record(2, 9, hitmap));
    event_item.records.push_back(new_record(FullCoreCols - 1, 0, hitmap));
    queue_event(event_item);

    // Events without data, and a discard read
    queue_event(new_event(0, 0));
    queue_event(new_event(1, 0));
    event_item = new_event(1, 1);
    fill_records(event_item, 12);
    queue_event(event_item);

    // Size caps of zero to three words while busy
    for (int cap = 0; cap < 4; cap++) begin
      event_item = new_event(1, 0);
      event_item.busy = 1'b1;
      event_item.size_cap = cap;
      fill_records(event_item, 30);
      queue_event(event_item);
    end

    // Largest records back to back, so one record ends two words
    event_item = new_event(1, 0);
    for (int index = 0; index < 12; index++) begin
      event_item.records.push_back(new_record(index, MaxRegion, '1));
    end
    queue_event(event_item);

    queue_directed_frames();
  endtask

  // Frame events of every length, each between triggered events
  task automatic queue_directed_frames();
    test_event event_item;
    bit [RegionPixels-1:0] hitmap;
    int unsigned last;

    hitmap = 16'h8421;
    for (int code = 0; code < int'(NumFrameCodes); code++) begin
      last = (FrameLengthMin << code) - 1;

      // Every region code, first and last offset, repeats of one- and two-beat records, and a
      // new column that starts at the region the column before ended with
      event_item = new_frame(code);
      event_item.records.push_back(new_frame_record(0, 0, hitmap, 0));
      event_item.records.push_back(new_frame_record(0, 0, '1, 1));
      event_item.records.push_back(new_frame_record(0, 0, hitmap, last));
      event_item.records.push_back(new_frame_record(0, 1, 16'h00ff, 2));
      event_item.records.push_back(new_frame_record(0, 3, hitmap, last));
      event_item.records.push_back(new_frame_record(0, 12, 16'h0f0f, 0));
      event_item.records.push_back(new_frame_record(0, 12, 16'hffff, last / 2));
      event_item.records.push_back(new_frame_record(0, 12, 16'h1000, last));
      event_item.records.push_back(new_frame_record(0, 23, hitmap, 3));
      event_item.records.push_back(new_frame_record(0, 191, hitmap, last));
      event_item.records.push_back(new_frame_record(1, 191, hitmap, 1));
      event_item.records.push_back(new_frame_record(2, 8, hitmap, 0));
      event_item.records.push_back(new_frame_record(2, 8, hitmap, last));
      event_item.records.push_back(new_frame_record(3, 9, '1, last));
      event_item.records.push_back(new_frame_record(FullCoreCols - 1, 0, hitmap, 4));
      queue_event(event_item);

      // Frame without hits, and a triggered event after it
      event_item = new_frame(code);
      event_item.tot_present = bit'(code % 2);
      queue_event(event_item);
      event_item = new_event(1, 0);
      event_item.tot_present = bit'(code % 2);
      fill_records(event_item, 6);
      queue_event(event_item);

      // Size caps of zero to two words while busy
      for (int cap = 0; cap < 3; cap++) begin
        event_item = new_frame(code);
        event_item.busy = 1'b1;
        event_item.size_cap = cap;
        fill_frame_records(event_item, 30);
        queue_event(event_item);
      end
    end

    // Longest frame records: new column, long step, offset of six bits, sixteen hits with ToT
    event_item = new_frame(NumFrameCodes - 1);
    for (int index = 0; index < 4; index++) begin
      event_item.records.push_back(new_frame_record(2 * index, MaxRegion, '1, 63 - index));
      event_item.records.push_back(new_frame_record(2 * index + 1, 30, '1, index));
    end
    queue_event(event_item);

    // Discarded frame
    event_item = new_frame(2);
    event_item.silent = 1'b1;
    fill_frame_records(event_item, 10);
    queue_event(event_item);
  endtask

  // ---------------------------------------------------------------------------
  // Drive and check, one step per clock edge

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      item_valid <= 1'b0;
      out_ready  <= 1'b0;
    end else begin
      // Present items
      if (!item_valid || item_ready) begin
        if ((item_queue.size() != 0) && ($urandom_range(1, 100) <= in_rate)) begin
          item_valid <= 1'b1;
          item <= item_queue.pop_front();
        end else begin
          item_valid <= 1'b0;
          item <= evb_item_t'($urandom);
        end
      end

      // Check each block taken
      if (out_valid && out_ready) begin
        if (expect_blocks.size() == 0) begin
          fail($sformatf("unexpected block %h", out_block));
        end else begin
          block_t expected;
          expected = expect_blocks.pop_front();
          if (out_block !== expected) begin
            fail($sformatf(
                 "block %0d: got %b_%h expected %b_%h",
                 blocks_checked,
                 out_block.ctrl,
                 out_block.payload,
                 expected.ctrl,
                 expected.payload
                 ));
          end
        end
        blocks_checked++;
        last_progress <= cycle;
      end

      // Check tag frees, in event order
      if (free_valid) begin
        if (expect_frees.size() == 0) begin
          fail($sformatf("unexpected tag free %0d", free_tag));
        end else begin
          free_t expected;
          expected = expect_frees.pop_front();
          if (free_tag !== expected.tag) begin
            fail($sformatf("tag free %0d, expected %0d", free_tag, expected.tag));
          end
          if (expected.with_block && !(out_valid && out_ready && out_block.ctrl &&
                                       (out_block.payload[7:0] == 8'hB4))) begin
            fail($sformatf("tag %0d freed without its event end", free_tag));
          end
        end
        frees_checked++;
        last_progress <= cycle;
      end

      if (event_sent) begin
        sent_checked++;
      end

      // Check loss reports
      if (loss_valid) begin
        if (expect_losses.size() == 0) begin
          fail("unexpected loss report");
        end else begin
          loss_t expected;
          expected = expect_losses.pop_front();
          if ((int'(loss_column) != expected.column) || (loss_cause != expected.cause) ||
              (int'(loss_count) != expected.count)) begin
            fail($sformatf(
                 "loss column %0d cause %0d count %0d, expected %0d %0d %0d",
                 loss_column,
                 loss_cause,
                 loss_count,
                 expected.column,
                 expected.cause,
                 expected.count
                 ));
          end
        end
        losses_checked++;
      end

      out_ready <= ($urandom_range(1, 100) <= out_rate);
    end
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (rst_n && (expect_blocks.size() != 0) && (cycle - last_progress > StallLimit)) begin
      $display("ERROR: no block for %0d cycles with %0d expected", StallLimit,
               expect_blocks.size());
      $display("FAIL events=%0d blocks=%0d errors=%0d", events_queued, blocks_checked, errors + 1);
      $fatal(1, "tb_enc hung");
    end
    if (cycle > CycleLimit) begin
      $display("ERROR: cycle limit reached");
      $display("FAIL events=%0d blocks=%0d errors=%0d", events_queued, blocks_checked, errors + 1);
      $fatal(1, "tb_enc hung");
    end
  end

  task automatic wait_drained();
    while ((item_queue.size() != 0) || (expect_blocks.size() != 0) ||
           (expect_frees.size() != 0) || (expect_losses.size() != 0)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    item_queue.delete();
    expect_blocks.delete();
    expect_losses.delete();
    expect_frees.delete();
    expect_sent = sent_checked;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic check_cover(string name, int unsigned count);
    if (count == 0) begin
      fail($sformatf("corner case never reached: %s", name));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    in_rate = 100;
    out_rate = 100;
    last_progress = 0;

    // Assert reset before the first edge, from a random state
    rst_n = 1'b1;
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    repeat ($urandom_range(2, 6)) @(negedge clk);
    rst_n = 1'b1;

    $display("[tb_enc] directed events, full rate");
    queue_directed();
    wait_drained();

    $display("[tb_enc] directed events, random stalls");
    in_rate  = 60;
    out_rate = 40;
    queue_directed();
    wait_drained();

    $display("[tb_enc] random events");
    for (int index = 0; index < int'(RandomEvents); index++) begin
      if (index % 400 == 0) begin
        in_rate  = $urandom_range(30, 100);
        out_rate = ($urandom_range(0, 3) == 0) ? $urandom_range(2, 20) : $urandom_range(50, 100);
        $display("[tb_enc] event %0d: %0d blocks checked, input rate %0d%%, output rate %0d%%",
                 index, blocks_checked, in_rate, out_rate);
      end
      queue_event(random_event());
      while (item_queue.size() > 200) begin
        @(posedge clk);
      end
    end
    wait_drained();

    $display("[tb_enc] reset in mid-event, then the first event after it");
    out_rate = 30;
    for (int index = 0; index < 20; index++) begin
      queue_event(random_event());
    end
    repeat ($urandom_range(50, 300)) @(posedge clk);
    apply_reset(3);
    out_rate = 100;
    queue_directed();
    wait_drained();

    foreach (cover_pixel[pixel]) begin
      check_cover($sformatf("single hit in pixel %0d", pixel), cover_pixel[pixel]);
    end
    check_cover("all sixteen pixels", cover_all_pixels);
    check_cover("step of one", cover_step[0]);
    check_cover("step of two to nine", cover_step[1]);
    check_cover("long step", cover_step[2]);
    check_cover("repeated region", cover_step[3]);
    check_cover("repeated region with two slot rows", cover_repeat_two_beats);
    check_cover("new column at the region the last column ended with",
                cover_new_column_same_region);
    foreach (cover_frame_code[code]) begin
      check_cover($sformatf("frame length code %0d", code), cover_frame_code[code]);
    end
    check_cover("last window offset of a frame", cover_frame_last_offset);
    check_cover("frame without hits", cover_frame_empty);
    check_cover("truncated frame", cover_frame_truncated);
    check_cover("frame and triggered events back to back", cover_mixed);
    check_cover("longest triggered record", cover_triggered_longest);
    check_cover("new column", cover_new_column);
    check_cover("ToT present", cover_tot_on);
    check_cover("ToT suppressed", cover_tot_off);
    check_cover("word exactly full", cover_word_full);
    check_cover("record across words", cover_span);
    check_cover("record ending two words", cover_two_words);
    check_cover("longest record", cover_saturated_record);
    check_cover("truncation", cover_truncated);
    check_cover("size cap zero", cover_cap_zero);
    check_cover("discard read", cover_silent);
    check_cover("unknown tag", cover_unknown);
    if (sent_checked != expect_sent) begin
      fail($sformatf("%0d events sent, expected %0d", sent_checked, expect_sent));
    end

    $display("[tb_enc] %0d events, %0d blocks, %0d losses, %0d tag frees", events_queued,
             blocks_checked, losses_checked, frees_checked);
    $display("[tb_enc] cover: full words %0d, spans %0d, two-word records %0d, truncated %0d",
             cover_word_full, cover_span, cover_two_words, cover_truncated);
    $display("[tb_enc] cover: repeated regions %0d, frames per code %0d %0d %0d %0d, truncated %0d",
             cover_step[3], cover_frame_code[0], cover_frame_code[1], cover_frame_code[2],
             cover_frame_code[3], cover_frame_truncated);
    if (errors == 0) begin
      $display("PASS events=%0d blocks=%0d errors=0", events_queued, blocks_checked);
      $finish;
    end else begin
      $display("FAIL events=%0d blocks=%0d errors=%0d", events_queued, blocks_checked, errors);
      $fatal(1, "tb_enc failed");
    end
  end

endmodule
