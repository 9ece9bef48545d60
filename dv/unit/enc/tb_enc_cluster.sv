// Cluster stage testbench

module tb_enc_cluster;

  import jr_pkg::*;
  import jr_evb_pkg::*;

  localparam time ClockPeriod = 2ns;
  localparam int unsigned StallLimit = 20_000;
  localparam int unsigned MessagesMax = 10;
  localparam int unsigned PackerPartBits = 118;
  localparam int unsigned InBufferDepth = 2;
  localparam int unsigned CodeStages = 4;
  localparam int unsigned OutBufferDepth = 4;
  localparam int unsigned RunPixelsMax = 16;
  localparam int unsigned ItemRunsMax = 16;
  localparam int unsigned ColumnRows = RegionPixelRows * FullRegionRows;
  localparam int unsigned ToaPhaseMax = PhasesPerBc - 1;
  localparam int unsigned PixelColumnBits = 3;
  localparam int unsigned RowStepBits = 9;
  localparam int unsigned HitCountMax = 65535;
  localparam int unsigned RandomEvents = 1200;

  // ---------------------------------------------------------------------------
  // Stimulus

  class test_record;
    int unsigned column;
    int unsigned region;
    bit column_last;
    bit [RegionPixels-1:0] hitmap;
    int unsigned tot[RegionPixels];
    int unsigned toa[RegionPixels];
    bit store_tot;
    bit store_toa;
    int unsigned offset;
    int unsigned gap;
    bit marked;

    function int unsigned hits();
      return $countones(hitmap);
    endfunction

    // Fields of a hit pixel as its row stored them
    function int unsigned tot_field(int unsigned pixel);
      return store_tot ? tot[pixel] : 0;
    endfunction

    function int unsigned toa_field(int unsigned pixel);
      return store_toa ? toa[pixel] : ToaAbsent;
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
    bit clustered;
    bit stream;
    int unsigned frame_code;
    int unsigned size_cap;
    int unsigned end_gap;
    test_record records[$];

    function test_event copy();
      copy = new this;
      copy.records = records;
    endfunction
  endclass

  // Hits of one core column by pixel column and pixel row
  class column_hits;
    int unsigned column;
    bit hit[int];

    function new(int unsigned column);
      this.column = column;
    endfunction

    function void add(int unsigned pixel_column, int unsigned row);
      if ((pixel_column < CorePixelCols) && (row < ColumnRows)) begin
        hit[row*CorePixelCols+pixel_column] = 1'b1;
      end
    endfunction

    function void remove(int unsigned pixel_column, int unsigned row);
      hit.delete(row * CorePixelCols + pixel_column);
    endfunction

    function void add_run(int unsigned pixel_column, int unsigned first_row, int unsigned length);
      for (int unsigned row = first_row; row < first_row + length; row++) begin
        add(pixel_column, row);
      end
    endfunction
  endclass

  typedef struct {
    int unsigned column;
    int unsigned pixel_column;
    int unsigned first_row;
    int unsigned length;
    int unsigned tot[RunPixelsMax];
    int unsigned toa[RunPixelsMax];
  } run_t;

  // ---------------------------------------------------------------------------
  // Reference model of the cluster stage, from Runs and Items

  class cluster_model;
    bit open_valid[CorePixelCols];
    run_t open_runs[CorePixelCols];
    run_t item[$];
    int unsigned model_errors;

    function void clear();
      foreach (open_valid[pixel_column]) begin
        open_valid[pixel_column] = 1'b0;
      end
      item.delete();
    endfunction

    function void end_run(int unsigned pixel_column);
      if (open_valid[pixel_column]) begin
        item.push_back(open_runs[pixel_column]);
        open_valid[pixel_column] = 1'b0;
      end
    endfunction

    // Ascending pixel column, then ascending row
    function void sort_item();
      for (int index = 1; index < item.size(); index++) begin
        run_t moving;
        int   place;
        moving = item[index];
        place  = index - 1;
        while ((place >= 0) && ((item[place].pixel_column > moving.pixel_column) ||
                                ((item[place].pixel_column == moving.pixel_column) &&
                                 (item[place].first_row > moving.first_row)))) begin
          item[place+1] = item[place];
          place--;
        end
        item[place+1] = moving;
      end
    endfunction

    // Runs ended by one record, in item order
    function void take_record(test_record record);
      int unsigned region_column;
      int unsigned base_row;
      region_column = record.region % CoreRegionCols;
      base_row = RegionPixelRows * (record.region / CoreRegionCols);
      item.delete();
      for (int unsigned column = 0; column < RegionPixelCols; column++) begin
        int unsigned pixel_column;
        pixel_column = RegionPixelCols * region_column + column;

        // Continue the open run only from the top row of the region directly below
        if (open_valid[pixel_column]) begin
          if (open_runs[pixel_column].column != record.column) begin
            model_errors++;
          end
          if (!((open_runs[pixel_column].first_row + open_runs[pixel_column].length == base_row) &&
                record.hitmap[column])) begin
            end_run(pixel_column);
          end
        end

        // Extend or start runs from the bottom row up
        for (int unsigned row = 0; row < RegionPixelRows; row++) begin
          int unsigned pixel;
          pixel = row * RegionPixelCols + column;
          if (record.hitmap[pixel]) begin
            if (!open_valid[pixel_column]) begin
              open_valid[pixel_column] = 1'b1;
              open_runs[pixel_column].column = record.column;
              open_runs[pixel_column].pixel_column = pixel_column;
              open_runs[pixel_column].first_row = base_row + row;
              open_runs[pixel_column].length = 0;
            end
            open_runs[pixel_column].tot[open_runs[pixel_column].length] = record.tot_field(pixel);
            open_runs[pixel_column].toa[open_runs[pixel_column].length] = record.toa_field(pixel);
            open_runs[pixel_column].length++;
            if (open_runs[pixel_column].length == RunPixelsMax) begin
              end_run(pixel_column);
            end
          end else begin
            end_run(pixel_column);
          end
        end
      end

      // The column's last record ends the runs of both region columns
      if (record.column_last) begin
        foreach (open_valid[pixel_column]) begin
          end_run(pixel_column);
        end
      end
      sort_item();
    endfunction

    function void take_end();
      item.delete();
      foreach (open_valid[pixel_column]) begin
        end_run(pixel_column);
      end
      sort_item();
    endfunction
  endclass

  class bit_writer;
    bit stream[$];

    function void put(int unsigned value, int unsigned width);
      for (int index = int'(width) - 1; index >= 0; index--) begin
        stream.push_back(bit'((value >> index) & 1));
      end
    endfunction

    function void append(bit_writer other);
      foreach (other.stream[index]) begin
        stream.push_back(other.stream[index]);
      end
    endfunction
  endclass

  // Run records, from Run records
  class run_coder;
    bit column_seen[FullCoreCols];
    int unsigned reference_row[FullCoreCols][CorePixelCols];
    int unsigned model_errors;
    int unsigned step_class;

    function void code(run_t run, bit tot_present, bit toa_present, bit_writer out);
      int unsigned step;
      out.put(!column_seen[run.column], 1);
      if (!column_seen[run.column]) begin
        out.put(run.column, CoreColWidth);
      end
      column_seen[run.column] = 1'b1;
      out.put(run.pixel_column, PixelColumnBits);
      if (run.first_row < reference_row[run.column][run.pixel_column]) begin
        model_errors++;
      end
      step = run.first_row - reference_row[run.column][run.pixel_column];
      if (step == 0) begin
        out.put(0, 2);
        step_class = 0;
      end else if (step <= 8) begin
        out.put(1, 2);
        out.put(step - 1, 3);
        step_class = 1;
      end else begin
        out.put(1, 1);
        out.put(step, RowStepBits);
        step_class = 2;
      end
      if (run.length <= 4) begin
        out.put(0, 1);
        out.put(run.length - 1, 2);
      end else begin
        out.put(1, 1);
        out.put(run.length - 1, 4);
      end
      if (tot_present) begin
        for (int unsigned pixel = 0; pixel < run.length; pixel++) begin
          out.put(run.tot[pixel], TotWidth);
        end
      end
      if (toa_present) begin
        for (int unsigned pixel = 0; pixel < run.length; pixel++) begin
          out.put(run.toa[pixel], ToaWidth);
        end
      end
      reference_row[run.column][run.pixel_column] = run.first_row + run.length;
    endfunction
  endclass

  // Region records of an unclustered event, from Hit data
  function automatic bit any_hit(bit [RegionPixels-1:0] hitmap, int first, int size);
    any_hit = 1'b0;
    for (int pixel = first; pixel < first + size; pixel++) begin
      any_hit |= hitmap[pixel];
    end
  endfunction

  function automatic void put_tree(bit_writer out, bit [RegionPixels-1:0] hitmap, int first,
                                   int size);
    bit low;
    bit high;
    if (size == 1) begin
      return;
    end
    low  = any_hit(hitmap, first, size / 2);
    high = any_hit(hitmap, first + size / 2, size / 2);
    if (low && high) begin
      out.put(3, 2);
    end else if (low) begin
      out.put(0, 1);
    end else begin
      out.put(2, 2);
    end
    if (low) begin
      put_tree(out, hitmap, first, size / 2);
    end
    if (high) begin
      put_tree(out, hitmap, first + size / 2, size / 2);
    end
  endfunction

  function automatic void code_region_record(test_record record, bit new_column, int previous,
                                             test_event event_item, bit_writer out);
    int step;
    out.put(new_column, 1);
    if (new_column) begin
      out.put(record.column, CoreColWidth);
    end
    step = int'(record.region) - previous;
    if (step == 1) begin
      out.put(1, 1);
    end else if ((step >= 2) && (step <= 9)) begin
      out.put(1, 2);
      out.put(step - 2, 3);
    end else if (event_item.stream && (step == 0)) begin
      out.put(1, 3);
    end else begin
      out.put(0, event_item.stream ? 3 : 2);
      out.put(record.region, RegionIndexWidth);
    end
    if (event_item.stream) begin
      out.put(record.offset, 3 + event_item.frame_code);
    end
    put_tree(out, record.hitmap, 0, RegionPixels);
    if (event_item.tot_present) begin
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        if (record.hitmap[pixel]) begin
          out.put(record.tot_field(pixel), TotWidth);
        end
      end
    end
    if (event_item.toa_present) begin
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        if (record.hitmap[pixel]) begin
          out.put(record.toa_field(pixel), ToaWidth);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected output of one event

  typedef struct {
    int unsigned column;
    loss_cause_e cause;
    int unsigned count;
  } loss_t;

  typedef struct {
    bit [TagWidth-1:0] tag;
    bit with_block;
  } free_t;

  // What the cycle rule needs of an item: for a record or an event end, the bits of its item
  // (record or runs), whether they are kept, and whether a loss report is due
  typedef struct {
    evb_item_kind_e kind;
    bit silent;
    bit free_tag;
    bit kept;
    int unsigned bits;
    bit report;
    bit clustered;
    int unsigned column;
    int unsigned region;
    bit marked;
  } item_time_t;

  typedef struct {
    bit marker;
    bit free_tag;
    bit event_end;
  } out_time_t;

  class prediction;
    block_t blocks[$];
    loss_t losses[$];
    item_time_t times[$];
    bit with_free;
    free_t free;
    int unsigned used;
    int unsigned kept_hits;
    bit truncated;
    int unsigned item_ends[$];
    int unsigned model_errors;
    bit stream[$];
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

  typedef struct {
    evb_item_t   item;
    item_time_t  timing;
    int unsigned gap;
  } drive_t;

  drive_t drive_queue[$];
  drive_t drive_head;
  item_time_t item_time;
  block_t expect_blocks[$];
  loss_t expect_losses[$];
  free_t expect_frees[$];
  int unsigned expect_sent;

  int unsigned in_rate;
  int unsigned out_rate;
  bit out_stretches;
  bit stretch_level;
  int unsigned stretch_left;
  int unsigned events_queued;
  int unsigned items_accepted;
  int unsigned blocks_checked;
  int unsigned losses_checked;
  int unsigned frees_checked;
  int unsigned sent_checked;
  int unsigned last_progress;
  bit last_clustered;

  string scenario_name;
  int unsigned scenario_errors_base;
  int unsigned scenario_events_base;
  int unsigned scenario_blocks_base;
  int unsigned scenarios_passed;
  int unsigned scenarios_failed;

  // Cycle rule state: input buffer, code stages, packer input register and output buffer
  bit model_active;
  item_time_t model_in[$];
  bit model_stage_valid[CodeStages];
  item_time_t model_stage[CodeStages];
  bit model_pack_valid;
  item_time_t model_pack;
  int unsigned model_pack_step;
  bit model_pack_new;
  int unsigned model_fill;
  out_time_t model_out[$];
  int unsigned cycles_checked;
  item_time_t stage_entries[2];
  int unsigned stage_entry_cycles[2];

  // Cover points
  int unsigned cover_run_length[RunPixelsMax+1];
  int unsigned cover_run_across;
  int unsigned cover_run_after_sixteen;
  int unsigned cover_step[3];
  int unsigned cover_item_runs[ItemRunsMax+1];
  int unsigned cover_column_two_runs;
  int unsigned cover_column_three_runs;
  int unsigned cover_last_both_columns;
  int unsigned cover_end_item_kept;
  int unsigned cover_end_item_dropped;
  int unsigned cover_item_part_exact;
  int unsigned cover_item_two_parts;
  int unsigned cover_item_more_parts;
  int unsigned cover_dropped_parts;
  int unsigned cover_cap_exact;
  int unsigned cover_cap_one_over;
  int unsigned cover_cap_inside;
  int unsigned cover_cap_before;
  int unsigned cover_cap_last_item;
  int unsigned cover_fields[4];
  int unsigned cover_tot_absent;
  int unsigned cover_toa_absent;
  int unsigned cover_matrix_cut;
  int unsigned cover_same_column_next;
  int unsigned cover_other_column_next;
  int unsigned cover_review_triple;
  int unsigned cover_resets;
  int unsigned cover_unclustered_between;
  int unsigned cover_frame;
  int unsigned cover_discard;
  int unsigned cover_unknown;
  int unsigned cover_out_stall;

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
    if (errors - scenario_errors_base <= MessagesMax) begin
      $display("ERROR at cycle %0d in %s: %s", cycle, scenario_name, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Prediction of one event

  function automatic block_t control_block(bit [PayloadBits-1:0] payload);
    control_block.ctrl = 1'b1;
    control_block.payload = payload;
  endfunction

  function automatic item_time_t new_time(evb_item_kind_e kind, test_event event_item);
    item_time_t entry;
    entry.kind = kind;
    entry.silent = event_item.silent;
    entry.free_tag = 1'b0;
    entry.kept = 1'b1;
    entry.bits = 0;
    entry.report = 1'b0;
    entry.clustered = event_item.clustered;
    entry.column = 0;
    entry.region = 0;
    entry.marked = 1'b0;
    return entry;
  endfunction

  // Cap of a busy event on a record or a non-empty item, and every one after the first dropped
  function automatic bit keep(prediction result, test_event event_item, int unsigned bits,
                              int unsigned hits);
    if (hits == 0) begin
      return 1'b1;
    end
    if (result.truncated || (event_item.busy &&
                             (result.used + bits > event_item.size_cap * PayloadBits))) begin
      result.truncated = 1'b1;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Code, cap and count one item of runs
  function automatic void take_item(test_event event_item, prediction result, bit_writer data,
                                    run_coder coder, run_t runs[$], inout item_time_t entry,
                                    input bit count, input bit column_last, input bit event_end);
    bit_writer   item_bits;
    int unsigned hits;
    int unsigned steps         [             $];
    int unsigned start;
    int unsigned column_runs   [ CorePixelCols];
    bit          region_columns[CoreRegionCols];
    bit          was_truncated;
    bit          kept;

    item_bits = new();
    hits = 0;
    foreach (runs[index]) begin
      coder.code(runs[index], event_item.tot_present, event_item.toa_present, item_bits);
      steps.push_back(coder.step_class);
      hits += runs[index].length;
      if (runs[index].column != runs[0].column) begin
        result.model_errors++;
      end
    end
    start = result.used;
    was_truncated = result.truncated;
    kept = keep(result, event_item, item_bits.stream.size(), hits);
    entry.bits = item_bits.stream.size();
    entry.kept = kept;
    entry.report = !kept;
    if (!kept) begin
      result.losses.push_back('{runs[0].column, LOSS_TRUNCATED, hits});
    end else if (hits != 0) begin
      data.append(item_bits);
      result.used += item_bits.stream.size();
      result.kept_hits += hits;
      result.item_ends.push_back(result.used);
    end
    if (!count || (hits == 0)) begin
      return;
    end

    // Cover the item
    cover_item_runs[(runs.size()>ItemRunsMax)?ItemRunsMax : runs.size()]++;
    foreach (column_runs[pixel_column]) begin
      column_runs[pixel_column] = 0;
    end
    foreach (region_columns[region_column]) begin
      region_columns[region_column] = 1'b0;
    end
    foreach (runs[index]) begin
      column_runs[runs[index].pixel_column]++;
      region_columns[runs[index].pixel_column/RegionPixelCols] = 1'b1;
    end
    foreach (column_runs[pixel_column]) begin
      cover_column_two_runs += (column_runs[pixel_column] >= 2);
      cover_column_three_runs += (column_runs[pixel_column] >= 3);
    end
    if (column_last && region_columns[0] && region_columns[1]) begin
      cover_last_both_columns++;
    end
    if (event_end) begin
      if (kept) begin
        cover_end_item_kept++;
      end else begin
        cover_end_item_dropped++;
      end
    end
    cover_item_part_exact += (item_bits.stream.size() == PackerPartBits);
    cover_item_two_parts += (item_bits.stream.size() > PackerPartBits) &&
        (item_bits.stream.size() <= 2 * PackerPartBits);
    cover_item_more_parts += (item_bits.stream.size() > 2 * PackerPartBits);
    if (kept) begin
      foreach (runs[index]) begin
        cover_run_length[runs[index].length]++;
        cover_step[steps[index]]++;
        if ((runs[index].first_row / RegionPixelRows) !=
            ((runs[index].first_row + runs[index].length - 1) / RegionPixelRows)) begin
          cover_run_across++;
        end
        if ((index > 0) && (runs[index-1].pixel_column == runs[index].pixel_column) &&
            (runs[index-1].length == RunPixelsMax) &&
            (runs[index-1].first_row + RunPixelsMax == runs[index].first_row)) begin
          cover_run_after_sixteen++;
        end
      end
      if (event_item.busy && (result.used == event_item.size_cap * PayloadBits)) begin
        cover_cap_exact++;
      end
    end else begin
      cover_dropped_parts += (item_bits.stream.size() > PackerPartBits);
      if (!was_truncated) begin
        if (start + item_bits.stream.size() == event_item.size_cap * PayloadBits + 1) begin
          cover_cap_one_over++;
        end
        if (start < event_item.size_cap * PayloadBits) begin
          cover_cap_inside++;
        end else begin
          cover_cap_before++;
        end
        if (column_last) begin
          cover_cap_last_item++;
        end
      end
    end
  endfunction

  function automatic void predict_runs(test_event event_item, prediction result, bit_writer data,
                                       bit count);
    cluster_model runs;
    run_coder     coder;
    item_time_t   entry;
    runs  = new();
    coder = new();
    runs.clear();
    foreach (event_item.records[index]) begin
      test_record record;
      record = event_item.records[index];
      runs.take_record(record);
      entry = new_time(ITEM_RECORD, event_item);
      entry.column = record.column;
      entry.region = record.region;
      entry.marked = record.marked;
      take_item(event_item, result, data, coder, runs.item, entry, count, record.column_last, 1'b0);
      result.times.push_back(entry);
    end
    runs.take_end();
    entry = new_time(ITEM_END, event_item);
    take_item(event_item, result, data, coder, runs.item, entry, count, 1'b0, 1'b1);
    result.times.push_back(entry);
    if (count && event_item.end_reset && (runs.item.size() != 0)) begin
      cover_matrix_cut++;
    end
    result.model_errors += runs.model_errors + coder.model_errors;
  endfunction

  function automatic void predict_regions(test_event event_item, prediction result,
                                          bit_writer data);
    int unsigned previous_column;
    int          previous_region;
    item_time_t  entry;
    previous_column = 0;
    previous_region = -1;
    foreach (event_item.records[index]) begin
      test_record record;
      bit_writer  record_bits;
      bit         new_column;
      record = event_item.records[index];
      record_bits = new();
      new_column = (index == 0) || (record.column != previous_column);
      code_region_record(record, new_column, new_column ? -1 : previous_region, event_item,
                         record_bits);
      previous_column = record.column;
      previous_region = record.region;
      entry = new_time(ITEM_RECORD, event_item);
      entry.column = record.column;
      entry.region = record.region;
      entry.kept = keep(result, event_item, record_bits.stream.size(), record.hits());
      entry.bits = record_bits.stream.size();
      entry.report = !entry.kept;
      if (!entry.kept) begin
        result.losses.push_back('{record.column, LOSS_TRUNCATED, record.hits()});
      end else begin
        data.append(record_bits);
        result.used += record_bits.stream.size();
        result.kept_hits += record.hits();
        result.item_ends.push_back(result.used);
      end
      result.times.push_back(entry);
    end
    result.times.push_back(new_time(ITEM_END, event_item));
  endfunction

  function automatic prediction predict(test_event event_item, bit count);
    prediction result;
    bit_writer data;
    bit [PayloadBits-1:0] payload;
    item_time_t entry;
    int unsigned blocks;
    int unsigned valid_bits;
    result = new();
    data = new();

    // Event start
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
    if (!event_item.silent) begin
      result.blocks.push_back(control_block(payload));
    end
    result.times.push_back(new_time(ITEM_START, event_item));

    // Data, or the timeout reports of a discard read
    if (event_item.silent) begin
      foreach (event_item.records[index]) begin
        entry = new_time(ITEM_RECORD, event_item);
        entry.kept = 1'b0;
        entry.report = 1'b1;
        result.losses.push_back('{event_item.records[index].column, LOSS_TAG_TIMEOUT,
                                event_item.records[index].hits()});
        result.times.push_back(entry);
      end
      result.times.push_back(new_time(ITEM_END, event_item));
    end else if (event_item.clustered) begin
      predict_runs(event_item, result, data, count);
    end else begin
      predict_regions(event_item, result, data);
    end
    result.times[$].free_tag = event_item.owner;
    result.stream = data.stream;
    if (data.stream.size() != result.used) begin
      result.model_errors++;
    end

    // Data blocks, the last one padded
    blocks = (result.used + PayloadBits - 1) / PayloadBits;
    for (int unsigned word = 0; word < blocks; word++) begin
      block_t block;
      block.ctrl = 1'b0;
      block.payload = '0;
      for (int unsigned index = 0; index < PayloadBits; index++) begin
        if (word * PayloadBits + index < result.used) begin
          block.payload[index] = data.stream[word*PayloadBits+index];
        end
      end
      result.blocks.push_back(block);
    end
    valid_bits = (result.used == 0) ? 0 : ((result.used - 1) % PayloadBits) + 1;

    // Event end
    payload = '0;
    payload[7:0] = 8'hB4;
    payload[13:8] = event_item.tag;
    payload[31:16] = (result.kept_hits > HitCountMax) ? 16'(HitCountMax) : 16'(result.kept_hits);
    payload[38:32] = 7'(valid_bits);
    payload[40] = result.truncated;
    payload[41] = event_item.end_reset;
    payload[42] = !event_item.owner;
    payload[59:44] = 16'(blocks);
    if (!event_item.silent) begin
      result.blocks.push_back(control_block(payload));
    end
    result.with_free = event_item.owner;
    result.free.tag = event_item.tag;
    result.free.with_block = !event_item.silent;
    return result;
  endfunction

  // Hit data bits of an event without a cap
  function automatic int unsigned event_bits(test_event event_item);
    test_event open_event;
    prediction result;
    open_event = copy_event(event_item);
    open_event.busy = 1'b0;
    result = predict(open_event, 1'b0);
    return result.used;
  endfunction

  // ---------------------------------------------------------------------------
  // Items of one event

  function automatic test_event copy_event(test_event event_item);
    test_event copy;
    copy = new();
    copy.tag = event_item.tag;
    copy.bcid = event_item.bcid;
    copy.busy = event_item.busy;
    copy.owner = event_item.owner;
    copy.silent = event_item.silent;
    copy.start_reset = event_item.start_reset;
    copy.end_reset = event_item.end_reset;
    copy.tot_present = event_item.tot_present;
    copy.toa_present = event_item.toa_present;
    copy.clustered = event_item.clustered;
    copy.stream = event_item.stream;
    copy.frame_code = event_item.frame_code;
    copy.size_cap = event_item.size_cap;
    copy.end_gap = event_item.end_gap;
    copy.records = event_item.records;
    return copy;
  endfunction

  function automatic void queue_event(test_event event_item);
    prediction result;
    evb_item_t start_item;
    evb_item_t end_item;
    drive_t entry;

    result = predict(event_item, 1'b1);
    if (result.model_errors != 0) begin
      fail("stimulus outside the specification (run across columns or negative step)");
    end
    foreach (result.blocks[index]) begin
      expect_blocks.push_back(result.blocks[index]);
    end
    foreach (result.losses[index]) begin
      expect_losses.push_back(result.losses[index]);
    end
    if (result.with_free) begin
      expect_frees.push_back(result.free);
    end
    expect_sent += !event_item.silent;

    // Cover the event kind
    if (event_item.clustered && !event_item.silent && event_item.owner) begin
      cover_fields[{event_item.tot_present, event_item.toa_present}]++;
    end
    if (!event_item.clustered && !event_item.silent && last_clustered) begin
      cover_unclustered_between++;
    end
    if (!event_item.silent) begin
      last_clustered = event_item.clustered;
    end
    cover_frame += event_item.stream;
    cover_discard += event_item.silent && event_item.clustered;
    cover_unknown += !event_item.owner && event_item.clustered;
    if (event_item.clustered && !event_item.silent) begin
      foreach (event_item.records[index]) begin
        cover_tot_absent += event_item.tot_present && !event_item.records[index].store_tot;
        cover_toa_absent += event_item.toa_present && !event_item.records[index].store_toa;
      end
    end

    // Event start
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
    entry.item = start_item;
    entry.timing = result.times[0];
    entry.gap = 0;
    drive_queue.push_back(entry);

    // Records: stored ToT fields, then stored ToA fields, and junk past them
    foreach (event_item.records[index]) begin
      evb_item_t   record_item;
      test_record  record;
      int unsigned slot;
      record = event_item.records[index];
      record_item = '0;
      record_item.kind = ITEM_RECORD;
      record_item.record.column = CoreColWidth'(record.column);
      record_item.record.column_last = record.column_last;
      record_item.record.region = RegionIndexWidth'(record.region);
      record_item.record.offset = BeatTsWidth'(record.offset);
      record_item.record.hitmap = record.hitmap;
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
      entry.item = record_item;
      entry.timing = result.times[index+1];
      entry.gap = record.gap;
      drive_queue.push_back(entry);
    end

    // Event end, with the flags of the start the builder keeps
    end_item = start_item;
    end_item.kind = ITEM_END;
    end_item.info.busy = 1'b0;
    end_item.info.tot_present = 1'b0;
    end_item.info.toa_present = 1'b0;
    end_item.info.matrix_reset = event_item.end_reset;
    end_item.size_cap = '0;
    entry.item = end_item;
    entry.timing = result.times[$];
    entry.gap = event_item.end_gap;
    drive_queue.push_back(entry);
    events_queued++;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive and check, one step per clock edge

  function automatic bit next_out_ready();
    if (out_stretches) begin
      if (stretch_left == 0) begin
        stretch_level = !stretch_level;
        stretch_left  = stretch_level ? $urandom_range(1, 40) : $urandom_range(1, 80);
      end
      stretch_left--;
      return stretch_level;
    end
    return $urandom_range(1, 100) <= out_rate;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      item_valid <= 1'b0;
      out_ready  <= 1'b0;
    end else begin
      if (item_valid && item_ready) begin
        items_accepted++;
        last_progress <= cycle;
      end

      // Present items, each after its gap
      if (!item_valid || item_ready) begin
        if ((drive_queue.size() != 0) && (drive_queue[0].gap != 0)) begin
          drive_queue[0].gap--;
          item_valid <= 1'b0;
          item <= evb_item_t'({$urandom, $urandom, $urandom});
        end else if ((drive_queue.size() != 0) && ($urandom_range(1, 100) <= in_rate)) begin
          drive_head = drive_queue.pop_front();
          item_valid <= 1'b1;
          item <= drive_head.item;
          item_time <= drive_head.timing;
        end else begin
          item_valid <= 1'b0;
          item <= evb_item_t'({$urandom, $urandom, $urandom});
        end
      end

      // Check each block taken
      if (out_valid && !out_ready) begin
        cover_out_stall++;
      end
      if (out_valid && out_ready) begin
        if (expect_blocks.size() == 0) begin
          fail($sformatf("unexpected block %b_%h", out_block.ctrl, out_block.payload));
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

      // Check tag frees in event order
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

      // Check loss reports in order
      if (loss_valid) begin
        if (expect_losses.size() == 0) begin
          fail($sformatf(
               "unexpected loss report: column %0d cause %0d count %0d",
               loss_column,
               loss_cause,
               loss_count
               ));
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
        last_progress <= cycle;
      end

      out_ready <= next_out_ready();
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle rule, from the rows encoder, cluster stage, encoder stalls, packer and counters

  // Packer steps of the record or item of an entry, before the end itself
  function automatic int unsigned data_steps(item_time_t entry);
    if (entry.kind == ITEM_START) begin
      return 0;
    end
    if (entry.bits == 0) begin
      return (entry.kind == ITEM_RECORD) ? 1 : 0;
    end
    if (!entry.kept) begin
      return 1;
    end
    return (entry.bits + PackerPartBits - 1) / PackerPartBits;
  endfunction

  function automatic int unsigned total_steps(item_time_t entry);
    if (entry.kind == ITEM_START) begin
      return 1;
    end
    if ((entry.kind == ITEM_RECORD) && (entry.silent || !entry.kept)) begin
      return 1;
    end
    return data_steps(entry) + ((entry.kind == ITEM_END) ? 1 : 0);
  endfunction

  function automatic int unsigned part_bits(item_time_t entry, int unsigned step);
    int unsigned rest;
    rest = entry.bits - step * PackerPartBits;
    return (rest > PackerPartBits) ? PackerPartBits : rest;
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
    model_pack_step = 0;
    model_pack_new = 1'b0;
    model_fill = 0;
    model_out.delete();
    stage_entry_cycles[0] = 0;
    stage_entry_cycles[1] = 0;
  endfunction

  // Records of one core column entering the code stages in consecutive cycles
  function automatic void cover_stage_entry(item_time_t entry);
    item_time_t previous;
    previous = stage_entries[0];
    if (entry.clustered && (entry.kind == ITEM_RECORD) && (previous.kind == ITEM_RECORD) &&
        previous.clustered && (stage_entry_cycles[0] + 1 == cycle) &&
        (previous.column == entry.column)) begin
      if (previous.region % 2 == entry.region % 2) begin
        cover_same_column_next++;
      end else begin
        cover_other_column_next++;
        if (entry.marked && (stage_entries[1].kind == ITEM_RECORD) &&
            (stage_entry_cycles[1] + 2 == cycle) && (stage_entries[1].column == entry.column) &&
            (stage_entries[1].region % 2 == entry.region % 2)) begin
          cover_review_triple++;
        end
      end
    end
    stage_entries[1] = stage_entries[0];
    stage_entry_cycles[1] = stage_entry_cycles[0];
    stage_entries[0] = entry;
    stage_entry_cycles[0] = cycle;
  endfunction

  function automatic void step_model();
    bit          in_ready;
    bit          leave;
    bit          room;
    bit          emit;
    bit          take;
    bit          move;
    int unsigned length;
    out_time_t   entry;

    // Outputs of this cycle
    in_ready = model_in.size() < InBufferDepth;
    leave = (model_out.size() != 0) && (model_out[0].marker || out_ready);
    if (model_active) begin
      check_cycle("input ready", item_ready, in_ready);
    end
    check_cycle("block valid", out_valid, (model_out.size() != 0) && !model_out[0].marker);
    check_cycle("tag free", free_valid, leave && model_out[0].free_tag);
    check_cycle("event sent", event_sent, leave && model_out[0].event_end && !model_out[0].marker);
    check_cycle("loss report", loss_valid, model_pack_new && model_pack.report);
    cycles_checked++;

    // Packer: a second block, the partial last block, or the next part at its input
    room  = model_active && (model_out.size() < OutBufferDepth);
    emit  = 1'b0;
    take  = 1'b0;
    entry = '{1'b0, 1'b0, 1'b0};
    if (model_fill >= PayloadBits) begin
      emit = room;
      if (room) begin
        model_fill -= PayloadBits;
      end
    end else if (model_pack_valid) begin
      if (model_pack.kind == ITEM_START) begin
        take = model_pack.silent || room;
        emit = !model_pack.silent && room;
      end else if ((model_pack.kind == ITEM_END) && (model_pack_step == data_steps(
              model_pack
          ))) begin
        if (model_fill != 0) begin
          emit = room;
          if (room) begin
            model_fill = 0;
          end
        end else begin
          take  = room;
          emit  = room;
          entry = '{model_pack.silent, model_pack.free_tag, 1'b1};
        end
      end else if (model_pack.silent || !model_pack.kept) begin
        take = 1'b1;
      end else begin
        length = part_bits(model_pack, model_pack_step);
        if (model_fill + length >= PayloadBits) begin
          take = room;
          emit = room;
          if (room) begin
            model_fill = model_fill + length - PayloadBits;
          end
        end else begin
          take = 1'b1;
          model_fill += length;
        end
      end
    end

    // Output buffer
    if (leave) begin
      void'(model_out.pop_front());
    end
    if (emit) begin
      model_out.push_back(entry);
    end

    // Code stages and input register move when the last step is taken or the input is empty
    move = !model_pack_valid || (take && (model_pack_step + 1 == total_steps(model_pack)));
    if (take && !move) begin
      model_pack_step++;
    end
    model_pack_new = 1'b0;
    if (move) begin
      model_pack_valid = model_stage_valid[CodeStages-1];
      model_pack = model_stage[CodeStages-1];
      model_pack_step = 0;
      model_pack_new = model_stage_valid[CodeStages-1];
      for (int stage = CodeStages - 1; stage > 0; stage--) begin
        model_stage_valid[stage] = model_stage_valid[stage-1];
        model_stage[stage] = model_stage[stage-1];
      end
      model_stage_valid[0] = (model_in.size() != 0);
      if (model_in.size() != 0) begin
        model_stage[0] = model_in.pop_front();
        cover_stage_entry(model_stage[0]);
      end
    end

    // Input buffer
    if (item_valid && in_ready && model_active) begin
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

  // ---------------------------------------------------------------------------
  // Stimulus

  function automatic test_event new_event(bit clustered);
    test_event event_item;
    event_item = new();
    event_item.tag = TagWidth'($urandom);
    event_item.bcid = BcidWidth'($urandom);
    event_item.busy = 1'b0;
    event_item.owner = 1'b1;
    event_item.silent = 1'b0;
    event_item.start_reset = 1'b0;
    event_item.end_reset = 1'b0;
    event_item.tot_present = 1'b1;
    event_item.toa_present = 1'b0;
    event_item.clustered = clustered;
    event_item.stream = 1'b0;
    event_item.frame_code = 0;
    event_item.size_cap = 0;
    event_item.end_gap = 0;
    return event_item;
  endfunction

  function automatic test_record new_record(int unsigned column, int unsigned region,
                                            bit [RegionPixels-1:0] hitmap);
    test_record record;
    record = new();
    record.column = column;
    record.region = region;
    record.column_last = 1'b0;
    record.hitmap = hitmap;
    foreach (record.tot[pixel]) begin
      record.tot[pixel] = $urandom_range(0, TotMax);
      record.toa[pixel] = $urandom_range(0, ToaPhaseMax);
    end
    record.store_tot = 1'b1;
    record.store_toa = 1'b0;
    record.offset = 0;
    record.gap = 0;
    record.marked = 1'b0;
    return record;
  endfunction

  // One record per region with hits, in ascending q, the last one carrying the column's last beat
  function automatic void append_records(test_event event_item, column_hits hits);
    bit [RegionPixels-1:0] hitmaps[int];
    int key;
    if (hits.hit.first(key)) begin
      do begin
        int unsigned row;
        int unsigned pixel_column;
        int unsigned region;
        row = key / CorePixelCols;
        pixel_column = key % CorePixelCols;
        region = CoreRegionCols * (row / RegionPixelRows) + pixel_column / RegionPixelCols;
        if (!hitmaps.exists(region)) begin
          hitmaps[region] = '0;
        end
        hitmaps[region][(row%RegionPixelRows)*RegionPixelCols+pixel_column%RegionPixelCols] = 1'b1;
      end while (hits.hit.next(
          key
      ));
    end
    if (hitmaps.first(key)) begin
      do begin
        event_item.records.push_back(new_record(hits.column, key, hitmaps[key]));
      end while (hitmaps.next(
          key
      ));
      event_item.records[$].column_last = 1'b1;
    end
  endfunction

  // Rows stored as the event sends them, or one in the given number at random
  function automatic void set_layouts(test_event event_item, int unsigned mix);
    foreach (event_item.records[index]) begin
      if ((mix != 0) && ($urandom_range(1, mix) == 1)) begin
        event_item.records[index].store_tot = bit'($urandom);
        event_item.records[index].store_toa = bit'($urandom);
      end else begin
        event_item.records[index].store_tot = event_item.tot_present;
        event_item.records[index].store_toa = event_item.toa_present;
      end
    end
  endfunction

  function automatic void set_gaps(test_event event_item, int unsigned gap_min,
                                   int unsigned gap_max, int unsigned share);
    foreach (event_item.records[index]) begin
      event_item.records[index].gap = ($urandom_range(1, 100) <= share) ?
          $urandom_range(gap_min, gap_max) : 0;
    end
  endfunction

  function automatic int unsigned random_run_length();
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2, 3, 4, 5, 6, 7, 8: return $urandom_range(1, 5);
      9, 10, 11, 12: return $urandom_range(6, 12);
      13, 14, 15, 16, 17: return $urandom_range(13, 18);
      default: return $urandom_range(19, 40);
    endcase
  endfunction

  // Clusters along the pixel columns, some wider than one pixel column, holes and single hits
  function automatic column_hits random_column_hits(int unsigned column);
    column_hits  hits;
    int unsigned base;
    int unsigned span;
    hits = new(column);
    case ($urandom_range(
        0, 4
    ))
      0: begin
        base = 0;
        span = 24;
      end
      1: begin
        base = ColumnRows - 40;
        span = 40;
      end
      default: begin
        base = $urandom_range(0, 200);
        span = 60;
      end
    endcase
    for (int cluster = 0; cluster < int'($urandom_range(1, 5)); cluster++) begin
      int unsigned first_column;
      int unsigned width;
      int unsigned first_row;
      int unsigned length;
      first_column = $urandom_range(0, CorePixelCols - 1);
      case ($urandom_range(
          0, 19
      ))
        0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10: width = 1;
        11, 12, 13, 14, 15, 16: width = 2;
        17, 18: width = 3;
        default: width = 4;
      endcase
      first_row = base + $urandom_range(0, span - 1);
      length = random_run_length();
      for (
          int unsigned pixel_column = first_column;
          (pixel_column < first_column + width) && (pixel_column < CorePixelCols);
          pixel_column++
      ) begin
        int unsigned shift;
        shift = ((width > 1) && (length > 1)) ? $urandom_range(0, 1) : 0;
        hits.add_run(pixel_column, first_row + shift, length - shift);
      end
      if ($urandom_range(0, 5) == 0) begin
        hits.remove(first_column, first_row + $urandom_range(0, length - 1));
      end
    end
    repeat ($urandom_range(
        0, 3
    )) begin
      hits.add($urandom_range(0, CorePixelCols - 1), base + $urandom_range(0, span - 1));
    end
    return hits;
  endfunction

  function automatic void fill_columns(test_event event_item, int unsigned count);
    int unsigned column;
    column = $urandom_range(0, 8);
    for (int index = 0; (index < int'(count)) && (column < FullCoreCols); index++) begin
      append_records(event_item, random_column_hits(column));
      column += $urandom_range(1, 12);
    end
  endfunction

  // Records end after the given number, as a matrix reset cuts them, and the end says so
  function automatic test_event cut_event(test_event event_item, int unsigned count);
    test_event cut;
    cut = copy_event(event_item);
    cut.records.delete();
    for (
        int unsigned index = 0; (index < count) && (index < event_item.records.size()); index++
    ) begin
      cut.records.push_back(event_item.records[index]);
    end
    cut.end_reset = 1'b1;
    return cut;
  endfunction

  function automatic int unsigned random_cap(test_event event_item);
    int unsigned bits;
    bits = event_bits(event_item);
    return $urandom_range(0, (bits + PayloadBits - 1) / PayloadBits + 1);
  endfunction

  function automatic test_event random_clustered_event();
    test_event event_item;
    event_item = new_event(1'b1);
    event_item.tot_present = ($urandom_range(0, 3) != 0);
    event_item.toa_present = bit'($urandom);
    fill_columns(event_item, ($urandom_range(0, 5) == 0) ? $urandom_range(0, 1) : $urandom_range(
                 1, 5));
    set_layouts(event_item, 4);
    set_gaps(event_item, 1, 3, 20);
    if ($urandom_range(0, 7) == 0) begin
      event_item = cut_event(event_item, $urandom_range(0, event_item.records.size()));
      event_item.start_reset = ($urandom_range(0, 3) == 0);
    end
    if ($urandom_range(0, 3) == 0) begin
      event_item.busy = 1'b1;
      event_item.size_cap = random_cap(event_item);
    end
    return event_item;
  endfunction

  // Frame event: each region one or two windows in ascending offset
  function automatic test_event random_frame_event();
    test_event   event_item;
    test_event   source;
    int unsigned length;
    event_item = new_event(1'b0);
    event_item.stream = 1'b1;
    event_item.frame_code = $urandom_range(0, (1 << FrameCodeWidth) - 1);
    event_item.toa_present = bit'($urandom);
    length = FrameLengthMin << event_item.frame_code;
    source = new_event(1'b0);
    fill_columns(source, $urandom_range(1, 3));
    foreach (source.records[index]) begin
      test_record  record;
      int unsigned offset;
      offset = $urandom_range(0, length - 1);
      record = new_record(source.records[index].column, source.records[index].region,
                          source.records[index].hitmap);
      record.offset = offset;
      event_item.records.push_back(record);
      if ((offset < length - 1) && ($urandom_range(0, 2) == 0)) begin
        record = new_record(
            source.records[index].column,
            source.records[index].region,
            RegionPixels'($urandom) | 16'h0001
        );
        record.offset = $urandom_range(offset + 1, length - 1);
        event_item.records.push_back(record);
      end
    end
    set_layouts(event_item, 4);
    return event_item;
  endfunction

  // Per pixel column of a region: none, full, bottom and top, top, bottom or random rows
  function automatic bit [RegionPixels-1:0] interleave_hitmap();
    bit [RegionPixels-1:0] hitmap;
    do begin
      hitmap = '0;
      for (int column = 0; column < int'(RegionPixelCols); column++) begin
        bit [RegionPixelRows-1:0] rows;
        case ($urandom_range(
            0, 6
        ))
          0: rows = 4'b0000;
          1, 2: rows = 4'b1111;
          3: rows = 4'b1001;
          4: rows = 4'b1000;
          5: rows = 4'b0001;
          default: rows = 4'($urandom);
        endcase
        for (int row = 0; row < int'(RegionPixelRows); row++) begin
          hitmap[row*RegionPixelCols+column] = rows[row];
        end
      end
    end while (hitmap == '0);
    return hitmap;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios

  task automatic wait_drained();
    while ((drive_queue.size() != 0) || (expect_blocks.size() != 0) ||
           (expect_frees.size() != 0) || (expect_losses.size() != 0)) begin
      @(posedge clk);
      if (cycle - last_progress > StallLimit) begin
        fail($sformatf(
             "no progress for %0d cycles: %0d items, %0d blocks, %0d frees, %0d losses waiting",
             StallLimit,
             drive_queue.size(),
             expect_blocks.size(),
             expect_frees.size(),
             expect_losses.size()
             ));
        reset_dut(3);
        break;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic reset_dut(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_queue.delete();
    expect_blocks.delete();
    expect_losses.delete();
    expect_frees.delete();
    expect_sent = sent_checked;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  task automatic begin_scenario(string name);
    scenario_name = name;
    scenario_errors_base = errors;
    scenario_events_base = events_queued;
    scenario_blocks_base = blocks_checked;
    $display("[tb_enc_cluster] %s", name);
  endtask

  task automatic end_scenario();
    wait_drained();
    if (sent_checked != expect_sent) begin
      fail($sformatf("%0d events sent, expected %0d", sent_checked, expect_sent));
      expect_sent = sent_checked;
    end
    if (errors == scenario_errors_base) begin
      scenarios_passed++;
      $display("=== %s: PASS, %0d events, %0d blocks", scenario_name,
               events_queued - scenario_events_base, blocks_checked - scenario_blocks_base);
    end else begin
      scenarios_failed++;
      $display("=== %s: FAIL, %0d errors, %0d events, %0d blocks", scenario_name,
               errors - scenario_errors_base, events_queued - scenario_events_base,
               blocks_checked - scenario_blocks_base);
    end
    in_rate = 100;
    out_rate = 100;
    out_stretches = 1'b0;
  endtask

  // Compare the model's hit data with a stream worked out by hand, fields apart by underscores
  function automatic void check_hand_stream(test_event event_item, string expected);
    prediction result;
    string     seen;
    string     wanted;
    result = predict(event_item, 1'b0);
    seen   = "";
    wanted = "";
    foreach (result.stream[index]) begin
      seen = {seen, result.stream[index] ? "1" : "0"};
    end
    for (int index = 0; index < expected.len(); index++) begin
      if (expected[index] != "_") begin
        wanted = {wanted, expected.substr(index, index)};
      end
    end
    if (seen != wanted) begin
      fail($sformatf("reference model stream %s, worked by hand %s", seen, wanted));
    end
  endfunction

  // Two events coded by hand from Run records, one run record a line: the review case with ToT,
  // and runs of 17 and 5 pixels with a long row step and no fields
  task automatic scenario_hand_cases();
    test_event  event_item;
    column_hits hits;
    begin_scenario("model_hand_cases");
    event_item = new_event(1'b1);
    hits = new(1);
    hits.add_run(0, 6, 2);
    hits.add(4, 12);
    hits.add(4, 15);
    hits.add(0, 16);
    append_records(event_item, hits);
    set_layouts(event_item, 0);
    event_item.records[0].tot[8]  = 3;
    event_item.records[0].tot[12] = 10;
    event_item.records[1].tot[0]  = 5;
    event_item.records[1].tot[12] = 9;
    event_item.records[2].tot[0]  = 15;
    check_hand_stream(event_item, {
                      "1_000001_100_1000001100_000_0101_",
                      "0_000_01101_001_0011_1010_",
                      "0_000_01111_000_1111_",
                      "0_100_01001_000_1001"
                      });
    queue_event(event_item);

    event_item = new_event(1'b1);
    event_item.tot_present = 1'b0;
    hits = new(0);
    hits.add_run(3, 0, 17);
    hits.add_run(3, 300, 5);
    append_records(event_item, hits);
    set_layouts(event_item, 0);
    check_hand_stream(event_item, {
                      "1_000000_011_00_11111_", "0_011_00_000_", "0_011_1100011011_10100"});
    queue_event(event_item);
    end_scenario();
  endtask

  // Records q = 2, 7 and 8 of one core column in consecutive cycles: record 7 touches no run of
  // region column 0, and record 8 ends the run of rows 6 and 7 that waited for q = 4
  task automatic scenario_review_case();
    test_event  event_item;
    column_hits hits;
    begin_scenario("review_q2_q7_q8");
    for (int variant = 0; variant < 8; variant++) begin
      event_item = new_event(1'b1);
      event_item.tot_present = (variant % 4) != 3;
      event_item.toa_present = variant[0];
      hits = new(5 * variant + 1);
      hits.add_run(0, 6, 2);
      hits.add(4, 12);
      hits.add(4, 15);
      hits.add(0, 16);
      if (variant >= 4) begin
        for (int pixel_column = 1; pixel_column < 4; pixel_column++) begin
          hits.add_run(pixel_column, 6, 2);
          hits.add(pixel_column, 16 + pixel_column % 2);
        end
        hits.add_run(5, 12, 4);
        hits.add_run(7, 13, 3);
      end
      append_records(event_item, hits);
      if ((event_item.records.size() != 3) || (event_item.records[0].region != 2) ||
          (event_item.records[1].region != 7) || (event_item.records[2].region != 8)) begin
        fail("review case records are not q = 2, 7, 8");
      end
      event_item.records[2].marked = 1'b1;
      set_layouts(event_item, 0);
      queue_event(event_item);
      wait_drained();

      // Same column, other neighbours: q = 2, 3, 4 continues the run, q = 2, 5, 6 ends it
      for (int neighbour = 0; neighbour < 2; neighbour++) begin
        event_item = new_event(1'b1);
        event_item.toa_present = variant[0];
        hits = new(5 * variant + 2 + neighbour);
        hits.add_run(0, 6, 2);
        hits.add(4, 4 * (neighbour + 1));
        hits.add(4, 4 * (neighbour + 1) + 3);
        hits.add_run(0, 8 + 4 * neighbour, 2);
        append_records(event_item, hits);
        event_item.records[2].marked = 1'b1;
        set_layouts(event_item, 0);
        queue_event(event_item);
        wait_drained();
      end
    end
    end_scenario();
  endtask

  // Every pattern of records over three region rows of both region columns
  task automatic scenario_interleave(bit with_gaps);
    test_event   event_item;
    int unsigned column;
    begin_scenario(with_gaps ? "interleave_with_gaps" : "interleave_back_to_back");
    for (int round = 0; round < 2; round++) begin
      column = 0;
      event_item = new_event(1'b1);
      event_item.tot_present = (round == 0);
      event_item.toa_present = 1'b0;
      for (int pattern = 1; pattern < 64; pattern++) begin
        column_hits  hits;
        int unsigned first_row;
        hits = new(column);
        first_row = $urandom_range(0, FullRegionRows - 3);
        for (int region = 0; region < 6; region++) begin
          if (pattern[region]) begin
            bit [RegionPixels-1:0] hitmap;
            hitmap = interleave_hitmap();
            for (int pixel = 0; pixel < int'(RegionPixels); pixel++) begin
              if (hitmap[pixel]) begin
                hits.add(RegionPixelCols * (region % 2) + pixel % RegionPixelCols,
                         RegionPixelRows * (first_row + region / 2) + pixel / RegionPixelCols);
              end
            end
          end
        end
        append_records(event_item, hits);
        column++;
        if ((column == 16) || (pattern == 63)) begin
          set_layouts(event_item, 0);
          if (with_gaps) begin
            set_gaps(event_item, 1, 3, 100);
          end
          queue_event(event_item);
          wait_drained();
          column = 0;
          event_item = new_event(1'b1);
          event_item.tot_present = (round == 0);
        end
      end
    end
    end_scenario();
  endtask

  // Runs of 1 to 17 pixels and longer, starting at every row of a region
  task automatic scenario_run_lengths();
    test_event event_item;
    column_hits hits;
    int unsigned lengths[$] = '{
        1,
        2,
        3,
        4,
        5,
        6,
        7,
        8,
        9,
        10,
        11,
        12,
        13,
        14,
        15,
        16,
        17,
        20,
        31,
        32,
        33,
        48
    };
    int unsigned slot;
    begin_scenario("run_lengths");
    slot = 0;
    event_item = new_event(1'b1);
    hits = null;
    foreach (lengths[index]) begin
      for (int unsigned offset = 0; offset < RegionPixelRows; offset++) begin
        int unsigned first_row;
        if (slot % CorePixelCols == 0) begin
          if (hits != null) begin
            append_records(event_item, hits);
          end
          hits = new(slot / CorePixelCols);
        end
        first_row = RegionPixelRows * $urandom_range(0, 20) + offset;
        hits.add_run(slot % CorePixelCols, first_row, lengths[index]);
        slot++;
      end
    end
    append_records(event_item, hits);

    // The first and the last row of a column
    hits = new(FullCoreCols - 1);
    hits.add_run(0, 0, 5);
    hits.add_run(3, ColumnRows - 17, 17);
    hits.add_run(7, ColumnRows - 1, 1);
    hits.add_run(6, ColumnRows - 16, 16);
    append_records(event_item, hits);
    for (int flags = 0; flags < 4; flags++) begin
      test_event copy;
      copy = copy_event(event_item);
      copy.tot_present = flags[1];
      copy.toa_present = flags[0];
      set_layouts(copy, 0);
      queue_event(copy);
    end
    end_scenario();
  endtask

  // Several runs in one pixel column, with every step code
  task automatic scenario_runs_per_column();
    test_event event_item;
    int unsigned gaps[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 12, 20, 45, 100};
    begin_scenario("runs_per_pixel_column");
    for (int round = 0; round < 6; round++) begin
      event_item = new_event(1'b1);
      event_item.toa_present = round[0];
      for (int unsigned column = 0; column < 6; column++) begin
        column_hits hits;
        hits = new(8 * round + column);
        for (int unsigned pixel_column = 0; pixel_column < CorePixelCols; pixel_column++) begin
          int unsigned row;
          row = $urandom_range(0, 5);
          while (row < ColumnRows) begin
            int unsigned length;
            length = (column == 0) ?
                1 : (column == 1) ? 16 * $urandom_range(1, 2) : random_run_length();
            hits.add_run(pixel_column, row, length);
            row += length + ((column == 0) ? 1 : gaps[$urandom_range(0, gaps.size()-1)]);
            if ((column != 0) && ($urandom_range(0, 5) == 0)) begin
              break;
            end
            if ((column == 0) && (row > 40)) begin
              break;
            end
          end
        end
        append_records(event_item, hits);
      end
      set_layouts(event_item, 3);
      queue_event(event_item);
    end
    end_scenario();
  endtask

  // Items of 1 to 16 runs: the last record of a column (region column 0, region row r) ends a run
  // that waited at region row r - 2, two runs of its own per pixel column, and the open runs of
  // region column 1 from region row r - 1
  task automatic scenario_item_runs();
    test_event   event_item;
    int unsigned column;
    begin_scenario("item_run_counts");
    column = 0;
    event_item = new_event(1'b1);
    for (int runs = 1; runs <= int'(ItemRunsMax); runs++) begin
      for (int round = 0; round < 3; round++) begin
        column_hits hits;
        bit chosen[16];
        int unsigned count;
        int unsigned region_row;
        int unsigned top_row;
        do begin
          count = 0;
          foreach (chosen[slot]) begin
            chosen[slot] = 1'b0;
          end
          while (count < runs) begin
            int unsigned slot;
            slot = $urandom_range(0, 15);
            if (!chosen[slot]) begin
              chosen[slot] = 1'b1;
              count++;
            end
          end
        end while (!(chosen[4] || chosen[5] || chosen[6] || chosen[7] || chosen[8] || chosen[9] ||
                     chosen[10] || chosen[11]));
        hits = new(column);
        region_row = $urandom_range(2, FullRegionRows - 1);
        top_row = RegionPixelRows * region_row;
        for (int unsigned pixel_column = 0; pixel_column < RegionPixelCols; pixel_column++) begin
          if (chosen[pixel_column]) begin
            hits.add(pixel_column, top_row - 5);
          end
          if (chosen[4+pixel_column]) begin
            hits.add(pixel_column, top_row);
          end
          if (chosen[8+pixel_column]) begin
            hits.add(pixel_column, top_row + 2);
          end
          if (chosen[12+pixel_column]) begin
            hits.add(RegionPixelCols + pixel_column, top_row - 1);
          end
        end
        append_records(event_item, hits);
        column++;
        if (column == FullCoreCols) begin
          set_layouts(event_item, 4);
          queue_event(event_item);
          column = 0;
          event_item = new_event(1'b1);
          event_item.toa_present = bit'($urandom);
        end
      end
    end
    set_layouts(event_item, 4);
    queue_event(event_item);
    end_scenario();
  endtask

  // The last record of a column in either region column, ending runs of both
  task automatic scenario_last_record();
    test_event event_item;
    begin_scenario("last_record_both_region_columns");
    for (int round = 0; round < 8; round++) begin
      event_item = new_event(1'b1);
      event_item.toa_present = round[0];
      for (int unsigned column = 0; column < 10; column++) begin
        column_hits  hits;
        int unsigned region_row;
        hits = random_column_hits(5 * column + round % 5);
        region_row = $urandom_range(10, FullRegionRows - 1);
        for (int unsigned pixel_column = 0; pixel_column < CorePixelCols; pixel_column++) begin
          hits.add_run(pixel_column, RegionPixelRows * region_row - $urandom_range(0, 20),
                       $urandom_range(1, 4));
          if ((pixel_column / RegionPixelCols == column % 2) || ($urandom_range(0, 1) == 0)) begin
            hits.add_run(pixel_column, RegionPixelRows * region_row + $urandom_range(0, 3),
                         RegionPixelRows);
          end
        end
        for (int unsigned row = RegionPixelRows * (region_row + 1); row < ColumnRows; row++) begin
          for (int unsigned pixel_column = 0; pixel_column < CorePixelCols; pixel_column++) begin
            hits.remove(pixel_column, row);
          end
        end
        append_records(event_item, hits);
      end
      set_layouts(event_item, 4);
      queue_event(event_item);
    end
    end_scenario();
  endtask

  // ToT and ToA each on and off, with rows stored in every layout
  task automatic scenario_fields();
    test_event event_item;
    begin_scenario("fields");
    for (int flags = 0; flags < 4; flags++) begin
      for (int round = 0; round < 6; round++) begin
        event_item = new_event(1'b1);
        event_item.tot_present = flags[1];
        event_item.toa_present = flags[0];
        fill_columns(event_item, $urandom_range(1, 4));
        set_layouts(event_item, 1);
        queue_event(event_item);
      end
    end
    end_scenario();
  endtask

  // Open runs at the cut, so the end's own item is not empty
  function automatic test_event open_cut_event();
    test_event   event_item;
    column_hits  hits;
    int unsigned region_row;
    event_item = new_event(1'b1);
    event_item.tot_present = bit'($urandom);
    event_item.toa_present = bit'($urandom);
    fill_columns(event_item, $urandom_range(0, 2));
    hits = random_column_hits(FullCoreCols - 1 - $urandom_range(0, 3));
    region_row = $urandom_range(2, FullRegionRows - 1);
    for (int unsigned row = RegionPixelRows * (region_row + 1); row < ColumnRows; row++) begin
      for (int unsigned pixel_column = 0; pixel_column < CorePixelCols; pixel_column++) begin
        hits.remove(pixel_column, row);
      end
    end
    for (int unsigned pixel_column = 0; pixel_column < CorePixelCols; pixel_column++) begin
      if ($urandom_range(0, 2) != 0) begin
        hits.add_run(pixel_column, RegionPixelRows * (region_row + 1) - $urandom_range(1, 15),
                     $urandom_range(16, 20));
      end
    end
    append_records(event_item, hits);
    event_item.records[$].column_last = 1'b0;
    event_item.end_reset = 1'b1;
    set_layouts(event_item, 4);
    return event_item;
  endfunction

  // Every cap over busy events, so that each item is the first dropped once, and caps at exactly
  // the end of an item and one bit short of it
  task automatic scenario_size_cap();
    test_event   event_item;
    test_event   capped;
    prediction   result;
    int unsigned bits;
    begin_scenario("size_cap");
    for (int round = 0; round < 10; round++) begin
      if (round % 3 == 2) begin
        event_item = open_cut_event();
      end else begin
        event_item = new_event(1'b1);
        event_item.tot_present = bit'($urandom);
        event_item.toa_present = bit'($urandom);
        fill_columns(event_item, $urandom_range(1, 4));
        set_layouts(event_item, 4);
      end
      bits = event_bits(event_item);
      for (int unsigned cap = 0; cap <= (bits + PayloadBits - 1) / PayloadBits + 1; cap++) begin
        capped = copy_event(event_item);
        capped.busy = 1'b1;
        capped.size_cap = cap;
        queue_event(capped);
        while (drive_queue.size() > 200) begin
          @(posedge clk);
        end
      end
    end

    for (int edge_bits = 0; edge_bits < 2; edge_bits++) begin
      int unsigned found;
      found = 0;
      for (int attempt = 0; (attempt < 3000) && (found < 4); attempt++) begin
        event_item = (attempt % 4 == 3) ? open_cut_event() : new_event(1'b1);
        if (attempt % 4 != 3) begin
          event_item.toa_present = bit'($urandom);
          fill_columns(event_item, $urandom_range(1, 3));
          set_layouts(event_item, 4);
        end
        event_item.busy = 1'b0;
        result = predict(event_item, 1'b0);
        foreach (result.item_ends[index]) begin
          if ((result.item_ends[index] % PayloadBits == edge_bits) &&
              (result.item_ends[index] > PayloadBits)) begin
            capped = copy_event(event_item);
            capped.busy = 1'b1;
            capped.size_cap = result.item_ends[index] / PayloadBits;
            queue_event(capped);
            found++;
            break;
          end
        end
      end
    end
    end_scenario();
  endtask

  // Events cut by a matrix reset after every record
  task automatic scenario_matrix_reset();
    test_event event_item;
    test_event cut;
    begin_scenario("matrix_reset_ends");
    for (int round = 0; round < 6; round++) begin
      event_item = (round % 2 == 0) ? open_cut_event() : random_clustered_event();
      event_item.busy = 1'b0;
      event_item.end_reset = 1'b0;
      for (int unsigned count = 0; count <= event_item.records.size(); count++) begin
        cut = cut_event(event_item, count);
        cut.start_reset = ($urandom_range(0, 3) == 0);
        if ($urandom_range(0, 3) == 0) begin
          cut.busy = 1'b1;
          cut.size_cap = random_cap(cut);
        end
        queue_event(cut);
        while (drive_queue.size() > 200) begin
          @(posedge clk);
        end
      end
    end
    end_scenario();
  endtask

  // Random clustered events with the output held off for random stretches
  task automatic scenario_backpressure();
    begin_scenario("output_backpressure");
    out_stretches = 1'b1;
    for (int index = 0; index < 150; index++) begin
      if (index % 50 == 0) begin
        in_rate = $urandom_range(40, 100);
      end
      queue_event(random_clustered_event());
      while (drive_queue.size() > 200) begin
        @(posedge clk);
      end
    end
    end_scenario();
  endtask

  // Reset in the middle of a clustered event, with runs open, and a new event in the first cycle
  // after it whose records would continue those runs
  task automatic scenario_reset();
    test_event   first;
    test_event   next;
    column_hits  hits;
    int unsigned target;
    begin_scenario("reset_in_clustered_event");
    for (int round = 0; round < 16; round++) begin
      first = new_event(1'b1);
      first.toa_present = round[0];
      hits = new(7);
      hits.add_run(0, 0, 12);
      hits.add_run(5, 0, 30);
      hits.add_run(2, 40, 3);
      append_records(first, hits);
      append_records(first, random_column_hits(9));
      set_layouts(first, 0);
      out_rate = (round % 4 == 0) ? 100 : 20;
      target   = items_accepted + 1 + $urandom_range(1, 6);
      queue_event(first);
      while (items_accepted < target) begin
        @(posedge clk);
      end
      repeat ($urandom_range(0, 8)) @(posedge clk);

      // The next event is queued in reset and presented in the first cycle after
      next = new_event(round % 4 != 3);
      next.toa_present = round[0];
      hits = new(7);
      hits.add_run(0, 12, 2);
      hits.add_run(5, 12, 4);
      append_records(next, hits);
      set_layouts(next, 0);
      @(negedge clk);
      rst_n = 1'b0;
      drive_queue.delete();
      expect_blocks.delete();
      expect_losses.delete();
      expect_frees.delete();
      expect_sent = sent_checked;
      queue_event(next);
      repeat ($urandom_range(1, 4)) @(negedge clk);
      rst_n = 1'b1;
      last_progress = cycle;
      cover_resets++;
      out_rate = 100;
      wait_drained();
    end
    end_scenario();
  endtask

  // Unclustered triggered and frame events between clustered ones, on the same records
  task automatic scenario_unclustered();
    test_event event_item;
    test_event plain;
    begin_scenario("unclustered_between_clustered");
    for (int round = 0; round < 40; round++) begin
      if (round % 10 == 0) begin
        in_rate  = $urandom_range(50, 100);
        out_rate = $urandom_range(30, 100);
      end
      event_item = random_clustered_event();
      queue_event(event_item);
      plain = copy_event(event_item);
      plain.clustered = 1'b0;
      if (plain.busy) begin
        plain.size_cap = random_cap(plain);
      end
      queue_event(plain);
      queue_event(random_frame_event());
      queue_event(random_clustered_event());
      while (drive_queue.size() > 200) begin
        @(posedge clk);
      end
    end
    end_scenario();
  endtask

  // Discard reads and unknown tags with the clustered flag
  task automatic scenario_discard();
    test_event event_item;
    begin_scenario("discard_and_unknown_clustered");
    for (int round = 0; round < 20; round++) begin
      event_item = random_clustered_event();
      event_item.silent = 1'b1;
      event_item.busy = 1'b0;
      queue_event(event_item);
      event_item = new_event(1'b1);
      event_item.owner = 1'b0;
      event_item.start_reset = bit'($urandom);
      event_item.end_reset = event_item.start_reset;
      queue_event(event_item);
      queue_event(random_clustered_event());
    end
    end_scenario();
  endtask

  // Every kind of event at random rates
  task automatic scenario_random();
    test_event event_item;
    begin_scenario("random_mix");
    for (int index = 0; index < int'(RandomEvents); index++) begin
      int unsigned kind;
      if (index % 150 == 0) begin
        in_rate = $urandom_range(30, 100);
        out_stretches = ($urandom_range(0, 2) == 0);
        out_rate = ($urandom_range(0, 3) == 0) ? $urandom_range(2, 20) : $urandom_range(50, 100);
        $display("[tb_enc_cluster] random event %0d: %0d blocks checked, input rate %0d%%, %s",
                 index, blocks_checked, in_rate, out_stretches ? "output stretches" : $sformatf
                 ("output rate %0d%%", out_rate));
      end
      kind = $urandom_range(0, 19);
      if (kind < 13) begin
        event_item = random_clustered_event();
      end else if (kind < 15) begin
        event_item = random_clustered_event();
        event_item.clustered = 1'b0;
      end else if (kind < 17) begin
        event_item = random_frame_event();
      end else if (kind < 18) begin
        event_item = random_clustered_event();
        event_item.clustered = bit'($urandom);
        event_item.silent = 1'b1;
        event_item.busy = 1'b0;
      end else begin
        event_item = new_event(bit'($urandom));
        event_item.owner = 1'b0;
      end
      if (event_item.stream && ($urandom_range(0, 3) == 0)) begin
        event_item.busy = 1'b1;
        event_item.size_cap = random_cap(event_item);
      end
      event_item.end_gap = ($urandom_range(0, 9) == 0) ? $urandom_range(1, 5) : 0;
      queue_event(event_item);
      while (drive_queue.size() > 200) begin
        @(posedge clk);
      end
    end
    end_scenario();
  endtask

  task automatic check_cover(string name, int unsigned count);
    if (count == 0) begin
      fail($sformatf("cover point never reached: %s", name));
    end
  endtask

  task automatic scenario_cover();
    begin_scenario("cover_points");
    for (int length = 1; length <= int'(RunPixelsMax); length++) begin
      check_cover($sformatf("run of %0d pixels sent", length), cover_run_length[length]);
    end
    check_cover("run across a region boundary", cover_run_across);
    check_cover("run right after a run of 16", cover_run_after_sixteen);
    check_cover("row step 0", cover_step[0]);
    check_cover("row step 1 to 8", cover_step[1]);
    check_cover("long row step", cover_step[2]);
    for (int runs = 1; runs <= int'(ItemRunsMax); runs++) begin
      check_cover($sformatf("item of %0d runs", runs), cover_item_runs[runs]);
    end
    check_cover("two runs of one pixel column in an item", cover_column_two_runs);
    check_cover("three runs of one pixel column in an item", cover_column_three_runs);
    check_cover("last record ending runs of both region columns", cover_last_both_columns);
    check_cover("event end item sent", cover_end_item_kept);
    check_cover("event end item dropped", cover_end_item_dropped);
    check_cover("item of exactly one part", cover_item_part_exact);
    check_cover("item of two parts", cover_item_two_parts);
    check_cover("item of three or more parts", cover_item_more_parts);
    check_cover("dropped item of several parts", cover_dropped_parts);
    check_cover("cap at the end of an item", cover_cap_exact);
    check_cover("cap one bit short of an item", cover_cap_one_over);
    check_cover("cap inside an item", cover_cap_inside);
    check_cover("cap before an item", cover_cap_before);
    check_cover("cap at the last item of a column", cover_cap_last_item);
    foreach (cover_fields[flags]) begin
      check_cover($sformatf("ToT %0d and ToA %0d", flags / 2, flags % 2), cover_fields[flags]);
    end
    check_cover("ToT sent for a row stored without it", cover_tot_absent);
    check_cover("ToA sent for a row stored without it", cover_toa_absent);
    check_cover("open runs at a matrix reset end", cover_matrix_cut);
    check_cover("records of one region column in consecutive cycles", cover_same_column_next);
    check_cover("records of both region columns in consecutive cycles", cover_other_column_next);
    check_cover("records q = 2, 7, 8 in consecutive cycles", cover_review_triple);
    check_cover("reset in a clustered event", cover_resets);
    check_cover("unclustered event after a clustered one", cover_unclustered_between);
    check_cover("frame event", cover_frame);
    check_cover("clustered discard read", cover_discard);
    check_cover("clustered unknown tag", cover_unknown);
    check_cover("output held off", cover_out_stall);
    if (cycles_checked == 0) begin
      fail("cycle rule never checked");
    end
    $display("[tb_enc_cluster] cover: items by runs 1 %0d, 4 %0d, 8 %0d, 12 %0d, 16 %0d",
             cover_item_runs[1], cover_item_runs[4], cover_item_runs[8], cover_item_runs[12],
             cover_item_runs[16]);
    $display("[tb_enc_cluster] cover: next record same region column %0d, other %0d, q 2 7 8 %0d",
             cover_same_column_next, cover_other_column_next, cover_review_triple);
    $display(
        "[tb_enc_cluster] cover: cap exact %0d, one over %0d, inside %0d, last item %0d, %s %0d",
        cover_cap_exact, cover_cap_one_over, cover_cap_inside, cover_cap_last_item,
        "end item dropped", cover_end_item_dropped);
    end_scenario();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    in_rate = 100;
    out_rate = 100;
    out_stretches = 1'b0;
    stretch_level = 1'b1;
    stretch_left = 0;
    last_progress = 0;
    last_clustered = 1'b0;
    scenario_name = "reset";

    // Assert reset before the first edge, from a random state
    rst_n = 1'b1;
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    repeat ($urandom_range(2, 6)) @(negedge clk);
    rst_n = 1'b1;

    scenario_hand_cases();
    scenario_review_case();
    scenario_interleave(1'b0);
    scenario_interleave(1'b1);
    scenario_run_lengths();
    scenario_runs_per_column();
    scenario_item_runs();
    scenario_last_record();
    scenario_fields();
    scenario_size_cap();
    scenario_matrix_reset();
    scenario_backpressure();
    scenario_reset();
    scenario_unclustered();
    scenario_discard();
    scenario_random();
    scenario_cover();

    $display("[tb_enc_cluster] %0d events, %0d blocks, %0d losses, %0d tag frees, %0d cycles timed",
             events_queued, blocks_checked, losses_checked, frees_checked, cycles_checked);
    $display("tb_enc_cluster: %0d passed, %0d failed", scenarios_passed, scenarios_failed);
    if (scenarios_failed == 0) begin
      $finish;
    end else begin
      $fatal(1, "tb_enc_cluster failed");
    end
  end

endmodule
