// Event builder testbench

module tb_evb #(
    parameter int unsigned NUM_CORE_COLS = 8
);

  import jr_pkg::*;
  import jr_evb_pkg::*;

  localparam time FastHalfPeriod = 1ns;
  localparam time BxHalfPeriod = FastHalfPeriod * PhasesPerBc;
  localparam int unsigned IssuePhase = 3;
  localparam int unsigned StallLimit = 40_000;
  localparam int unsigned CycleLimit = 6_000_000;
  localparam int unsigned MessagesMax = 12;
  localparam int unsigned MaxRegion = 2 * FullRegionRows - 1;
  localparam int unsigned NumFrameCodes = 1 << FrameCodeWidth;
  localparam int unsigned OffsetBitsMin = $clog2(FrameLengthMin);

  // ---------------------------------------------------------------------------
  // Stimulus and expected data

  class region_data;
    int unsigned column;
    int unsigned region;
    bit [RegionPixels-1:0] hitmap;
    int unsigned tot[RegionPixels];
    int unsigned toa[RegionPixels];
    bit binary;
    bit stored_toa;
    int unsigned offset;

    function int unsigned hits();
      hits = 0;
      foreach (tot[pixel]) begin
        hits += hitmap[pixel];
      end
    endfunction

    // ToT and ToA as the hit data carries them
    function int unsigned sent_tot(int pixel);
      return binary ? 0 : tot[pixel];
    endfunction

    function int unsigned sent_toa(int pixel);
      return stored_toa ? toa[pixel] : ToaAbsent;
    endfunction

    // Stored fields in slot order: every ToT, then every ToA
    function void stored_fields(ref int unsigned fields[$]);
      fields.delete();
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        if (hitmap[pixel] && !binary) begin
          fields.push_back(tot[pixel]);
        end
      end
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        if (hitmap[pixel] && stored_toa) begin
          fields.push_back(toa[pixel]);
        end
      end
    endfunction

    // One beat per slot row, and one without slot rows
    function int unsigned beats();
      int unsigned fields;
      fields = hits() * ((binary ? 0 : 1) + (stored_toa ? 1 : 0));
      return (fields == 0) ? 1 : (fields + SlotsPerRow - 1) / SlotsPerRow;
    endfunction
  endclass

  class read_item;
    bit owner;
    bit discard;
    bit matrix_reset;
    bit [TagWidth-1:0] tag;
    bit [BcidWidth-1:0] bcid;
    bit stream;
    int unsigned frame_code;
    bit [BeatTsWidth-1:0] first_ts;
    region_data regions[$];
    int unsigned push_cycle;
    int unsigned matrix_epoch;
    bit clustered;

    function int unsigned hits();
      hits = 0;
      foreach (regions[index]) begin
        hits += regions[index].hits();
      end
    endfunction

    // The last record of a core column holds the column's last beat
    function bit column_last(int index);
      for (int later = index + 1; later < regions.size(); later++) begin
        if (regions[later].column == regions[index].column) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Only the owner read of a frame gives a frame event
    function bit frame();
      return owner && stream;
    endfunction

    function int unsigned frame_length();
      return FrameLengthMin << frame_code;
    endfunction
  endclass

  // One column's queued part of a read
  class column_part;
    bit [TagWidth-1:0] tag;
    int unsigned ready_bc;
    col_beat_t beats[$];
  endclass

  // Decoded event
  class decoded_event;
    bit [PayloadBits-1:0] start;
    bit stream[$];
    int unsigned start_cycle;
  endclass

  // ---------------------------------------------------------------------------
  // Bench signals

  logic clk_480;
  logic clk_bx;
  logic rst_n;
  int unsigned cycle;
  int unsigned bc;
  int unsigned errors;

  logic [PhaseWidth-1:0] bx_phase;
  logic bx_start;
  periph_cfg_t cfg;
  logic matrix_in_reset;
  logic [NUM_CORE_COLS-1:0] beat_valid;
  col_beat_t [NUM_CORE_COLS-1:0] beat;
  logic [NUM_CORE_COLS-1:0][ColCreditWidth-1:0] credit;
  logic desc_valid;
  read_desc_t desc;
  logic desc_ready;
  logic issue_ok;
  logic free_valid;
  logic [TagWidth-1:0] free_tag;
  logic event_sent;
  logic busy;
  logic out_valid;
  block_t out_block;
  logic out_ready;
  logic loss_valid;
  logic [CoreColWidth-1:0] loss_column;
  loss_cause_e loss_cause;
  logic [LossReportWidth-1:0] loss_count;

  // Models
  read_item read_queue[$];
  read_item expect_events[$];
  read_item queued_reads[$];
  read_item item_reads[$];
  read_item item_read;
  int unsigned item_index;
  bit [TagWidth-1:0] expect_frees[$];
  column_part column_parts[NUM_CORE_COLS][$];
  int column_credit[NUM_CORE_COLS];
  bit column_in_reset;
  bit [NumTags-1:0] tag_busy;
  int unsigned busy_change_cycle[$];
  bit busy_change_value[$];
  decoded_event open_event;
  int unsigned matrix_epoch;

  // Counters
  int unsigned events_checked;
  int unsigned events_closed;
  int unsigned records_checked;
  int unsigned reads_issued;
  int unsigned issue_in_reset;
  int unsigned issue_drops;
  int unsigned queue_full_trials;
  bit issue_ok_seen;
  bit handoff_seen;
  int unsigned frees_seen;
  int unsigned sent_seen;
  int unsigned last_progress;
  int unsigned loss_seen[NUM_CORE_COLS][2];
  int unsigned loss_expected[NUM_CORE_COLS][2];
  int unsigned truncated_events;
  int unsigned busy_events;
  int unsigned column_switches;
  int unsigned lost_cycles;
  int unsigned lost_since_pop;
  int previous_pop_column;
  bit [NUM_CORE_COLS-1:0] cost_done;
  bit cost_open;
  bit timing_open;
  int timing_take_cycle;
  bit timing_take_owner;
  int unsigned timing_checked;
  int unsigned credit_pops[NUM_CORE_COLS];
  int unsigned credit_expected[NUM_CORE_COLS];
  bit credit_known;
  int unsigned credit_checked;
  int unsigned frame_events[NumFrameCodes];
  int unsigned frame_empty_events;
  int unsigned frame_truncated_events;
  int unsigned frame_repeats;
  int unsigned frame_repeats_two_beats;
  int unsigned beats_queued[EntrySlotRowsMax];
  int unsigned records_by_beats[EntrySlotRowsMax];
  int unsigned toa_events[2];
  int unsigned records_cut;
  int unsigned toa_change_cycle[$];
  bit toa_change_value[$];
  int unsigned frame_ts_wraps;
  int unsigned frame_last_offsets;
  int unsigned frame_after_triggered;
  bit previous_event_frame;
  int unsigned clustered_events;
  int unsigned clustered_records;
  int unsigned cluster_frames;
  int unsigned cluster_discards;
  int unsigned cluster_flips_in_take;
  int unsigned cluster_flips_after_take;
  int unsigned column_last_records[2];
  int unsigned column_last_in_cluster;
  int unsigned cluster_hits_lost;
  int unsigned cluster_truncated_events;
  int unsigned wide_loss_reports;

  // Knobs
  int unsigned stall_percent;
  int unsigned out_percent;
  int unsigned unknown_percent;
  int unsigned discard_percent;
  int unsigned fill_percent;
  int unsigned frame_percent;
  int unsigned toa_stored_percent;
  bit busy_random;
  bit toa_random;
  int unsigned cluster_flip_percent;
  bit matrix_in_reset_seen;

  // ---------------------------------------------------------------------------
  // Clocks, phase and reset

  initial begin
    clk_480 = 1'b0;
    #(FastHalfPeriod);
    forever begin
      clk_480 = 1'b1;
      #(FastHalfPeriod);
      clk_480 = 1'b0;
      #(FastHalfPeriod);
    end
  end

  initial begin
    clk_bx = 1'b0;
    #(FastHalfPeriod);
    forever begin
      clk_bx = 1'b1;
      #(BxHalfPeriod);
      clk_bx = 1'b0;
      #(BxHalfPeriod);
    end
  end

  // Phase 0 is the fast cycle that starts at a clk_bx edge
  always @(posedge clk_480) begin
    cycle <= cycle + 1;
    bx_phase <= PhaseWidth'(cycle % PhasesPerBc);
    bx_start <= (cycle % PhasesPerBc) == 0;
  end

  initial begin
    bx_phase = '0;
    bx_start = 1'b1;
    cycle = 0;
  end

  jr_evb #(
      .NUM_CORE_COLS(NUM_CORE_COLS)
  ) u_dut (
      .clk_480_i                (clk_480),
      .rst_ni                   (rst_n),
      .bx_phase_i               (bx_phase),
      .bx_start_i               (bx_start),
      .cfg_i                    (cfg),
      .matrix_in_reset_i        (matrix_in_reset),
      .col_evb_beat_valid_i     (beat_valid),
      .col_evb_beat_i           (beat),
      .evb_col_credit_o         (credit),
      .trig_evb_desc_valid_i    (desc_valid),
      .trig_evb_desc_i          (desc),
      .evb_trig_desc_ready_o    (desc_ready),
      .evb_trig_issue_ok_o      (issue_ok),
      .evb_trig_tag_free_valid_o(free_valid),
      .evb_trig_tag_free_tag_o  (free_tag),
      .evb_cfg_event_sent_o     (event_sent),
      .out_evb_busy_i           (busy),
      .enc_out_valid_o          (out_valid),
      .enc_out_block_o          (out_block),
      .out_enc_ready_i          (out_ready),
      .evb_mon_loss_valid_o     (loss_valid),
      .evb_mon_loss_column_o    (loss_column),
      .evb_mon_loss_cause_o     (loss_cause),
      .evb_mon_loss_count_o     (loss_count)
  );

  function automatic void fail(string message);
    errors++;
    if (errors <= MessagesMax) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Column sources: one beat per BC, only with a credit

  function automatic void queue_column_parts(read_item read, int unsigned delay);
    for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
      column_part part;
      part = new();
      part.tag = read.tag;
      part.ready_bc = bc + delay;
      foreach (read.regions[index]) begin
        region_data  region;
        int unsigned fields [$];
        col_beat_t   first;
        region = read.regions[index];
        if (region.column != column) begin
          continue;
        end
        first = '0;
        first.tag = read.tag;
        first.region = RegionIndexWidth'(region.region);
        first.hitmap = region.hitmap;
        first.layout.tot = !region.binary;
        first.layout.toa = region.stored_toa;
        if (read.stream) begin
          first.ts = BeatTsWidth'(read.first_ts + BeatTsWidth'(region.offset));
        end else if (frame_percent != 0) begin
          first.ts = BeatTsWidth'($urandom);
        end

        // Slot row k of the entry in beat k; slots past the stored fields hold anything
        region.stored_fields(fields);
        for (int beat_index = 0; beat_index < int'(region.beats()); beat_index++) begin
          col_beat_t beat;
          beat = first;
          beat.index = BeatIndexWidth'(beat_index);
          beat.slots = {$urandom, $urandom};
          for (int slot = 0; slot < int'(SlotsPerRow); slot++) begin
            if (beat_index * SlotsPerRow + slot < fields.size()) begin
              beat.slots[slot] = TotWidth'(fields[beat_index*SlotsPerRow+slot]);
            end
          end
          part.beats.push_back(beat);
        end
        beats_queued[region.beats()-1]++;
      end
      if (part.beats.size() == 0) begin
        col_beat_t marker;
        marker = '0;
        marker.tag = read.tag;
        marker.empty = 1'b1;
        part.beats.push_back(marker);
      end
      part.beats[$].last = 1'b1;
      column_parts[column].push_back(part);
    end
  endfunction

  always @(posedge clk_bx) begin
    bc <= bc + 1;
    for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
      if (column_in_reset) begin
        column_credit[column] = ColFifoDepth;
        column_parts[column].delete();
        beat_valid[column] <= 1'b0;
        beat[column] <= col_beat_t'($urandom);
      end else begin
        column_credit[column] += int'(credit[column]);
        if ((column_parts[column].size() != 0) && (column_parts[column][0].ready_bc <= bc) &&
            (column_credit[column] > 0) && ($urandom_range(
                1, 100
            ) > stall_percent)) begin
          beat_valid[column] <= 1'b1;
          beat[column] <= column_parts[column][0].beats.pop_front();
          column_credit[column]--;
          if (column_parts[column][0].beats.size() == 0) begin
            void'(column_parts[column].pop_front());
          end
        end else begin
          beat_valid[column] <= 1'b0;
          beat[column] <= col_beat_t'($urandom);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read source: owner reads under issue permission, one per BC

  always @(negedge clk_480) begin
    out_ready <= ($urandom_range(1, 100) <= out_percent);
  end

  function automatic read_desc_t make_desc(read_item read);
    make_desc.owner = read.owner;
    make_desc.discard = read.discard;
    make_desc.matrix_reset = read.matrix_reset;
    make_desc.tag = read.tag;
    make_desc.bcid = read.bcid;
    make_desc.stream = read.stream;
    make_desc.frame_code = FrameCodeWidth'(read.frame_code);
    make_desc.first_ts = read.first_ts;
  endfunction

  // Busy toggles slowly, and every change is kept for the header check
  initial begin
    busy = 1'b0;
    forever begin
      repeat ($urandom_range(40, 2500)) @(negedge clk_480);
      if (busy_random || busy) begin
        busy = !busy;
        busy_change_cycle.push_back(cycle);
        busy_change_value.push_back(busy);
      end
    end
  end

  function automatic bit value_seen(ref int unsigned change_cycle[$], ref bit change_value[$],
                                    input bit value, input int unsigned from_cycle,
                                    input int unsigned to_cycle);
    bit state;
    state = 1'b0;
    foreach (change_cycle[index]) begin
      if (change_cycle[index] <= from_cycle) begin
        state = change_value[index];
      end else if (change_cycle[index] <= to_cycle) begin
        if (state == value) begin
          return 1'b1;
        end
        state = change_value[index];
      end
    end
    return state == value;
  endfunction

  function automatic bit busy_seen(bit value, int unsigned from_cycle, int unsigned to_cycle);
    return value_seen(busy_change_cycle, busy_change_value, value, from_cycle, to_cycle);
  endfunction

  // ToA enable changes, each kept for the TOA_PRESENT check
  function automatic void set_toa_enable(bit value);
    if (cfg.toa_enable != value) begin
      cfg.toa_enable = value;
      toa_change_cycle.push_back(cycle);
      toa_change_value.push_back(value);
    end
  endfunction

  // The ToA enable toggles like busy while toa_random is set
  initial begin
    forever begin
      repeat ($urandom_range(20, 1500)) @(negedge clk_480);
      if (toa_random) begin
        set_toa_enable(!cfg.toa_enable);
      end
    end
  end

  // Flip the cluster enable in the cycle in which the builder takes a read, or in the cycle after
  // it, late in the cycle so that the take is settled
  initial begin
    bit taken_before;
    taken_before = 1'b0;
    forever begin
      bit taking;
      @(negedge clk_480);
      #(FastHalfPeriod / 2);
      taking = rst_n && u_dut.drain_desc_pop && u_dut.desc_pop_valid;
      if ((taking || taken_before) && ($urandom_range(1, 100) <= cluster_flip_percent)) begin
        cfg.cluster = !cfg.cluster;
        if (taking) begin
          cluster_flips_in_take++;
        end else begin
          cluster_flips_after_take++;
        end
      end
      taken_before = taking;
    end
  end

  // Count records cut by a matrix reset after their first beat was taken
  always @(posedge clk_480) begin
    if (rst_n && matrix_in_reset && !matrix_in_reset_seen) begin
      records_cut += u_dut.u_drain.held_valid_q || u_dut.u_drain.stage_held;
    end
    matrix_in_reset_seen <= matrix_in_reset;
  end

  // ---------------------------------------------------------------------------
  // Reference coding length, from the hit data format

  function automatic int unsigned split_bits(bit first, bit second);
    return (first && !second) ? 1 : ((first || second) ? 2 : 0);
  endfunction

  function automatic int unsigned tree_bits(bit [RegionPixels-1:0] hitmap);
    tree_bits = 0;
    for (int size = RegionPixels; size > 1; size = size / 2) begin
      for (int low = 0; low < int'(RegionPixels); low += size) begin
        bit first;
        bit second;
        first  = 0;
        second = 0;
        for (int pixel = low; pixel < low + size / 2; pixel++) begin
          first |= hitmap[pixel];
        end
        for (int pixel = low + size / 2; pixel < low + size; pixel++) begin
          second |= hitmap[pixel];
        end
        tree_bits += split_bits(first, second);
      end
    end
  endfunction

  // A frame event codes a step of 0 in 3 bits and other long steps in 11, and adds the offset
  function automatic int unsigned record_bits(region_data region, bit new_column, int previous,
                                              bit tot_present, bit toa_present, bit frame,
                                              int unsigned frame_code);
    int step;
    step = int'(region.region) - previous;
    record_bits = 1 + (new_column ? CoreColWidth : 0);
    if (step == 1) begin
      record_bits += 1;
    end else if (step >= 2 && step <= 9) begin
      record_bits += 5;
    end else if (frame && (step == 0)) begin
      record_bits += 3;
    end else begin
      record_bits += frame ? 11 : 10;
    end
    record_bits += frame ? OffsetBitsMin + frame_code : 0;
    record_bits += tree_bits(region.hitmap);
    record_bits += tot_present ? TotWidth * region.hits() : 0;
    record_bits += toa_present ? ToaWidth * region.hits() : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Block decoder

  function automatic int unsigned take(ref bit stream[$], ref int unsigned position,
                                       input int unsigned width);
    take = 0;
    for (int index = 0; index < int'(width); index++) begin
      if (position >= stream.size()) begin
        return 'hFFFF_FFFF;
      end
      take = (take << 1) | stream[position];
      position++;
    end
  endfunction

  // Returns 0 for a first-half code, 1 second half, 2 both
  function automatic int unsigned take_split(ref bit stream[$], ref int unsigned position);
    if (take(stream, position, 1) == 0) begin
      return 0;
    end
    return (take(stream, position, 1) == 0) ? 1 : 2;
  endfunction

  function automatic bit [RegionPixels-1:0] take_tree(ref bit stream[$], ref int unsigned position);
    bit [RegionPixels-1:0] nodes[$];
    take_tree = '0;
    // Walk the halves depth first with an explicit stack of pixel ranges
    nodes.push_back('1);
    while (nodes.size() != 0) begin
      bit [RegionPixels-1:0] range;
      bit [RegionPixels-1:0] low_half;
      bit [RegionPixels-1:0] high_half;
      int unsigned count;
      int unsigned code;
      range = nodes.pop_back();
      count = $countones(range);
      if (count == 1) begin
        take_tree |= range;
        continue;
      end
      low_half = '0;
      for (int pixel = 0, seen = 0; pixel < RegionPixels; pixel++) begin
        if (range[pixel]) begin
          if (seen < int'(count / 2)) begin
            low_half[pixel] = 1'b1;
          end
          seen++;
        end
      end
      high_half = range & ~low_half;
      code = take_split(stream, position);
      if (code != 0) begin
        nodes.push_back(high_half);
      end
      if (code != 1) begin
        nodes.push_back(low_half);
      end
      if (position > stream.size()) begin
        break;
      end
    end
  endfunction

  // Check one finished event against the head of the expected queue
  function automatic void check_event(decoded_event decoded, bit [PayloadBits-1:0] trailer);
    read_item expected;
    int unsigned position;
    int unsigned bit_count;
    int unsigned blocks;
    int unsigned valid_bits;
    int unsigned hits;
    int unsigned kept;
    int unsigned used;
    int unsigned previous_column;
    int previous;
    bit tot_present;
    bit toa_present;
    bit busy_flag;
    bit closed;
    bit frame;
    int unsigned frame_code;
    region_data decoded_regions[$];

    if (expect_events.size() == 0) begin
      fail($sformatf("event of tag %0d not expected", decoded.start[13:8]));
      return;
    end
    expected = expect_events.pop_front();
    events_checked++;

    // Event start fields
    busy_flag = decoded.start[28];
    tot_present = decoded.start[31];
    toa_present = decoded.start[35];
    frame = expected.frame();
    frame_code = frame ? expected.frame_code : 0;
    if ((decoded.start[13:8] != expected.tag) || (decoded.start[27:16] != expected.bcid) ||
        (decoded.start[29] != !expected.owner) ||
        (decoded.start[30] != expected.matrix_reset) || (decoded.start[32] != frame) ||
        (decoded.start[34:33] != frame_code) || (decoded.start[36] != expected.clustered) ||
        (decoded.start[63:37] != '0)) begin
      fail($sformatf(
           "event start %h, expected tag %0d bcid %0d owner %0d reset %0d stream %0d code %0d clustered %0d",
           decoded.start,
           expected.tag,
           expected.bcid,
           expected.owner,
           expected.matrix_reset,
           frame,
           frame_code,
           expected.clustered
           ));
    end
    if (!busy_seen(busy_flag, expected.push_cycle, decoded.start_cycle)) begin
      fail($sformatf(
           "tag %0d: BUSY %0d not seen between cycles %0d and %0d",
           expected.tag,
           busy_flag,
           expected.push_cycle,
           decoded.start_cycle
           ));
    end
    if (tot_present != !cfg.tot_suppress) begin
      fail($sformatf("tag %0d: TOT_PRESENT %0d", expected.tag, tot_present));
    end
    if (!value_seen(
            toa_change_cycle,
            toa_change_value,
            toa_present,
            expected.push_cycle,
            decoded.start_cycle
        )) begin
      fail($sformatf(
           "tag %0d: TOA_PRESENT %0d not seen between cycles %0d and %0d",
           expected.tag,
           toa_present,
           expected.push_cycle,
           decoded.start_cycle
           ));
    end
    if (busy_flag) begin
      busy_events++;
    end
    toa_events[toa_present]++;

    // Event end fields
    blocks = trailer[59:44];
    valid_bits = trailer[38:32];
    bit_count = (blocks == 0) ? 0 : (blocks - 1) * PayloadBits + valid_bits;
    if ((trailer[13:8] != expected.tag) || (trailer[42] != !expected.owner) ||
        (decoded.stream.size() != blocks * PayloadBits) || (valid_bits > PayloadBits) ||
        ((blocks != 0) && (valid_bits == 0))) begin
      fail($sformatf(
           "tag %0d: event end %h with %0d data bits", expected.tag, trailer, decoded.stream.size()
           ));
      return;
    end
    // A matrix reset after the read may close it early
    closed = trailer[41] && (expected.matrix_epoch != matrix_epoch);
    if (trailer[41] != (expected.matrix_reset || closed)) begin
      fail($sformatf("tag %0d: event end MATRIX_RESET %0d", expected.tag, trailer[41]));
    end

    // A clustered event sends runs, which this bench does not decode. Its end counts every hit
    // sent, and the hits of the items that the size cap drops under BUSY are reported TRUNCATED.
    if (expected.clustered) begin
      clustered_events++;
      if (closed) begin
        events_closed++;
      end else if ((trailer[31:16] > expected.hits()) ||
                   (trailer[40] != (trailer[31:16] < expected.hits())) ||
                   (!busy_flag && trailer[40])) begin
        fail($sformatf(
             "tag %0d: clustered event end with %0d hits, TRUNCATED %0d and BUSY %0d, %0d hits taken",
             expected.tag,
             trailer[31:16],
             trailer[40],
             busy_flag,
             expected.hits()
             ));
      end else begin
        cluster_hits_lost += expected.hits() - trailer[31:16];
        cluster_truncated_events += trailer[40];
      end
      previous_event_frame = 1'b0;
      return;
    end

    // Decode the records
    position = 0;
    previous = -1;
    previous_column = 0;
    hits = 0;
    while (position < bit_count) begin
      region_data  region;
      int unsigned code;
      region = new();
      if (take(decoded.stream, position, 1) == 1) begin
        previous_column = take(decoded.stream, position, CoreColWidth);
        previous = -1;
      end
      region.column = previous_column;
      if (take(decoded.stream, position, 1) == 1) begin
        region.region = previous + 1;
      end else if (take(decoded.stream, position, 1) == 1) begin
        code = take(decoded.stream, position, 3);
        region.region = previous + 2 + int'(code);
      end else if (frame && (take(decoded.stream, position, 1) == 1)) begin
        region.region = previous;
        if (previous < 0) begin
          fail($sformatf("tag %0d: repeated region at the start of a column", expected.tag));
        end
      end else begin
        region.region = take(decoded.stream, position, RegionIndexWidth);
      end
      if (frame) begin
        region.offset = take(decoded.stream, position, OffsetBitsMin + frame_code);
      end
      previous = region.region;
      region.hitmap = take_tree(decoded.stream, position);
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        if (region.hitmap[pixel] && tot_present) begin
          region.tot[pixel] = take(decoded.stream, position, TotWidth);
        end
      end
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        if (region.hitmap[pixel] && toa_present) begin
          region.toa[pixel] = take(decoded.stream, position, ToaWidth);
        end
      end
      hits += region.hits();
      decoded_regions.push_back(region);
    end
    if (position != bit_count) begin
      fail($sformatf("tag %0d: records end at bit %0d of %0d", expected.tag, position, bit_count));
    end
    for (int index = int'(bit_count); index < decoded.stream.size(); index++) begin
      if (decoded.stream[index] != 0) begin
        fail($sformatf("tag %0d: padding bit %0d set", expected.tag, index));
        break;
      end
    end

    // Records kept under the size cap while busy
    kept = expected.regions.size();
    used = 0;
    if (busy_flag) begin
      foreach (expected.regions[index]) begin
        bit new_column;
        new_column = (index == 0) ||
            (expected.regions[index].column != expected.regions[index-1].column);
        used += record_bits(
            expected.regions[index],
            new_column,
            new_column ? -1 : int'(expected.regions[index-1].region),
            tot_present,
            toa_present,
            frame,
            frame_code
        );
        if (used > cfg.size_cap * PayloadBits) begin
          kept = index;
          break;
        end
      end
    end
    if (closed) begin
      events_closed++;
      kept = (decoded_regions.size() < kept) ? decoded_regions.size() : kept;
    end else if (trailer[40] != (kept < expected.regions.size())) begin
      fail($sformatf(
           "tag %0d: TRUNCATED %0d with %0d of %0d records kept",
           expected.tag,
           trailer[40],
           kept,
           expected.regions.size()
           ));
    end
    if (trailer[40]) begin
      truncated_events++;
    end
    if (frame) begin
      frame_events[frame_code]++;
      frame_empty_events += (expected.regions.size() == 0);
      frame_truncated_events += trailer[40];
      frame_after_triggered += !previous_event_frame;
    end
    previous_event_frame = frame;
    if (decoded_regions.size() != kept) begin
      fail($sformatf(
           "tag %0d: %0d records, expected %0d", expected.tag, decoded_regions.size(), kept));
    end
    foreach (decoded_regions[index]) begin
      region_data want;
      region_data got;
      if (index >= int'(kept)) begin
        break;
      end
      want = expected.regions[index];
      got  = decoded_regions[index];
      if ((got.column != want.column) || (got.region != want.region) ||
          (got.hitmap != want.hitmap) || (frame && (got.offset != want.offset))) begin
        fail($sformatf(
             "tag %0d record %0d: column %0d region %0d map %h offset %0d, want %0d %0d %h %0d",
             expected.tag,
             index,
             got.column,
             got.region,
             got.hitmap,
             got.offset,
             want.column,
             want.region,
             want.hitmap,
             want.offset
             ));
      end
      if (frame && (index > 0) && (want.column == expected.regions[index-1].column) &&
          (want.region == expected.regions[index-1].region)) begin
        frame_repeats++;
        frame_repeats_two_beats += (want.beats() > 1);
      end
      if (frame && (want.offset == expected.frame_length() - 1)) begin
        frame_last_offsets++;
      end
      if (frame && (int'(expected.first_ts) + want.offset >= FrameLengthMax)) begin
        frame_ts_wraps++;
      end
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        if (tot_present && want.hitmap[pixel] && (got.tot[pixel] != want.sent_tot(pixel))) begin
          fail($sformatf(
               "tag %0d record %0d pixel %0d: ToT %0d, expected %0d",
               expected.tag,
               index,
               pixel,
               got.tot[pixel],
               want.sent_tot(
                   pixel
               )
               ));
        end
        if (toa_present && want.hitmap[pixel] && (got.toa[pixel] != want.sent_toa(pixel))) begin
          fail($sformatf(
               "tag %0d record %0d pixel %0d: ToA %0d, expected %0d (stored %0d)",
               expected.tag,
               index,
               pixel,
               got.toa[pixel],
               want.sent_toa(
                   pixel
               ),
               want.stored_toa
               ));
        end
      end
      records_by_beats[want.beats()-1]++;
      records_checked++;
    end
    if (trailer[31:16] != hits) begin
      fail($sformatf(
           "tag %0d: %0d hits in the event end, %0d in the data", expected.tag, trailer[31:16], hits
           ));
    end

    // Dropped records count as TRUNCATED in their column
    if (!closed) begin
      for (int index = int'(kept); index < expected.regions.size(); index++) begin
        loss_expected[expected.regions[index].column][1] += expected.regions[index].hits();
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Items to the encoder: the flag of each event and every record in order

  function automatic void check_item();
    evb_item_t item;
    bit closed;
    if (!u_dut.drain_enc_item_valid || !u_dut.enc_drain_item_ready) begin
      return;
    end
    item = u_dut.drain_enc_item;
    if (item.kind == ITEM_START) begin
      if (item_reads.size() == 0) begin
        fail("event start item with no read taken");
        item_read = null;
        return;
      end
      item_read  = item_reads.pop_front();
      item_index = 0;
      if (item.info.clustered != item_read.clustered) begin
        fail($sformatf(
             "tag %0d: start item CLUSTERED %0d, expected %0d",
             item_read.tag,
             item.info.clustered,
             item_read.clustered
             ));
      end
      return;
    end
    if (item_read == null) begin
      fail("item outside an event");
      return;
    end
    if (item.kind == ITEM_END) begin
      closed = item_read.matrix_epoch != matrix_epoch;
      if (item.info.clustered != item_read.clustered) begin
        fail($sformatf(
             "tag %0d: end item CLUSTERED %0d, expected %0d",
             item_read.tag,
             item.info.clustered,
             item_read.clustered
             ));
      end
      if (!closed && (item_index != item_read.regions.size())) begin
        fail($sformatf(
             "tag %0d: %0d record items, expected %0d",
             item_read.tag,
             item_index,
             item_read.regions.size()
             ));
      end
      item_read = null;
      return;
    end

    // Records reach the encoder in event order, each marked when it is its column's last
    if (item_index >= item_read.regions.size()) begin
      fail($sformatf("tag %0d: record item %0d not expected", item_read.tag, item_index));
      return;
    end
    if ((item.record.column != item_read.regions[item_index].column) ||
        (item.record.region != item_read.regions[item_index].region) ||
        (item.record.hitmap != item_read.regions[item_index].hitmap) ||
        (item.record.column_last != item_read.column_last(
            item_index
        ))) begin
      fail($sformatf(
           "tag %0d record item %0d: column %0d region %0d map %h last %0d, want %0d %0d %h %0d",
           item_read.tag,
           item_index,
           item.record.column,
           item.record.region,
           item.record.hitmap,
           item.record.column_last,
           item_read.regions[item_index].column,
           item_read.regions[item_index].region,
           item_read.regions[item_index].hitmap,
           item_read.column_last(
               item_index
           )
           ));
    end
    if (item.record.column_last) begin
      column_last_records[item_read.regions[item_index].beats()>1]++;
      column_last_in_cluster += item_read.clustered;
    end
    clustered_records += item_read.clustered;
    item_index++;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor, one step per fast clock edge

  always @(posedge clk_480) begin
    if (rst_n) begin
      // Read taken by the builder, with the cluster enable of this cycle
      if (u_dut.drain_desc_pop && u_dut.desc_pop_valid) begin
        read_item read;
        if (queued_reads.size() == 0) begin
          fail("read taken with none queued");
        end else begin
          read = queued_reads.pop_front();
          read.clustered = cfg.cluster && !read.frame() && !(read.owner && read.discard);
          cluster_frames += cfg.cluster && read.frame();
          cluster_discards += cfg.cluster && read.owner && read.discard;
          item_reads.push_back(read);
        end
      end

      check_item();

      // Read accepted
      if (desc_valid && desc_ready) begin
        read_item read;
        desc_valid <= 1'b0;
        read = read_queue.pop_front();
        read.push_cycle = cycle;
        queued_reads.push_back(read);
        // A read taken while the matrix is in reset belongs to that reset
        read.matrix_epoch = matrix_in_reset ? matrix_epoch - 1 : matrix_epoch;
        if (read.owner) begin
          queue_column_parts(read, $urandom_range(1, 4));
          expect_frees.push_back(read.tag);
          reads_issued++;
        end
        if (read.owner && read.discard) begin
          foreach (read.regions[index]) begin
            loss_expected[read.regions[index].column][0] += read.regions[index].hits();
          end
        end else begin
          expect_events.push_back(read);
        end
      end

      // Blocks
      if (out_valid && out_ready) begin
        last_progress = cycle;
        if (out_block.ctrl && (out_block.payload[7:0] == BlkTypeEventStart)) begin
          if (open_event != null) begin
            fail("event start inside an event");
          end
          open_event = new();
          open_event.start = out_block.payload;
          open_event.start_cycle = cycle;
        end else if (open_event == null) begin
          fail($sformatf("block %b_%h outside an event", out_block.ctrl, out_block.payload));
        end else if (!out_block.ctrl) begin
          for (int index = 0; index < int'(PayloadBits); index++) begin
            open_event.stream.push_back(out_block.payload[index]);
          end
        end else if (out_block.payload[7:0] == BlkTypeEventEnd) begin
          check_event(open_event, out_block.payload);
          open_event = null;
        end else begin
          fail($sformatf("unknown control block %h", out_block.payload));
        end
      end

      // Tag frees, in read order
      if (free_valid) begin
        last_progress = cycle;
        frees_seen++;
        if ((expect_frees.size() == 0) || (expect_frees[0] != free_tag)) begin
          fail($sformatf("tag %0d freed out of order", free_tag));
        end else begin
          void'(expect_frees.pop_front());
          tag_busy[free_tag] = 1'b0;
        end
      end
      if (event_sent) begin
        sent_seen++;
      end

      // Loss reports
      if (loss_valid) begin
        if ((loss_column >= NUM_CORE_COLS) ||
            !(loss_cause inside {LOSS_TAG_TIMEOUT, LOSS_TRUNCATED})) begin
          fail($sformatf("loss report column %0d cause %0d", loss_column, loss_cause));
        end else begin
          loss_seen[loss_column][loss_cause==LOSS_TRUNCATED] += int'(loss_count);
          wide_loss_reports += loss_count > RegionPixels;
        end
      end

      // Decide the next read in this cycle and present it in the next one
      if (!desc_valid && (read_queue.size() != 0) &&
          (!read_queue[0].owner || (issue_ok && (bx_phase == IssuePhase) && !matrix_in_reset))) begin
        desc_valid <= 1'b1;
        desc <= make_desc(read_queue[0]);
      end
      if (desc_valid && desc_ready && desc.owner && matrix_in_reset) begin
        issue_in_reset++;
      end

      // Outstanding tags and queued reads grow only when a read is handed over, and the
      // registered permission follows one cycle later, so it may fall only then
      if (issue_ok_seen && !issue_ok) begin
        issue_drops++;
        if (!handoff_seen) begin
          fail("issue permission withdrawn with no read handed over");
        end
      end
      issue_ok_seen = issue_ok;
      handoff_seen  = desc_valid && desc_ready;

      measure_cost();
      measure_empty_timing();
      check_credit_return();
    end else begin
      desc_valid <= 1'b0;
      issue_ok_seen = 1'b0;
      handoff_seen  = 1'b0;
      credit_known  = 1'b0;
      credit_pops   = '{default: 0};
    end
  end

  // Count cycles in which the builder could have taken a beat and did not
  task automatic measure_cost();
    int waiting;
    int popped;
    popped = -1;
    for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
      if (u_dut.drain_col_pop[column] && u_dut.col_head_valid[column] &&
          !u_dut.col_head[column].empty) begin
        popped = column;
      end
    end
    if (!cost_open) begin
      start_cost();
      return;
    end

    // First column still open whose head is not a free empty marker
    waiting = -1;
    for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
      if (!cost_done[column] && !(u_dut.col_head_valid[column] &&
                                  u_dut.col_head[column].empty)) begin
        waiting = column;
        break;
      end
    end
    if (popped >= 0) begin
      if ((popped == previous_pop_column) && (lost_since_pop != 0)) begin
        fail($sformatf("%0d cycles lost inside column %0d", lost_since_pop, popped));
      end else if ((popped != previous_pop_column) && (lost_since_pop > 1)) begin
        fail($sformatf("%0d cycles lost switching to column %0d", lost_since_pop, popped));
      end
      if (popped != previous_pop_column) begin
        column_switches++;
      end
      lost_cycles += lost_since_pop;
      lost_since_pop = 0;
      previous_pop_column = popped;
    end else if ((waiting >= 0) && u_dut.col_head_valid[waiting] && u_dut.u_drain.advance) begin
      lost_since_pop++;
    end

    // Columns whose last beat or marker leaves now
    for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
      if (u_dut.drain_col_pop[column] && u_dut.col_head_valid[column] &&
          u_dut.col_head[column].last) begin
        cost_done[column] = 1'b1;
      end
    end
    if (cost_done == '1 || matrix_in_reset) begin
      cost_open = 1'b0;
    end
  endtask

  // Follow reads without data: beats taken two cycles after the read, the end one cycle later,
  // and the next read one cycle after the end. Only runs of cycles without a stall count.
  task automatic measure_empty_timing();
    bit take;
    bit [NUM_CORE_COLS-1:0] pops;
    int unsigned age;
    take = u_dut.drain_desc_pop && u_dut.desc_pop_valid;
    pops = u_dut.drain_col_pop & u_dut.col_head_valid;
    if (!timing_open || matrix_in_reset) begin
      timing_take_cycle = -1;
      return;
    end
    if (timing_take_cycle >= 0) begin
      age = cycle - timing_take_cycle;
      if ((age <= 3) && !u_dut.u_drain.advance) begin
        timing_take_cycle = -1;
      end else if (age == 2) begin
        if (pops != (timing_take_owner ? '1 : '0)) begin
          fail($sformatf(
               "%s read taken at cycle %0d: markers %b taken at cycle %0d",
               timing_take_owner ? "empty owner" : "non-owner",
               timing_take_cycle,
               pops,
               cycle
               ));
        end
      end else if (age < 4) begin
        if ((pops != '0) || take) begin
          fail($sformatf(
               "%s read taken at cycle %0d: pops %b or a new read at cycle %0d",
               timing_take_owner ? "empty owner" : "non-owner",
               timing_take_cycle,
               pops,
               cycle
               ));
        end
      end else begin
        if (!u_dut.drain_enc_item_valid || (u_dut.drain_enc_item.kind != ITEM_END)) begin
          fail($sformatf(
               "read taken at cycle %0d: no event end in the stage at cycle %0d",
               timing_take_cycle,
               cycle
               ));
        end
        if (u_dut.desc_pop_valid && !take) begin
          fail($sformatf(
               "read taken at cycle %0d: next read not taken at cycle %0d", timing_take_cycle, cycle
               ));
        end
        timing_checked++;
        timing_take_cycle = -1;
      end
    end
    if (take) begin
      timing_take_cycle = cycle;
      timing_take_owner = u_dut.desc_pop_desc.owner;
    end
  endtask

  // Check that the pops of one BC are presented as credits through the whole next BC
  task automatic check_credit_return();
    if (matrix_in_reset) begin
      credit_known = 1'b0;
      credit_pops  = '{default: 0};
      return;
    end
    if (bx_phase == '0) begin
      credit_expected = credit_pops;
      credit_pops = '{default: 0};
    end
    for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
      if (credit_known && (int'(credit[column]) != credit_expected[column])) begin
        fail($sformatf(
             "column %0d credit port %0d in phase %0d, expected %0d",
             column,
             credit[column],
             bx_phase,
             credit_expected[column]
             ));
      end
      if (u_dut.drain_col_pop[column] && u_dut.col_head_valid[column]) begin
        credit_pops[column]++;
      end
    end
    if (credit_known) begin
      credit_checked++;
    end
    if (bx_phase == PhaseWidth'(PhasesPerBc - 1)) begin
      credit_known = 1'b1;
    end
  endtask

  // Queue reads without data while the output is stopped, so that every marker waits in its
  // FIFO before the builder takes the read
  task automatic run_empty_timing();
    out_percent = 0;
    for (int index = 0; index < 8; index++) begin
      read_queue.push_back(new_read(index % 3 != 1, 0));
    end
    while (read_queue.size() != 0) begin
      @(posedge clk_480);
    end
    repeat (10) @(posedge clk_bx);
    timing_open = 1'b1;
    out_percent = 100;
    wait_drained();
    timing_open = 1'b0;
  endtask

  // Start counting in the cycle after the builder takes an owner read
  task automatic start_cost();
    if (u_dut.drain_desc_pop && u_dut.desc_pop_valid) begin
      cost_open = u_dut.desc_pop_desc.owner && !u_dut.desc_drain_stale && !matrix_in_reset;
      cost_done = '0;
      previous_pop_column = -1;
      lost_since_pop = 0;
    end
  endtask

  // Stop a hung run
  always @(posedge clk_480) begin
    if (rst_n && (expect_events.size() != 0) && (cycle - last_progress > StallLimit)) begin
      $display("ERROR: no block for %0d cycles with %0d events expected", StallLimit,
               expect_events.size());
      $display("FAIL events=%0d records=%0d errors=%0d", events_checked, records_checked,
               errors + 1);
      $fatal(1, "tb_evb hung");
    end
    if (cycle > CycleLimit) begin
      $display("FAIL events=%0d records=%0d errors=%0d (cycle limit)", events_checked,
               records_checked, errors + 1);
      $fatal(1, "tb_evb cycle limit");
    end
  end

  // ---------------------------------------------------------------------------
  // Read generation

  function automatic bit [TagWidth-1:0] take_tag();
    int unsigned tag;
    do begin
      tag = $urandom_range(0, NumTags - 1);
    end while (tag_busy[tag]);
    tag_busy[tag] = 1'b1;
    return TagWidth'(tag);
  endfunction

  function automatic int unsigned free_tags();
    return NumTags - $countones(tag_busy);
  endfunction

  function automatic region_data new_region(int unsigned column, int unsigned region);
    region_data data;
    data = new();
    data.column = column;
    data.region = region;
    case ($urandom_range(
        0, 5
    ))
      0: data.hitmap = RegionPixels'(1) << $urandom_range(0, RegionPixels - 1);
      1: data.hitmap = '1;
      2: data.hitmap = RegionPixels'($urandom) | RegionPixels'($urandom);
      default: data.hitmap = RegionPixels'($urandom) & RegionPixels'($urandom);
    endcase
    if (data.hitmap == '0) begin
      data.hitmap[$urandom_range(0, RegionPixels-1)] = 1'b1;
    end
    foreach (data.tot[pixel]) begin
      data.tot[pixel] = $urandom_range(0, TotMax);
      data.toa[pixel] = $urandom_range(0, PhasesPerBc - 1);
    end
    data.binary = ($urandom_range(0, 9) == 0);
    data.stored_toa = ($urandom_range(1, 100) <= toa_stored_percent);
    return data;
  endfunction

  // Regions ascending in each column, columns ascending
  function automatic void fill_column(read_item read, int unsigned column, int unsigned count);
    int unsigned region;
    region = $urandom_range(0, 8);
    for (int index = 0; index < int'(count); index++) begin
      read.regions.push_back(new_region(column, region));
      region += ($urandom_range(0, 2) == 0) ? $urandom_range(2, 40) : 1;
      if (region > MaxRegion) begin
        break;
      end
    end
  endfunction

  // Regions ascending as in fill_column, each with one or more windows in ascending offset
  function automatic void fill_frame_column(read_item read, int unsigned column,
                                            int unsigned count);
    int unsigned region;
    int unsigned length;
    length = read.frame_length();
    region = $urandom_range(0, 8);
    for (int index = 0; index < int'(count); index++) begin
      int unsigned offset;
      offset = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, length - 1);
      while (offset < length) begin
        region_data data;
        data = new_region(column, region);
        data.offset = offset;
        read.regions.push_back(data);
        if ($urandom_range(0, 1) == 0) begin
          break;
        end
        offset += ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(1, length);
      end
      region += ($urandom_range(0, 2) == 0) ? $urandom_range(2, 40) : 1;
      if (region > MaxRegion) begin
        break;
      end
    end
  endfunction

  function automatic read_item new_read(bit owner, bit discard);
    read_item read;
    read = new();
    read.owner = owner;
    read.discard = discard;
    read.matrix_reset = ($urandom_range(0, 15) == 0);
    read.tag = owner ? take_tag() : TagWidth'($urandom);
    read.bcid = BcidWidth'($urandom);
    read.stream = 1'b0;
    read.frame_code = 0;
    read.first_ts = '0;
    return read;
  endfunction

  // Owner read of a frame; a BC reset may have ended the frame early, so the BCID is any
  function automatic read_item new_frame_read(int unsigned frame_code);
    read_item read;
    read = new_read(1, 0);
    read.stream = 1'b1;
    read.frame_code = frame_code;
    read.first_ts = BeatTsWidth'($urandom);
    return read;
  endfunction

  function automatic read_item random_read();
    read_item read;
    int unsigned kind;
    kind = $urandom_range(1, 100);
    if ((kind <= unknown_percent) || (free_tags() == 0)) begin
      read = new_read(0, 0);
      // A non-owner read is never a frame event, whatever its descriptor says
      if (frame_percent != 0) begin
        read.stream = $urandom_range(0, 1);
        read.frame_code = $urandom_range(0, NumFrameCodes - 1);
        read.first_ts = BeatTsWidth'($urandom);
      end
      return read;
    end
    if ($urandom_range(1, 100) <= frame_percent) begin
      read = new_frame_read($urandom_range(0, NumFrameCodes - 1));
      for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
        if ($urandom_range(1, 100) <= fill_percent) begin
          fill_frame_column(read, column, $urandom_range(1, 6));
        end
      end
      return read;
    end
    read = new_read(1, kind <= unknown_percent + discard_percent);
    if (frame_percent != 0) begin
      read.frame_code = $urandom_range(0, NumFrameCodes - 1);
      read.first_ts   = BeatTsWidth'($urandom);
    end
    for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
      if ($urandom_range(1, 100) <= fill_percent) begin
        fill_column(read, column, $urandom_range(1, 6));
      end
    end
    return read;
  endfunction

  // Directed frame records: column, region, hitmap, binary, offset (-1 for the last window)
  localparam int DirectedFrameRecords = 12;
  localparam int DirectedFrame[DirectedFrameRecords][5] = '{
      '{0, 0, 'h0001, 0, 0},
      '{0, 0, 'hffff, 0, 1},
      '{0, 0, 'h0f0f, 0, 2},
      '{0, 0, 'h8001, 0, -1},
      '{0, 1, 'hffff, 0, 0},
      '{0, 1, 'hfff0, 1, 3},
      '{0, 7, 'h0ff0, 0, 4},
      '{0, 40, 'h0300, 0, 5},
      '{1, 40, 'hffff, 0, 6},
      '{1, 40, 'h7fff, 0, -1},
      '{2, 191, 'h00ff, 0, 0},
      '{2, 191, 'h01ff, 0, -1}
  };

  // ---------------------------------------------------------------------------
  // Test steps

  task automatic wait_drained();
    while ((read_queue.size() != 0) || (expect_events.size() != 0) ||
           (expect_frees.size() != 0)) begin
      @(posedge clk_480);
    end
    repeat (60) @(posedge clk_480);
  endtask

  task automatic run_random(int unsigned reads);
    for (int index = 0; index < int'(reads); index++) begin
      while ((read_queue.size() > 6) || (free_tags() == 0)) begin
        @(posedge clk_480);
      end
      read_queue.push_back(random_read());
      if ((index % 200) == 199) begin
        $display("[tb_evb] %0d reads queued, %0d events checked, %0d records", index + 1,
                 events_checked, records_checked);
      end
    end
    wait_drained();
  endtask

  // The hits that clustered events lost to the cap are known only in sum over the columns
  task automatic check_losses(string step);
    int unsigned truncated_seen;
    int unsigned truncated_expected;
    truncated_seen = 0;
    truncated_expected = cluster_hits_lost;
    for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
      truncated_seen += loss_seen[column][1];
      truncated_expected += loss_expected[column][1];
      for (int cause = 0; cause < 2; cause++) begin
        if ((cluster_hits_lost != 0) && (cause == 1)) begin
          continue;
        end
        if (loss_seen[column][cause] != loss_expected[column][cause]) begin
          fail($sformatf(
               "%s: column %0d %s hits %0d, expected %0d",
               step,
               column,
               cause ? "TRUNCATED" : "TAG_TIMEOUT",
               loss_seen[column][cause],
               loss_expected[column][cause]
               ));
        end
      end
    end
    if (truncated_seen != truncated_expected) begin
      fail($sformatf(
           "%s: TRUNCATED hits %0d, expected %0d with %0d of clustered events",
           step,
           truncated_seen,
           truncated_expected,
           cluster_hits_lost
           ));
    end
    $display("[tb_evb] %s: loss counts checked", step);
  endtask

  task automatic clear_losses();
    cluster_hits_lost = 0;
    foreach (loss_seen[column, cause]) begin
      loss_seen[column][cause] = 0;
      loss_expected[column][cause] = 0;
    end
  endtask

  // Matrix reset as the periphery sees it, columns cleared alongside
  // A race read is queued in an issue phase, so it is presented as the reset starts
  task automatic pulse_matrix_reset(int unsigned bcs, read_item race_read);
    @(posedge clk_bx);
    @(negedge clk_480);
    column_in_reset = 1'b1;
    repeat (2) @(negedge clk_480);
    if (race_read != null) begin
      @(negedge clk_480 iff (bx_phase == IssuePhase));
      read_queue.push_back(race_read);
    end
    @(posedge clk_480);
    matrix_in_reset <= 1'b1;
    matrix_epoch++;
    repeat (bcs) @(posedge clk_bx);
    @(negedge clk_480);
    column_in_reset = 1'b0;
    repeat (3) @(posedge clk_480);
    matrix_in_reset <= 1'b0;
  endtask

  task automatic periphery_reset(int unsigned cycles);
    @(negedge clk_480);
    rst_n = 1'b0;
    column_in_reset = 1'b1;
    read_queue.delete();
    expect_events.delete();
    expect_frees.delete();
    queued_reads.delete();
    item_reads.delete();
    item_read  = null;
    tag_busy   = '0;
    open_event = null;
    cost_open  = 1'b0;
    repeat (cycles) @(negedge clk_480);
    @(posedge clk_bx);
    @(negedge clk_480);
    column_in_reset = 1'b0;
    @(negedge clk_480);
    rst_n = 1'b1;
  endtask

  // Every column holds its beats before the builder reaches it
  task automatic run_preloaded();
    read_item read;
    read = new_read(1, 0);
    fill_column(read, 0, 40);
    for (int column = 1; column < int'(NUM_CORE_COLS); column++) begin
      if ($urandom_range(0, 2) != 0) begin
        fill_column(read, column, $urandom_range(1, 5));
      end
    end
    read_queue.push_back(read);
    wait_drained();
  endtask

  // Fill the read queue of the builder while the output is stopped, then let it drain with
  // no further read, so that the permission is watched as the queue empties
  task automatic run_queue_full(bit owner_last);
    int unsigned refused;
    out_percent = 0;
    refused = 0;
    while (refused < 40) begin
      if (read_queue.size() == 0) begin
        read_queue.push_back(new_read(0, 0));
      end
      @(posedge clk_480);
      refused = (desc_valid && !desc_ready) ? refused + 1 : 0;
    end
    if (owner_last) begin
      read_item read;
      read = new_read(1, 0);
      fill_column(read, 0, 2);
      read_queue.push_back(read);
    end
    queue_full_trials++;
    out_percent = 100;
    wait_drained();
  endtask

  // Frames of every length, alone and mixed with triggered reads, then truncated while busy
  task automatic run_frames();
    read_item read;

    $display("[tb_evb] frame reads of every length between triggered reads");
    clear_losses();
    frame_percent = 100;
    out_percent   = 100;
    stall_percent = 0;
    for (int code = 0; code < int'(NumFrameCodes); code++) begin
      // Repeated regions of one and two beats, first and last window, ts wrapping past 63
      read = new_frame_read(code);
      read.first_ts = BeatTsWidth'(FrameLengthMax - 2);
      read.matrix_reset = 1'b0;
      for (int index = 0; index < DirectedFrameRecords; index++) begin
        region_data data;
        data = new_region(DirectedFrame[index][0], DirectedFrame[index][1]);
        data.hitmap = RegionPixels'(DirectedFrame[index][2]);
        data.binary = DirectedFrame[index][3] != 0;
        data.offset = (DirectedFrame[index][4] < 0) ? read.frame_length() - 1 :
            DirectedFrame[index][4];
        read.regions.push_back(data);
      end
      read_queue.push_back(read);

      // A frame without hits, then a triggered read and a frame back to back
      read = new_frame_read(code);
      read.matrix_reset = 1'b0;
      read_queue.push_back(read);
      read = new_read(1, 0);
      fill_column(read, 1, 3);
      read_queue.push_back(read);
      read = new_frame_read(code);
      fill_frame_column(read, 0, 4);
      fill_frame_column(read, NUM_CORE_COLS - 1, 4);
      read_queue.push_back(read);
      wait_drained();
    end

    $display("[tb_evb] random frame and triggered reads, column stalls and output backpressure");
    frame_percent = 50;
    stall_percent = 30;
    out_percent   = 70;
    run_random(300);
    check_losses("frames");

    $display("[tb_evb] frames truncated while busy");
    cfg.size_cap = 12'd1;
    busy_random  = 1'b1;
    out_percent  = 40;
    fill_percent = 60;
    run_random(300);
    busy_random = 1'b0;
    wait (!busy);
    cfg.size_cap  = 12'd256;
    fill_percent  = 40;
    frame_percent = 0;
    check_losses("frame truncation");

    $display("[tb_evb] frames: %0d %0d %0d %0d per length code, %0d without hits, %0d truncated",
             frame_events[0], frame_events[1], frame_events[2], frame_events[3],
             frame_empty_events, frame_truncated_events);
    $display(
        "[tb_evb] frames: %0d repeated regions, %0d of two beats, %0d last windows, %0d ts wraps",
        frame_repeats, frame_repeats_two_beats, frame_last_offsets, frame_ts_wraps);
    foreach (frame_events[code]) begin
      if (frame_events[code] == 0) begin
        fail($sformatf("no frame event of length code %0d", code));
      end
    end
    if ((frame_empty_events == 0) || (frame_truncated_events == 0) || (frame_repeats == 0) ||
        (frame_repeats_two_beats == 0) || (frame_last_offsets == 0) || (frame_ts_wraps == 0) ||
        (frame_after_triggered == 0)) begin
      fail("a frame case was not reached");
    end
  endtask

  // Entries of one to four beats with and without stored ToA, TOA_PRESENT toggling, truncation,
  // frames, and matrix resets that cut a record after its first beat
  task automatic run_toa();
    $display("[tb_evb] ToA stored and sent in every combination, entries of one to four beats");
    clear_losses();
    toa_stored_percent = 50;
    toa_random = 1'b1;
    stall_percent = 30;
    out_percent = 70;
    fill_percent = 60;
    run_random(500);
    check_losses("ToA");

    $display("[tb_evb] ToA records truncated while busy");
    busy_random = 1'b1;
    out_percent = 40;
    for (int cap = 1; cap <= 4; cap++) begin
      cfg.size_cap = SizeCapWidth'(cap);
      run_random(120);
    end
    busy_random = 1'b0;
    wait (!busy);
    cfg.size_cap = 12'd256;
    out_percent  = 70;
    check_losses("ToA truncation");

    $display("[tb_evb] ToA in frame events");
    frame_percent = 50;
    run_random(200);
    frame_percent = 0;
    check_losses("ToA frames");

    $display("[tb_evb] matrix reset while a four-beat record is held");
    toa_random = 1'b0;
    set_toa_enable(1'b1);
    for (int trial = 0; (trial < 40) && (records_cut < 4); trial++) begin
      read_item read;
      read = new_read(1, 0);
      fill_column(read, 0, 6);
      foreach (read.regions[index]) begin
        read.regions[index].hitmap = '1;
        read.regions[index].binary = 1'b0;
        read.regions[index].stored_toa = 1'b1;
      end
      read_queue.push_back(read);
      repeat ($urandom_range(30, 400)) @(posedge clk_480);
      pulse_matrix_reset($urandom_range(1, 3), null);
      wait_drained();
    end
    clear_losses();
    run_random(60);
    check_losses("after a cut record");
    toa_stored_percent = 0;
    set_toa_enable(1'b0);
    fill_percent  = 40;
    stall_percent = 30;
  endtask

  // Clustered and unclustered events interleaved by the flips, frames and discard reads among
  // them, then last records of one and of several beats, all without BUSY
  task automatic run_clusters();
    read_item read;

    $display("[tb_evb] cluster enable written in the take cycle and the cycle after it");
    clear_losses();
    wait (!busy);
    cluster_flip_percent = 40;
    frame_percent = 30;
    discard_percent = 20;
    stall_percent = 30;
    out_percent = 70;
    fill_percent = 50;
    toa_stored_percent = 30;
    run_random(400);
    cluster_flip_percent = 0;
    frame_percent = 0;
    discard_percent = 10;
    check_losses("cluster enable");

    $display("[tb_evb] last records of one and of four beats, clustered and not");
    for (int trial = 0; trial < 4; trial++) begin
      @(negedge clk_480);
      cfg.cluster = trial[0];
      read = new_read(1, 0);
      read.matrix_reset = 1'b0;
      fill_column(read, 0, 3);
      fill_column(read, 1, 2);
      fill_column(read, NUM_CORE_COLS - 1, 1);
      foreach (read.regions[index]) begin
        bit last;
        last = read.column_last(index);
        read.regions[index].binary = 1'b0;
        read.regions[index].stored_toa = last == (read.regions[index].column != 0);
        read.regions[index].hitmap = last == (read.regions[index].column != 0) ? '1 : 16'h0001;
      end
      read_queue.push_back(read);
      wait_drained();
    end
    cfg.cluster = 1'b0;
    toa_stored_percent = 0;
    fill_percent = 40;
    check_losses("column last records");

    $display("[tb_evb] clustered events cut by the size cap while busy, tall clusters among them");
    clear_losses();
    @(negedge clk_480);
    cfg.cluster = 1'b1;
    busy_random = 1'b1;
    out_percent = 40;
    for (int cap = 1; cap <= 4; cap++) begin
      cfg.size_cap = SizeCapWidth'(cap);
      for (int trial = 0; trial < 10; trial++) begin
        while ((read_queue.size() > 6) || (free_tags() == 0)) begin
          @(posedge clk_480);
        end
        read = new_read(1, 0);
        for (int column = $urandom_range(0, 2); column < int'(NUM_CORE_COLS); column += 3) begin
          int unsigned first;
          first = 2 * $urandom_range(0, 4);
          for (int region = 0; region < 24; region++) begin
            read.regions.push_back(new_region(column, first + region));
            read.regions[$].hitmap = '1;
          end
        end
        read_queue.push_back(read);
      end
      run_random(60);
    end
    busy_random = 1'b0;
    wait (!busy);
    wait_drained();
    cfg.size_cap = 12'd256;
    out_percent  = 70;
    check_losses("clustered truncation");
    @(negedge clk_480);
    cfg.cluster = 1'b0;

    $display(
        "[tb_evb] clusters: %0d events, %0d records, %0d frames and %0d discard reads with the enable set",
        clustered_events, clustered_records, cluster_frames, cluster_discards);
    $display(
        "[tb_evb] clusters: %0d enable flips in the take cycle, %0d after it; last records of 1 and more beats: %0d %0d",
        cluster_flips_in_take, cluster_flips_after_take, column_last_records[0],
        column_last_records[1]);
    $display(
        "[tb_evb] clusters: %0d events truncated, %0d hits lost to the cap, %0d loss reports over 16 hits",
        cluster_truncated_events, cluster_hits_lost, wide_loss_reports);
    if ((clustered_events == 0) || (clustered_records == 0) || (cluster_frames == 0) ||
        (cluster_discards == 0) || (cluster_flips_in_take == 0) || (cluster_flips_after_take == 0) ||
        (column_last_records[0] == 0) || (column_last_records[1] == 0) ||
        (column_last_in_cluster == 0) || (cluster_truncated_events == 0) ||
        (wide_loss_reports == 0)) begin
      fail("a cluster case was not reached");
    end
  endtask

  initial begin
    cfg = '0;
    cfg.size_cap = 12'd256;
    matrix_in_reset = 1'b0;
    column_in_reset = 1'b1;
    stall_percent = 0;
    out_percent = 100;
    unknown_percent = 10;
    discard_percent = 10;
    fill_percent = 40;
    frame_percent = 0;
    toa_stored_percent = 0;
    previous_event_frame = 1'b0;
    busy_random = 1'b0;
    toa_random = 1'b0;
    cluster_flip_percent = 0;
    matrix_in_reset_seen = 1'b0;
    records_cut = 0;
    timing_open = 1'b0;
    timing_take_cycle = -1;
    timing_checked = 0;
    credit_known = 1'b0;
    credit_pops = '{default: 0};
    credit_checked = 0;
    tag_busy = '0;
    matrix_epoch = 0;
    last_progress = 0;

    // Reset before the first edge, from a random state
    rst_n = 1'b1;
    #(FastHalfPeriod / 2);
    rst_n = 1'b0;
    repeat ($urandom_range(3, 30)) @(negedge clk_480);
    @(posedge clk_bx);
    @(negedge clk_480);
    column_in_reset = 1'b0;
    @(negedge clk_480);
    rst_n = 1'b1;

    $display("[tb_evb] directed reads: empty, unknown, discard, full columns");
    read_queue.push_back(new_read(1, 0));
    read_queue.push_back(new_read(0, 0));
    begin
      read_item read;
      read = new_read(1, 0);
      for (int column = 0; column < int'(NUM_CORE_COLS); column++) begin
        fill_column(read, column, 3);
      end
      read_queue.push_back(read);
      read = new_read(1, 1);
      for (int column = 0; column < int'(NUM_CORE_COLS); column += 2) begin
        fill_column(read, column, 4);
      end
      read_queue.push_back(read);
      read = new_read(1, 0);
      fill_column(read, NUM_CORE_COLS - 1, 12);
      read_queue.push_back(read);
    end
    wait_drained();
    check_losses("directed");

    $display("[tb_evb] read queue filled with the output stopped, then drained");
    for (int trial = 0; trial < 4; trial++) begin
      run_queue_full(trial[0]);
    end
    $display("[tb_evb] %0d full read queues drained, issue permission fell %0d times",
             queue_full_trials, issue_drops);

    $display("[tb_evb] reads without data, builder cycles per read");
    for (int trial = 0; trial < 4; trial++) begin
      run_empty_timing();
    end
    $display("[tb_evb] %0d reads without data timed", timing_checked);
    if (timing_checked < 8) begin
      fail($sformatf("only %0d reads without data were timed", timing_checked));
    end

    $display("[tb_evb] preloaded columns, cycle cost per column switch");
    cfg.tot_suppress = 1'b1;
    for (int index = 0; index < 20; index++) begin
      run_preloaded();
    end
    $display("[tb_evb] %0d switches to columns with hits, %0d cycles lost", column_switches,
             lost_cycles);
    cfg.tot_suppress = 1'b0;

    $display("[tb_evb] random reads, column stalls and output backpressure");
    stall_percent = 30;
    out_percent   = 70;
    run_random(600);
    check_losses("random");

    $display("[tb_evb] busy toggling with a small size cap");
    cfg.size_cap = 12'd2;
    busy_random  = 1'b1;
    out_percent  = 40;
    fill_percent = 60;
    run_random(500);
    cfg.size_cap = 12'd0;
    run_random(100);
    busy_random = 1'b0;
    wait (!busy);
    cfg.size_cap = 12'd256;
    check_losses("truncation");

    $display("[tb_evb] discard reads");
    discard_percent = 50;
    run_random(200);
    discard_percent = 10;
    check_losses("discard");

    $display("[tb_evb] saturated output");
    out_percent  = 5;
    fill_percent = 80;
    run_random(120);
    out_percent  = 70;
    fill_percent = 40;
    check_losses("saturated");

    $display("[tb_evb] matrix reset with reads in flight");
    for (int trial = 0; trial < 12; trial++) begin
      for (int index = 0; index < 6; index++) begin
        if (free_tags() != 0) begin
          read_queue.push_back(random_read());
        end
      end
      repeat ($urandom_range(0, 400)) @(posedge clk_480);
      pulse_matrix_reset($urandom_range(1, 3), null);
      wait_drained();
    end
    for (int trial = 0; trial < 3; trial++) begin
      read_item read;
      read = new_read(1, 0);
      fill_column(read, 0, 3);
      pulse_matrix_reset(2, read);
      wait_drained();
    end
    clear_losses();
    run_random(100);
    check_losses("after matrix reset");

    $display("[tb_evb] periphery reset in mid-event, then the first read after it");
    for (int trial = 0; trial < 6; trial++) begin
      out_percent = 20;
      for (int index = 0; index < 6; index++) begin
        read_queue.push_back(random_read());
      end
      repeat ($urandom_range(30, 600)) @(posedge clk_480);
      periphery_reset($urandom_range(2, 20));
      clear_losses();
      out_percent = 70;
      run_random(20);
      check_losses("after periphery reset");
    end

    run_frames();
    run_toa();
    run_clusters();

    if (sent_seen < events_checked) begin
      fail($sformatf("%0d event ends sent, %0d checked", sent_seen, events_checked));
    end
    if ((truncated_events == 0) || (busy_events == 0) || (events_closed == 0) ||
        (column_switches == 0) || (issue_in_reset == 0) || (issue_drops == 0)) begin
      fail($sformatf(
           "not reached: truncated %0d busy %0d closed %0d switches %0d in reset %0d drops %0d",
           truncated_events,
           busy_events,
           events_closed,
           column_switches,
           issue_in_reset,
           issue_drops
           ));
    end
    $display("[tb_evb] %0d reads, %0d events, %0d records, %0d truncated, %0d closed by reset",
             reads_issued, events_checked, records_checked, truncated_events, events_closed);
    $display("[tb_evb] credit port checked in %0d cycles", credit_checked);
    $display(
        "[tb_evb] entries of 1 to 4 beats queued: %0d %0d %0d %0d, records checked: %0d %0d %0d %0d",
        beats_queued[0], beats_queued[1], beats_queued[2], beats_queued[3], records_by_beats[0],
        records_by_beats[1], records_by_beats[2], records_by_beats[3]);
    $display("[tb_evb] %0d events without and %0d with TOA_PRESENT, %0d records cut by a reset",
             toa_events[0], toa_events[1], records_cut);
    foreach (records_by_beats[beats]) begin
      if (records_by_beats[beats] == 0) begin
        fail($sformatf("no record of %0d beats checked", beats + 1));
      end
    end
    if ((toa_events[0] == 0) || (toa_events[1] == 0) || (records_cut == 0)) begin
      fail("a ToA case was not reached");
    end
    if (credit_checked == 0) begin
      fail("credit port never checked");
    end
    if (errors == 0) begin
      $display("PASS events=%0d records=%0d errors=0", events_checked, records_checked);
      $finish;
    end else begin
      $display("FAIL events=%0d records=%0d errors=%0d", events_checked, records_checked, errors);
      $fatal(1, "tb_evb failed");
    end
  end

endmodule
