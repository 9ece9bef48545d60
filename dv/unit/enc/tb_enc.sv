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
  localparam int unsigned InBufferDepth = 2;
  localparam int unsigned OutBufferDepth = 4;
  localparam int unsigned ToaPhaseMax = PhasesPerBc - 1;
  localparam int unsigned ColumnPixelRows = FullRegionRows * RegionPixelRows;
  localparam int unsigned RunPixelsMax = 16;
  localparam int unsigned ClusteredEvents = 1500;

  // ---------------------------------------------------------------------------
  // Test stimulus

  class test_record;
    int unsigned column;
    int unsigned region;
    bit [RegionPixels-1:0] hitmap;
    int unsigned tot[RegionPixels];
    int unsigned toa[RegionPixels];
    bit store_tot;
    bit store_toa;
    int unsigned offset;
    bit last;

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
    bit toa_present;
    bit stream;
    bit clustered;
    int unsigned frame_code;
    int unsigned size_cap;
    test_record records[$];

    function int unsigned frame_length();
      return FrameLengthMin << frame_code;
    endfunction
  endclass

  // Run of a clustered event and the item of the record that ends it
  class cluster_run;
    int unsigned pixel_col;
    int unsigned start;
    int unsigned length;
    int unsigned tot[$];
    int unsigned toa[$];
  endclass

  class cluster_item;
    int unsigned column;
    cluster_run runs[$];

    function int unsigned hits();
      hits = 0;
      foreach (runs[index]) begin
        hits += runs[index].length;
      end
    endfunction

    // Keep runs in ascending pixel column, and ascending row within one
    function void order();
      for (int index = 1; index < runs.size(); index++) begin
        for (int place = index; place > 0; place--) begin
          cluster_run below;
          cluster_run above;
          below = runs[place-1];
          above = runs[place];
          if ((below.pixel_col > above.pixel_col) ||
              ((below.pixel_col == above.pixel_col) && (below.start > above.start))) begin
            runs[place-1] = above;
            runs[place]   = below;
          end
        end
      end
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

  // What the cycle rule needs to know of an item
  typedef struct {
    evb_item_kind_e kind;
    bit silent;
    bit free_tag;
    bit kept;
    int unsigned length;
    bit item;
    int unsigned hits;
  } item_time_t;

  // Output buffer entry as the cycle rule sees it
  typedef struct {
    bit marker;
    bit free_tag;
    bit event_end;
  } out_time_t;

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
                             bit toa_present, bit stream = 0, int unsigned frame_code = 0);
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
            put(record.store_tot ? record.tot[pixel] : 0, TotWidth);
          end
        end
      end
      if (toa_present) begin
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (record.hitmap[pixel]) begin
            put(record.store_toa ? record.toa[pixel] : ToaAbsent, ToaWidth);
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
  logic [LossReportWidth-1:0] loss_count;

  evb_item_t item_queue[$];
  item_time_t time_queue[$];
  item_time_t item_time;
  item_time_t event_times[$];
  item_time_t end_time;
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

  // Cycle rule: input buffer, code stages, packer input register and output buffer
  bit model_active;
  item_time_t model_in[$];
  bit model_stage_valid[4];
  item_time_t model_stage[4];
  bit model_pack_valid;
  item_time_t model_pack;
  int unsigned model_pack_part;
  bit model_pack_new;
  int unsigned model_fill;
  out_time_t model_out[$];
  int unsigned cycles_checked;
  int unsigned stall_cycles;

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
  int unsigned cover_toa_on;
  int unsigned cover_toa_off;
  int unsigned cover_both_fields;
  int unsigned cover_tot_zero;
  int unsigned cover_toa_absent;
  int unsigned cover_toa_stored_unsent;
  int unsigned cover_tot_stored_unsent;
  int unsigned cover_part_max;
  int unsigned cover_part_over;
  int unsigned cover_two_parts;
  int unsigned cover_two_parts_dropped;
  int unsigned cover_two_parts_stalled;
  int unsigned cover_part_word_edge[3];
  int unsigned cover_end_word_edge[3];
  int unsigned cover_cap_at_end;
  int unsigned cover_cap_over_end;
  int unsigned cover_cap_in_second_part;
  int unsigned cover_cap_at_part;
  int unsigned cover_clustered;
  int unsigned cover_run_step[3];
  int unsigned cover_run_sixteen;
  int unsigned cover_item_one_run;
  int unsigned cover_item_most_runs;
  int unsigned cover_empty_item;
  int unsigned cover_item_three_parts;
  int unsigned cover_cap_in_item;
  int unsigned cover_end_item[2];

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
    event_times.delete();
    end_time = '{ITEM_END, 1'b0, 1'b0, 1'b0, 0, 1'b0, 0};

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
      payload[35] = event_item.toa_present;
      payload[36] = event_item.clustered;
      expect_blocks.push_back(control_block(payload));
      if (!event_item.owner) begin
        cover_unknown++;
      end
      if (event_item.tot_present) begin
        cover_tot_on++;
      end else begin
        cover_tot_off++;
      end
      if (event_item.toa_present) begin
        cover_toa_on++;
      end else begin
        cover_toa_off++;
      end
      if (event_item.tot_present && event_item.toa_present) begin
        cover_both_fields++;
      end
    end else begin
      cover_silent++;
    end

    // Items of runs in a clustered event, or else records, dropped past the size cap of a busy
    // event
    if (event_item.clustered && !event_item.silent) begin
      expect_items(event_item, model, used, kept_hits, truncated);
    end
    foreach (event_item.records[index]) begin
      test_record record;
      enc_model record_model;
      bit new_column;
      int step_class;
      int unsigned length;
      int unsigned start;
      if (event_item.clustered && !event_item.silent) begin
        break;
      end
      record = event_item.records[index];
      new_column = (index == 0) || (record.column != previous_column);
      record_model = new();
      step_class = record_model.code_record(
          record,
          new_column,
          new_column ? -1 : int'(previous_region),
          event_item.tot_present,
          event_item.toa_present,
          event_item.stream,
          event_item.frame_code
      );
      length = record_model.stream.size();
      previous_column = record.column;
      previous_region = record.region;
      event_times.push_back('{ITEM_RECORD, event_item.silent, 1'b0, 1'b0, length, 1'b0, 0});
      if (event_item.silent) begin
        expect_losses.push_back('{record.column, LOSS_TAG_TIMEOUT, record.hits()});
        if (length > PackPartBitsMax) begin
          cover_two_parts_dropped++;
        end
      end else if (event_item.busy && (truncated || (used + length > event_item.size_cap * 64))) begin
        if (!truncated && (length > PackPartBitsMax)) begin
          cover_two_parts_dropped++;
          if (used + PackPartBitsMax <= event_item.size_cap * 64) begin
            cover_cap_in_second_part++;
          end
          if (used + PackPartBitsMax == event_item.size_cap * 64) begin
            cover_cap_at_part++;
          end
          if (used + length == event_item.size_cap * 64 + 1) begin
            cover_cap_over_end++;
          end
        end
        truncated = 1;
        expect_losses.push_back('{record.column, LOSS_TRUNCATED, record.hits()});
      end else begin
        event_times[$].kept = 1'b1;
        cover_record_fields(event_item, record);
        if (length == PackPartBitsMax) begin
          cover_part_max++;
        end
        if (length == PackPartBitsMax + 1) begin
          cover_part_over++;
        end
        if (length > PackPartBitsMax) begin
          cover_two_parts++;
          for (int edge_index = 0; edge_index < 3; edge_index++) begin
            if ((used + PackPartBitsMax + PayloadBits + 1 - edge_index) % PayloadBits == 0) begin
              cover_part_word_edge[edge_index]++;
            end
            if ((used + length + PayloadBits + 1 - edge_index) % PayloadBits == 0) begin
              cover_end_word_edge[edge_index]++;
            end
          end
          if (event_item.busy && (used + length == event_item.size_cap * 64)) begin
            cover_cap_at_end++;
          end
        end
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
  // Reference cluster stage, written from the run definition: runs are found on whole pixel
  // columns of a core column, and each is given to the record that ends it

  function automatic void find_items(test_event event_item, ref cluster_item items[$]);
    int unsigned count;
    int first;
    count = event_item.records.size();
    items.delete();
    for (int index = 0; index <= int'(count); index++) begin
      cluster_item item;
      item = new();
      item.column = (count == 0) ? 0 : event_item.records[(index < int'(count)) ? index : count - 1].column;
      items.push_back(item);
    end
    first = 0;
    while (first < int'(count)) begin
      int last_index;
      int owner[CorePixelCols][ColumnPixelRows];
      int unsigned column;
      column = event_item.records[first].column;
      last_index = first;
      while ((last_index + 1 < int'(count)) && (event_item.records[last_index+1].column == column)) begin
        last_index++;
      end
      foreach (owner[pixel_col, row]) begin
        owner[pixel_col][row] = -1;
      end
      for (int index = first; index <= last_index; index++) begin
        test_record record;
        record = event_item.records[index];
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (record.hitmap[pixel]) begin
            owner[4*(record.region%2)+pixel%4][4*(record.region/2)+pixel/4] = index;
          end
        end
      end

      // Cut every pixel column into runs of at most 16
      for (int pixel_col = 0; pixel_col < CorePixelCols; pixel_col++) begin
        int row;
        row = 0;
        while (row < ColumnPixelRows) begin
          if (owner[pixel_col][row] >= 0) begin
            cluster_run run;
            int end_row;
            int ender;
            test_record last_record;
            run = new();
            run.pixel_col = pixel_col;
            run.start = row;
            run.length = 0;
            while ((row < ColumnPixelRows) && (owner[pixel_col][row] >= 0) &&
                   (run.length < RunPixelsMax)) begin
              test_record record;
              int pixel;
              record = event_item.records[owner[pixel_col][row]];
              pixel  = 4 * (row % 4) + pixel_col % 4;
              run.tot.push_back(record.store_tot ? record.tot[pixel] : 0);
              run.toa.push_back(record.store_toa ? record.toa[pixel] : ToaAbsent);
              run.length++;
              row++;
            end

            // A run ends in its last record when it stops inside it or reaches 16, else at
            // the next record of its region column or the column's last record
            end_row = run.start + run.length - 1;
            ender = owner[pixel_col][end_row];
            last_record = event_item.records[ender];
            if ((run.length < RunPixelsMax) && (end_row % 4 == 3) && !last_record.last) begin
              int found;
              found = -1;
              for (int index = ender + 1; index <= last_index; index++) begin
                if (event_item.records[index].region % 2 == last_record.region % 2) begin
                  found = index;
                  break;
                end
              end
              if ((found < 0) && event_item.records[last_index].last) begin
                found = last_index;
              end
              ender = (found < 0) ? int'(count) : found;
            end
            items[ender].runs.push_back(run);
          end else begin
            row++;
          end
        end
      end
      first = last_index + 1;
    end
    foreach (items[index]) begin
      items[index].order();
    end
  endfunction

  // Code the run records of a clustered event's items and apply the size cap per item
  function automatic void expect_items(test_event event_item, enc_model model,
                                       ref int unsigned used, ref int unsigned kept_hits,
                                       ref bit truncated);
    cluster_item items[$];
    int unsigned reference[CorePixelCols];
    int sent_column;
    int reference_column;
    bit earlier_kept;
    sent_column = -1;
    reference_column = -1;
    earlier_kept = 0;
    find_items(event_item, items);
    foreach (items[index]) begin
      cluster_item item;
      enc_model item_model;
      int unsigned length;
      int unsigned hits;
      bit kept;
      item = items[index];
      item_model = new();
      foreach (item.runs[run_index]) begin
        cluster_run  run;
        int unsigned step;
        run = item.runs[run_index];
        if (int'(item.column) != reference_column) begin
          foreach (reference[pixel_col]) begin
            reference[pixel_col] = 0;
          end
          reference_column = item.column;
        end
        item_model.put(int'(item.column) != sent_column, 1);
        if (int'(item.column) != sent_column) begin
          item_model.put(item.column, CoreColWidth);
          sent_column = item.column;
        end
        item_model.put(run.pixel_col, 3);
        step = run.start - reference[run.pixel_col];
        if (step == 0) begin
          item_model.put(0, 2);
          cover_run_step[0]++;
        end else if (step <= 8) begin
          item_model.put(1, 2);
          item_model.put(step - 1, 3);
          cover_run_step[1]++;
        end else begin
          item_model.put(1, 1);
          item_model.put(step, 9);
          cover_run_step[2]++;
        end
        if (run.length <= 4) begin
          item_model.put(0, 1);
          item_model.put(run.length - 1, 2);
        end else begin
          item_model.put(1, 1);
          item_model.put(run.length - 1, 4);
        end
        if (event_item.tot_present) begin
          foreach (run.tot[pixel]) begin
            item_model.put(run.tot[pixel], TotWidth);
          end
        end
        if (event_item.toa_present) begin
          foreach (run.toa[pixel]) begin
            item_model.put(run.toa[pixel], ToaWidth);
          end
        end
        reference[run.pixel_col] = run.start + run.length;
        if (run.length == RunPixelsMax) begin
          cover_run_sixteen++;
        end
      end
      length = item_model.stream.size();
      hits   = item.hits();

      // Keep or drop the whole item
      kept   = !(event_item.busy && (truncated || (used + length > event_item.size_cap * 64)));
      if (kept) begin
        foreach (item_model.stream[bit_index]) begin
          model.stream.push_back(item_model.stream[bit_index]);
        end
        used += length;
        kept_hits += hits;
        if (hits != 0) begin
          earlier_kept = 1;
        end
      end else if (hits != 0) begin
        if (!truncated && earlier_kept && (length > PackPartBitsMax)) begin
          cover_cap_in_item++;
        end
        truncated = 1;
        expect_losses.push_back('{item.column, LOSS_TRUNCATED, hits});
      end

      if (index < int'(event_item.records.size())) begin
        event_times.push_back('{ITEM_RECORD, 1'b0, 1'b0, kept, length, 1'b1, hits});
      end else begin
        end_time = '{ITEM_END, 1'b0, event_item.owner, kept, length, 1'b1, hits};
        if (hits != 0) begin
          cover_end_item[kept]++;
        end
      end
      if (item.runs.size() == 1) begin
        cover_item_one_run++;
      end
      if (item.runs.size() == 16) begin
        cover_item_most_runs++;
      end
      if (hits == 0) begin
        cover_empty_item++;
      end
      if (kept && (length > 2 * PackPartBitsMax)) begin
        cover_item_three_parts++;
      end
    end
    cover_clustered++;
  endfunction

  // Count the stored and sent field combinations of a kept record
  function automatic void cover_record_fields(test_event event_item, test_record record);
    if (event_item.tot_present && !record.store_tot) begin
      cover_tot_zero++;
    end
    if (event_item.toa_present && !record.store_toa) begin
      cover_toa_absent++;
    end
    if (!event_item.tot_present && record.store_tot) begin
      cover_tot_stored_unsent++;
    end
    if (!event_item.toa_present && record.store_toa) begin
      cover_toa_stored_unsent++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Items for one event

  function automatic void queue_event(test_event event_item);
    evb_item_t start_item;
    evb_item_t end_item;

    expect_event(event_item);

    start_item = '0;
    start_item.kind = ITEM_START;
    start_item.info.tag = event_item.tag;
    start_item.info.bcid = event_item.bcid;
    start_item.info.busy = event_item.busy;
    start_item.info.tag_unknown = !event_item.owner;
    start_item.info.matrix_reset = event_item.start_reset;
    start_item.info.tot_present = event_item.tot_present;
    start_item.info.toa_present = event_item.toa_present;
    start_item.info.stream = event_item.stream;
    start_item.info.frame_code = event_item.stream ? FrameCodeWidth'(event_item.frame_code) : '0;
    start_item.info.clustered = event_item.clustered;
    start_item.info.silent = event_item.silent;
    start_item.info.free_tag = event_item.owner;
    start_item.size_cap = SizeCapWidth'(event_item.size_cap);
    item_queue.push_back(start_item);
    time_queue.push_back('{ITEM_START, event_item.silent, 1'b0, 1'b0, 0, 1'b0, 0});

    // Slots hold the stored ToT fields, then the stored ToA fields, and junk past them
    foreach (event_item.records[index]) begin
      evb_item_t   record_item;
      test_record  record;
      int unsigned slot;
      record = event_item.records[index];
      record_item = '0;
      record_item.kind = ITEM_RECORD;
      record_item.record.column = CoreColWidth'(record.column);
      record_item.record.region = RegionIndexWidth'(record.region);
      record_item.record.hitmap = record.hitmap;
      record_item.record.offset = BeatTsWidth'(record.offset);
      record_item.record.column_last = record.last;
      record_item.record.layout.tot = record.store_tot;
      record_item.record.layout.toa = record.store_toa;
      foreach (record_item.record.slots[junk]) begin
        record_item.record.slots[junk] = TotWidth'($urandom);
      end
      slot = 0;
      if (record.store_tot) begin
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (record.hitmap[pixel]) begin
            record_item.record.slots[slot] = TotWidth'(record.tot[pixel]);
            slot++;
          end
        end
      end
      if (record.store_toa) begin
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (record.hitmap[pixel]) begin
            record_item.record.slots[slot] = ToaWidth'(record.toa[pixel]);
            slot++;
          end
        end
      end
      item_queue.push_back(record_item);
      time_queue.push_back(event_times[index]);
    end

    end_item = start_item;
    end_item.kind = ITEM_END;
    end_item.info.busy = 1'b0;
    end_item.info.tot_present = 1'b0;
    end_item.info.toa_present = 1'b0;
    end_item.info.matrix_reset = event_item.end_reset;
    end_item.size_cap = '0;
    item_queue.push_back(end_item);
    end_time.kind = ITEM_END;
    end_time.silent = event_item.silent;
    end_time.free_tag = event_item.owner;
    time_queue.push_back(end_time);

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
    event_item.toa_present = 1'b0;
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
      record.toa[pixel] = $urandom_range(0, ToaPhaseMax);
    end
    record.store_tot = 1'b1;
    record.store_toa = 1'b0;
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

  // Rows stored with or without ToT and ToA, mostly as the event sends them
  function automatic void random_layouts(test_event event_item);
    foreach (event_item.records[index]) begin
      event_item.records[index].store_tot = ($urandom_range(0, 3) == 0) ? bit'($urandom) :
          event_item.tot_present;
      event_item.records[index].store_toa = ($urandom_range(0, 3) == 0) ? bit'($urandom) :
          event_item.toa_present;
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
    event_item.toa_present = ($urandom_range(0, 1) != 0);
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
    random_layouts(event_item);
    return event_item;
  endfunction

  // ---------------------------------------------------------------------------
  // Clustered events

  // Records of one core column from its hit pixels, in ascending region, the last one marked
  function automatic void add_column(test_event event_item, int unsigned column,
                                     bit hit[CorePixelCols][ColumnPixelRows]);
    int first;
    first = event_item.records.size();
    for (int region = 0; region < 2 * FullRegionRows; region++) begin
      bit [RegionPixels-1:0] hitmap;
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        hitmap[pixel] = hit[4*(region%2)+pixel%4][4*(region/2)+pixel/4];
      end
      if (hitmap != '0) begin
        test_record record;
        record = new_record(column, region, hitmap);
        record.store_tot = ($urandom_range(0, 7) == 0) ? bit'($urandom) : event_item.tot_present;
        record.store_toa = ($urandom_range(0, 7) == 0) ? bit'($urandom) : event_item.toa_present;
        event_item.records.push_back(record);
      end
    end
    if (int'(event_item.records.size()) > first) begin
      event_item.records[$].last = 1'b1;
    end
  endfunction

  // Hit pixels of one core column in a band of rows: vertical clusters, single pixels, long
  // columns cut at 16, whole regions, or every other row
  function automatic void random_column(test_event event_item, int unsigned column);
    bit hit[CorePixelCols][ColumnPixelRows];
    int unsigned base;
    int unsigned span;
    foreach (hit[pixel_col, row]) begin
      hit[pixel_col][row] = 1'b0;
    end
    span = ($urandom_range(0, 3) == 0) ? $urandom_range(4, 96) : $urandom_range(4, 24);
    case ($urandom_range(
        0, 3
    ))
      0: base = 0;
      1: base = ColumnPixelRows - span;
      default: base = $urandom_range(0, ColumnPixelRows - span);
    endcase
    case ($urandom_range(
        0, 7
    ))
      0: begin
        for (int pixel_col = 0; pixel_col < CorePixelCols; pixel_col++) begin
          if ($urandom_range(0, 1) == 0) begin
            int unsigned start;
            start = base + $urandom_range(0, span / 2);
            for (int row = start; row < int'(base + span); row++) begin
              hit[pixel_col][row] = 1'b1;
            end
          end
        end
      end
      1: begin
        for (int row = base; row < int'(base + span); row += 2) begin
          for (int pixel_col = 0; pixel_col < CorePixelCols; pixel_col++) begin
            hit[pixel_col][row] = 1'b1;
          end
        end
      end
      2: begin
        for (int index = 0; index < int'(span); index++) begin
          hit[$urandom_range(0, CorePixelCols-1)][base+$urandom_range(0, span-1)] = 1'b1;
        end
      end
      default: begin
        for (int cluster = 0; cluster < int'($urandom_range(1, 6)); cluster++) begin
          int unsigned pixel_col;
          int unsigned start;
          int unsigned length;
          pixel_col = $urandom_range(0, CorePixelCols - 1);
          length = $urandom_range(1, 20);
          start = base + $urandom_range(0, span - 1);
          for (
              int row = start; (row < int'(start + length)) && (row < int'(base + span)); row++
          ) begin
            hit[pixel_col][row] = 1'b1;
            if ((pixel_col + 1 < CorePixelCols) && ($urandom_range(0, 3) == 0)) begin
              hit[pixel_col+1][row] = 1'b1;
            end
          end
        end
      end
    endcase
    add_column(event_item, column, hit);
  endfunction

  function automatic test_event clustered_event();
    test_event   event_item;
    int unsigned column;
    event_item = new_event(1, 0);
    event_item.clustered = 1'b1;
    event_item.silent = ($urandom_range(0, 15) == 0);
    event_item.busy = ($urandom_range(0, 2) == 0);
    event_item.tot_present = ($urandom_range(0, 3) != 0);
    event_item.toa_present = ($urandom_range(0, 1) != 0);
    case ($urandom_range(
        0, 3
    ))
      0: event_item.size_cap = $urandom_range(0, 4);
      1: event_item.size_cap = $urandom_range(0, 30);
      default: event_item.size_cap = $urandom_range(0, (1 << SizeCapWidth) - 1);
    endcase
    column = $urandom_range(0, 8);
    for (int index = 0; index < int'($urandom_range(0, 3)); index++) begin
      random_column(event_item, column);
      column += $urandom_range(1, 12);
      if (column >= FullCoreCols) begin
        break;
      end
    end

    // A matrix reset cuts the event before its last record
    if ((event_item.records.size() != 0) && ($urandom_range(0, 7) == 0)) begin
      event_item.records[$].last = 1'b0;
      event_item.end_reset = 1'b1;
    end
    return event_item;
  endfunction

  // Runs across regions, cut at 16, at the first and last rows, the item of 16 runs, a full
  // core column, and runs ended by the event end
  task automatic queue_directed_clusters();
    test_event event_item;
    bit hit[CorePixelCols][ColumnPixelRows];

    for (int flags = 0; flags < 4; flags++) begin
      event_item = new_event(1, 0);
      event_item.clustered = 1'b1;
      event_item.tot_present = bit'(flags[1]);
      event_item.toa_present = bit'(flags[0]);
      foreach (hit[pixel_col, row]) begin
        hit[pixel_col][row] = 1'b0;
      end
      for (int row = 2; row <= 6; row++) begin
        hit[0][row] = 1'b1;
      end
      for (int row = 0; row < 16; row++) begin
        hit[1][row] = 1'b1;
      end
      for (int row = 0; row < 17; row++) begin
        hit[2][row] = 1'b1;
      end
      for (int row = 0; row < 32; row++) begin
        hit[3][row] = 1'b1;
      end
      for (int row = 5; row < 40; row += 3) begin
        hit[4][row] = 1'b1;
      end
      for (int row = ColumnPixelRows - 4; row < ColumnPixelRows; row++) begin
        hit[7][row] = 1'b1;
      end
      hit[6][0] = 1'b1;
      hit[6][ColumnPixelRows-1] = 1'b1;
      add_column(event_item, flags, hit);
      queue_event(event_item);
    end

    // Sixteen runs in the item of one record: four open runs of each region column below it,
    // and two runs of its own in each pixel column
    for (int region_col = 0; region_col < 2; region_col++) begin
      event_item = new_event(1, 0);
      event_item.clustered = 1'b1;
      event_item.toa_present = 1'b1;
      foreach (hit[pixel_col, row]) begin
        hit[pixel_col][row] = 1'b0;
      end
      for (int pixel_col = 0; pixel_col < CorePixelCols; pixel_col++) begin
        for (int row = 40 - 15; row < 40; row++) begin
          hit[pixel_col][row] = 1'b1;
        end
      end
      for (int index = 0; index < 4; index++) begin
        hit[4*region_col+index][44] = 1'b1;
        hit[4*region_col+index][46] = 1'b1;
      end
      add_column(event_item, 10 + region_col, hit);
      queue_event(event_item);
    end

    // Every pixel of a core column, then the same cut by a matrix reset
    for (int cut = 0; cut < 2; cut++) begin
      event_item = new_event(1, 0);
      event_item.clustered = 1'b1;
      event_item.busy = 1'b1;
      event_item.size_cap = 4000;
      foreach (hit[pixel_col, row]) begin
        hit[pixel_col][row] = 1'b1;
      end
      add_column(event_item, FullCoreCols - 1, hit);
      if (cut != 0) begin
        event_item.records[$].last = 1'b0;
        event_item.end_reset = 1'b1;
      end
      queue_event(event_item);
    end

    // Runs left open by a matrix reset, ended by the event end and dropped by the cap, with
    // and without a kept item before them
    for (int cap = 0; cap < 2; cap++) begin
      event_item = new_event(1, 0);
      event_item.clustered = 1'b1;
      event_item.busy = 1'b1;
      event_item.size_cap = cap;
      foreach (hit[pixel_col, row]) begin
        hit[pixel_col][row] = 1'b0;
      end
      hit[0][1] = 1'b1;
      for (int pixel_col = 0; pixel_col < CorePixelCols; pixel_col++) begin
        for (int row = 10; row < 24; row++) begin
          hit[pixel_col][row] = 1'b1;
        end
      end
      add_column(event_item, 20, hit);
      event_item.records[$].last = 1'b0;
      event_item.end_reset = 1'b1;
      queue_event(event_item);
    end

    // A clustered event without records, and one of an unknown tag
    event_item = new_event(1, 0);
    event_item.clustered = 1'b1;
    queue_event(event_item);
    event_item = new_event(0, 0);
    event_item.clustered = 1'b1;
    queue_event(event_item);
  endtask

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

    // Largest records back to back, so one record ends two words, without and with ToA
    for (int toa_present = 0; toa_present < 2; toa_present++) begin
      event_item = new_event(1, 0);
      event_item.toa_present = bit'(toa_present);
      for (int index = 0; index < 12; index++) begin
        event_item.records.push_back(new_record(index, MaxRegion, '1));
        event_item.records[index].store_toa = bit'(toa_present);
      end
      queue_event(event_item);
    end

    queue_directed_frames();
    queue_directed_toa();
  endtask

  // Coded length of a record that starts a new core column
  function automatic int unsigned new_column_length(test_record record, bit tot_present,
                                                    bit toa_present);
    enc_model record_model;
    record_model = new();
    void'(record_model.code_record(record, 1'b1, -1, tot_present, toa_present));
    return record_model.stream.size();
  endfunction

  // Record of a new core column with exactly the given coded length, both fields sent
  function automatic test_record record_of_length(int unsigned column, int unsigned length);
    test_record record;
    for (int attempt = 0; attempt < 20000; attempt++) begin
      bit [RegionPixels-1:0] hitmap;
      hitmap = RegionPixels'($urandom) | RegionPixels'($urandom);
      if (hitmap == '0) begin
        continue;
      end
      record = new_record(column, $urandom_range(0, MaxRegion), hitmap);
      record.store_toa = 1'b1;
      if (new_column_length(record, 1'b1, 1'b1) == length) begin
        return record;
      end
    end
    fail($sformatf("no record of %0d bits found", length));
    return record;
  endfunction

  function automatic bit [RegionPixels-1:0] hitmap_of(int unsigned hits);
    bit [RegionPixels-1:0] hitmap;
    hitmap = '0;
    while (int'($countones(
        hitmap
    )) < int'(hits)) begin
      hitmap[$urandom_range(0, RegionPixels-1)] = 1'b1;
    end
    return hitmap;
  endfunction

  // ToT and ToA present or not, rows stored with and without them, records of one and two
  // parts, and the size cap at the part boundary and at the word boundaries near it
  task automatic queue_directed_toa();
    test_event event_item;
    test_record long_record;
    int unsigned hit_counts[6] = '{1, 4, 8, 9, 12, 16};
    int unsigned part_lengths[4] = '{
        PackPartBitsMax - 1,
        PackPartBitsMax,
        PackPartBitsMax + 1,
        PackPartBitsMax + 2
    };

    // Every stored layout under every pair of event flags
    for (int flags = 0; flags < 4; flags++) begin
      event_item = new_event(1, 0);
      event_item.tot_present = bit'(flags[1]);
      event_item.toa_present = bit'(flags[0]);
      for (int layout = 0; layout < 4; layout++) begin
        foreach (hit_counts[index]) begin
          test_record record;
          record = new_record(layout, 2 * index + layout, hitmap_of(hit_counts[index]));
          record.store_tot = bit'(layout[1]);
          record.store_toa = bit'(layout[0]);
          event_item.records.push_back(record);
        end
      end
      queue_event(event_item);
    end

    // Records just under, at and over the part size, back to back
    event_item = new_event(1, 0);
    event_item.toa_present = 1'b1;
    for (int round = 0; round < 3; round++) begin
      foreach (part_lengths[index]) begin
        event_item.records.push_back(record_of_length(4 * round + index, part_lengths[index]));
      end
    end
    queue_event(event_item);

    // Size cap around a long record: its end, or its part boundary, one bit before, at and one
    // bit after a word boundary, with every cap from its first word to past its last
    for (int long_index = 0; long_index < 2; long_index++) begin
      long_record = record_of_length(40, (long_index == 0) ? 175 : PackPartBitsMax + 13);
      long_record.region = MaxRegion;
      for (int anchor = 0; anchor < 2; anchor++) begin
        for (int edge_index = 0; edge_index < 3; edge_index++) begin
          test_record prefix[$];
          int unsigned used;
          int unsigned point;
          int unsigned long_length;
          long_length = new_column_length(long_record, 1'b1, 1'b1);

          // Random prefixes in new columns until the anchor lands on the wanted bit
          for (int attempt = 0; attempt < 20000; attempt++) begin
            prefix.delete();
            used = 0;
            for (int column = 0; column < int'($urandom_range(1, 4)); column++) begin
              test_record record;
              record = new_record(column, $urandom_range(0, MaxRegion), random_hitmap());
              record.store_tot = bit'($urandom);
              record.store_toa = bit'($urandom);
              prefix.push_back(record);
              used += new_column_length(record, 1'b1, 1'b1);
            end
            point = used + ((anchor == 0) ? long_length : PackPartBitsMax);
            if ((point + PayloadBits + 1 - edge_index) % PayloadBits == 0) begin
              break;
            end
          end
          for (
              int cap = int'((used + PayloadBits - 1) / PayloadBits);
              cap <= int'((used + long_length + PayloadBits - 1) / PayloadBits) + 1;
              cap++
          ) begin
            test_record tail;
            event_item = new_event(1, 0);
            event_item.toa_present = 1'b1;
            event_item.busy = 1'b1;
            event_item.size_cap = cap;
            foreach (prefix[index]) begin
              event_item.records.push_back(prefix[index]);
            end
            event_item.records.push_back(long_record);
            tail = new_record(41, 7, 16'h0100);
            event_item.records.push_back(tail);
            queue_event(event_item);
          end
        end
      end
    end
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
    event_item.toa_present = 1'b1;
    for (int index = 0; index < 4; index++) begin
      event_item.records.push_back(new_frame_record(2 * index, MaxRegion, '1, 63 - index));
      event_item.records.push_back(new_frame_record(2 * index + 1, 30, '1, index));
    end
    foreach (event_item.records[index]) begin
      event_item.records[index].store_toa = bit'(index % 3 != 2);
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
          item_time <= time_queue.pop_front();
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

  // ---------------------------------------------------------------------------
  // Cycle rule of the encoder, from the encoder, packer and encoder stall rows

  // Steps of a record or item; for an event end, the steps of its item before the end itself
  function automatic int unsigned part_count(item_time_t entry);
    if (entry.kind == ITEM_END) begin
      if (!entry.item || (entry.hits == 0)) begin
        return 0;
      end
      return entry.kept ? (entry.length + PackPartBitsMax - 1) / PackPartBitsMax : 1;
    end
    if (!entry.kept || (entry.length <= PackPartBitsMax)) begin
      return 1;
    end
    return (entry.length + PackPartBitsMax - 1) / PackPartBitsMax;
  endfunction

  function automatic int unsigned part_length(item_time_t entry, int unsigned part);
    if (part + 1 < part_count(entry)) begin
      return PackPartBitsMax;
    end
    return entry.length - part * PackPartBitsMax;
  endfunction

  function automatic void check_cycle(string name, logic seen, bit expected);
    if (seen !== expected) begin
      fail($sformatf("cycle rule: %s is %b, expected %b", name, seen, expected));
    end
  endfunction

  function automatic void reset_model();
    model_active = 1'b0;
    model_in.delete();
    foreach (model_stage_valid[stage]) begin
      model_stage_valid[stage] = 1'b0;
    end
    model_pack_valid = 1'b0;
    model_pack_part = 0;
    model_pack_new = 1'b0;
    model_fill = 0;
    model_out.delete();
  endfunction

  function automatic void step_model();
    bit        in_ready;
    bit        leave;
    bit        room;
    bit        emit;
    bit        take;
    bit        move;
    out_time_t entry;

    // Outputs of this cycle
    in_ready = model_active && (model_in.size() < InBufferDepth);
    leave = (model_out.size() != 0) && (model_out[0].marker || out_ready);
    check_cycle("input ready", item_ready, in_ready);
    check_cycle("block valid", out_valid, (model_out.size() != 0) && !model_out[0].marker);
    check_cycle("tag free", free_valid, leave && model_out[0].free_tag);
    check_cycle("event sent", event_sent, leave && model_out[0].event_end && !model_out[0].marker);
    check_cycle("loss report", loss_valid,
                model_pack_new && !model_pack.kept && (model_pack.kind != ITEM_START) &&
                (model_pack.item ? (model_pack.hits != 0) : (model_pack.kind == ITEM_RECORD)));
    cycles_checked++;

    // Packer step: second block, partial last block, or the next part of its input
    room  = model_active && (model_out.size() < OutBufferDepth);
    emit  = 1'b0;
    take  = 1'b0;
    entry = '{1'b0, 1'b0, 1'b0};
    if (model_fill >= PayloadBits) begin
      emit = room;
      if (room) begin
        model_fill -= PayloadBits;
      end
    end else if (model_pack_valid && (model_pack.kind == ITEM_END) &&
                 (model_pack_part >= part_count(
            model_pack
        )) && (model_fill != 0)) begin
      emit = room;
      if (room) begin
        model_fill = 0;
      end
    end else if (model_pack_valid) begin
      case ((model_pack.kind == ITEM_END) && (model_pack_part < part_count(
          model_pack
      )) ? ITEM_RECORD : model_pack.kind)
        ITEM_START: begin
          take = model_pack.silent || room;
          emit = !model_pack.silent && room;
        end
        ITEM_RECORD: begin
          if (!model_pack.kept) begin
            take = 1'b1;
          end else if (model_fill + part_length(model_pack, model_pack_part) >= PayloadBits) begin
            take = room;
            emit = room;
            if (room) begin
              model_fill = model_fill + part_length(model_pack, model_pack_part) - PayloadBits;
            end
          end else begin
            take = 1'b1;
            model_fill += part_length(model_pack, model_pack_part);
          end
        end
        default: begin
          take  = room;
          emit  = room;
          entry = '{model_pack.silent, model_pack.free_tag, 1'b1};
        end
      endcase
    end
    if (model_pack_valid && !take) begin
      stall_cycles++;
    end
    if (take && (model_pack_part == 1)) begin
      cover_two_parts_stalled += (stall_cycles != 0);
    end
    if (take) begin
      stall_cycles = 0;
    end

    // Output buffer
    if (leave) begin
      void'(model_out.pop_front());
    end
    if (emit) begin
      model_out.push_back(entry);
    end

    // Code stages and input register move when the last part is taken or the input is empty
    if (model_pack.kind == ITEM_END) begin
      move = !model_pack_valid || (take && (model_pack_part >= part_count(model_pack)));
    end else begin
      move = !model_pack_valid || (take && (model_pack_part + 1 == part_count(model_pack)));
    end
    if (take && !move) begin
      model_pack_part++;
    end
    model_pack_new = 1'b0;
    if (move) begin
      model_pack_valid = model_stage_valid[3];
      model_pack = model_stage[3];
      model_pack_part = 0;
      model_pack_new = model_stage_valid[3];
      for (int stage = 3; stage > 0; stage--) begin
        model_stage_valid[stage] = model_stage_valid[stage-1];
        model_stage[stage] = model_stage[stage-1];
      end
      model_stage_valid[0] = (model_in.size() != 0);
      if (model_in.size() != 0) begin
        model_stage[0] = model_in.pop_front();
      end
    end

    // Input buffer
    if (item_valid && in_ready) begin
      model_in.push_back(item_time);
    end
    model_active = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      step_model();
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
    time_queue.delete();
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

    $display("[tb_enc] clustered events, directed");
    in_rate  = 100;
    out_rate = 100;
    queue_directed_clusters();
    wait_drained();
    in_rate  = 70;
    out_rate = 50;
    queue_directed_clusters();
    wait_drained();

    $display("[tb_enc] clustered and other events, random");
    for (int index = 0; index < int'(ClusteredEvents); index++) begin
      if (index % 300 == 0) begin
        in_rate  = $urandom_range(30, 100);
        out_rate = ($urandom_range(0, 3) == 0) ? $urandom_range(2, 20) : $urandom_range(50, 100);
        $display("[tb_enc] event %0d: %0d blocks checked, input rate %0d%%, output rate %0d%%",
                 index, blocks_checked, in_rate, out_rate);
      end
      queue_event(($urandom_range(0, 2) != 0) ? clustered_event() : random_event());
      while (item_queue.size() > 200) begin
        @(posedge clk);
      end
    end
    wait_drained();

    $display("[tb_enc] reset in mid-event, then the first event after it");
    out_rate = 30;
    for (int index = 0; index < 20; index++) begin
      queue_event(($urandom_range(0, 1) != 0) ? clustered_event() : random_event());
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
    check_cover("ToA present", cover_toa_on);
    check_cover("ToA absent from the event", cover_toa_off);
    check_cover("ToT and ToA present", cover_both_fields);
    check_cover("ToT code 0 of a row stored without ToT", cover_tot_zero);
    check_cover("ToA code 15 of a row stored without ToA", cover_toa_absent);
    check_cover("stored ToT not sent", cover_tot_stored_unsent);
    check_cover("stored ToA not sent", cover_toa_stored_unsent);
    check_cover("record of exactly one part size", cover_part_max);
    check_cover("record one bit over the part size", cover_part_over);
    check_cover("record of two parts", cover_two_parts);
    check_cover("record of two parts dropped", cover_two_parts_dropped);
    check_cover("second part after a packer stall", cover_two_parts_stalled);
    foreach (cover_part_word_edge[edge_index]) begin
      check_cover($sformatf("part boundary at word boundary %0d", int'(edge_index) - 1),
                  cover_part_word_edge[edge_index]);
      check_cover($sformatf("two-part record end at word boundary %0d", int'(edge_index) - 1),
                  cover_end_word_edge[edge_index]);
    end
    check_cover("cap at the end of a two-part record", cover_cap_at_end);
    check_cover("cap one bit before the end of a two-part record", cover_cap_over_end);
    check_cover("cap at the part boundary", cover_cap_at_part);
    check_cover("cap inside the second part", cover_cap_in_second_part);
    check_cover("clustered event", cover_clustered);
    check_cover("run step of 0", cover_run_step[0]);
    check_cover("run step of 1 to 8", cover_run_step[1]);
    check_cover("long run step", cover_run_step[2]);
    check_cover("run of 16 pixels", cover_run_sixteen);
    check_cover("item of one run", cover_item_one_run);
    check_cover("item of 16 runs", cover_item_most_runs);
    check_cover("empty item", cover_empty_item);
    check_cover("item of three parts or more", cover_item_three_parts);
    check_cover("cap inside an item after a kept item", cover_cap_in_item);
    check_cover("event end item kept", cover_end_item[1]);
    check_cover("event end item dropped", cover_end_item[0]);
    if (cycles_checked == 0) begin
      fail("cycle rule never checked");
    end
    if (sent_checked != expect_sent) begin
      fail($sformatf("%0d events sent, expected %0d", sent_checked, expect_sent));
    end

    $display("[tb_enc] %0d events, %0d blocks, %0d losses, %0d tag frees, %0d cycles timed",
             events_queued, blocks_checked, losses_checked, frees_checked, cycles_checked);
    $display(
        "[tb_enc] cover: clustered events %0d, items of 16 runs %0d, runs of 16 %0d, cap in item %0d",
        cover_clustered, cover_item_most_runs, cover_run_sixteen, cover_cap_in_item);
    $display("[tb_enc] cover: two-part records %0d kept, %0d dropped, %0d after a stall",
             cover_two_parts, cover_two_parts_dropped, cover_two_parts_stalled);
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
