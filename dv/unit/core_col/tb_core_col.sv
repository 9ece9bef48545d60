// Core column testbench

module tb_core_col;
  import jr_pkg::*;

  parameter int unsigned NUM_REGION_ROWS = 16;
  parameter int unsigned NUM_ENTRIES = DefaultNumEntries;
  parameter int unsigned NUM_SLOT_ROWS = DefaultNumSlotRows;
  // Run the configuration chain tests, which take 8 BCs per pixel row each
  parameter bit CHAIN_TESTS = 1'b1;
  // Run the triggered-mode cases, the streaming cases, or both
  parameter bit TRIGGERED_TESTS = 1'b1;
  parameter bit STREAM_TESTS = 1'b0;

  localparam int unsigned NumPixRows = NUM_REGION_ROWS * RegionPixelRows;
  localparam int unsigned NumRegions = CoreRegionCols * NUM_REGION_ROWS;
  localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1);
  localparam int unsigned ChainBits = NumPixRows * PixCfgBits;
  localparam int unsigned RegionReportLag = 7;
  localparam int unsigned StallWatchdogBcs = 2000;
  localparam int unsigned HistoryBcs = 64;

  // The broadcast timestamps are valid after a matrix reset that lasts the delay line
  localparam int unsigned MatrixResetBcs = ColBcastStages + 2;

  // A pulse keeps the ToT mode, knee and ToA enable in force when it was placed, which its
  // staging row takes
  typedef struct {
    int        col;
    int        row;
    longint    first;
    longint    last;
    tot_mode_e mode;
    int        knee;
    bit        toa;
  } pulse_t;

  typedef struct {
    col_beat_t beat;
    int        slots;
  } expected_beat_t;

  typedef struct {
    int     tag;
    longint earliest;
  } read_request_t;

  typedef struct {
    int tag;
    bit discard;
  } trigger_t;

  typedef enum int {
    PopAll,
    PopNone,
    PopRandom
  } pop_policy_e;

  // Clocks and ports
  logic                                                             clk_480;
  logic                                                             clk_bx;
  logic                                                             rst_bx_n;
  logic                                                             periph_rst;
  logic         [ CorePixelCols-1:0][NumPixRows-1:0]                pix_disc;
  logic         [ CorePixelCols-1:0][NumPixRows-1:0][TrimWidth-1:0] pix_trim;
  logic         [ CorePixelCols-1:0][NumPixRows-1:0]                pix_inj_en;
  bcast_t                                                           bcast;
  matrix_cfg_t                                                      cfg;
  logic                                                             beat_valid;
  col_beat_t                                                        beat;
  logic         [ColCreditWidth-1:0]                                credit;
  col_report_t                                                      report;
  logic         [OccupancyWidth-1:0]                                occupancy;
  logic         [ NumHitOrLines-1:0]                                hit_or;
  pixcfg_ctrl_t                                                     pixcfg;
  logic         [ CorePixelCols-1:0]                                cfg_tail;

  jr_core_col #(
      .NUM_REGION_ROWS(NUM_REGION_ROWS),
      .NUM_ENTRIES    (NUM_ENTRIES),
      .NUM_SLOT_ROWS  (NUM_SLOT_ROWS)
  ) dut (
      .clk_bx_i            (clk_bx),
      .clk_480_i           (clk_480),
      .rst_bx_ni           (rst_bx_n),
      .periph_rst_i        (periph_rst),
      .pix_disc_i          (pix_disc),
      .pix_trim_o          (pix_trim),
      .pix_inj_en_o        (pix_inj_en),
      .bcast_i             (bcast),
      .cfg_i               (cfg),
      .col_evb_beat_valid_o(beat_valid),
      .col_evb_beat_o      (beat),
      .evb_col_credit_i    (credit),
      .col_mon_report_o    (report),
      .col_mon_occupancy_o (occupancy),
      .col_mon_hit_or_o    (hit_or),
      .cfg_col_pixcfg_i    (pixcfg),
      .col_cfg_tail_o      (cfg_tail)
  );

  // Region outputs seen by the column
  region_report_t                      region_report   [NumRegions];
  logic           [OccupancyWidth-1:0] region_occupancy[NumRegions];
  bcast_t                              bottom_bcast;
  bcast_t                              top_bcast;

  for (genvar row = 0; row < NUM_REGION_ROWS; row++) begin : g_row
    for (genvar col = 0; col < CoreRegionCols; col++) begin : g_col
      assign region_report[2*row+col] = dut.g_row[row].g_col[col].u_region.region_col_report_o;
      assign region_occupancy[2*row+col] =
          dut.g_row[row].g_col[col].u_region.region_col_occupancy_o;
    end
  end

  logic segment0_spare_full;

  if (NUM_REGION_ROWS <= SegmentRegionRows) begin : g_one_segment
    assign segment0_spare_full = dut.g_segment[0].g_top.u_segment.u_repeater.spare_valid_q;
  end else begin : g_segments
    assign segment0_spare_full = dut.g_segment[0].g_inner.u_segment.u_repeater.spare_valid_q;
  end

  assign bottom_bcast = dut.g_row[0].g_col[0].u_region.bcast_i;
  assign top_bcast = dut.g_row[NUM_REGION_ROWS-1].g_col[1].u_region.bcast_i;

  // Test state
  longint                                             edge_count;
  longint                                             bc_now;
  int unsigned                                        errors;
  int unsigned                                        checks;
  int unsigned                                        tests_passed;
  int unsigned                                        tests_failed;
  string                                              test_name;
  pulse_t                                             pulses                  [      $];
  pulse_t                                             active_pulses           [      $];
  trigger_t                                           trig_at                 [longint];
  read_request_t                                      read_queue              [      $];
  expected_beat_t                                     expected                [      $];
  int                                                 tag_window              [NumTags];
  int                                                 tag_last_window         [NumTags];
  bit                                                 tag_in_use              [NumTags];
  int                                                 next_tag;
  int unsigned                                        outstanding;
  int unsigned                                        fifo_count;
  int unsigned                                        credit_next;
  pop_policy_e                                        pop_policy;
  int unsigned                                        pop_budget;
  bcast_t                                             driven_bcast            [longint];
  bit                                                 periph_rst_at           [longint];
  longint                                             reset_end_bc;
  longint                                             periph_end_bc;
  longint                                             credit_sum_presented;
  longint                                             credit_sum_beats;
  int unsigned                                        credit_history          [longint];
  longint                                             last_beat_bc;
  longint                                             progress_bc;
  longint                                             beats_seen;
  col_report_t                                        region_sum_history      [longint];
  longint                                             report_hits_total;
  longint                                             report_lost_total;
  int unsigned                                        occupancy_pointer;
  logic           [OccupancyWidth-1:0]                occupancy_expected;
  bit                                                 occupancy_armed;
  bit                                                 pixcfg_shift_next;
  bit                                                 pixcfg_recirculate_next;
  logic           [ CorePixelCols-1:0]                pixcfg_data_next;
  logic           [ CorePixelCols-1:0][ChainBits-1:0] chain_image;
  longint                                             hit_or_checked;

  // Column flow control reference, stepped once per BC
  localparam int unsigned NumSegments = (NUM_REGION_ROWS + SegmentRegionRows - 1) / SegmentRegionRows;
  localparam int unsigned SegmentRegions = CoreRegionCols * SegmentRegionRows;

  typedef struct {
    int q;
    int tag;
    bit last;
    bit empty;
  } flow_beat_t;

  typedef struct {
    int     tag;
    longint arrived;
  } flow_tag_t;

  flow_tag_t  flow_queue     [NumSegments] [$];
  flow_beat_t flow_repeater  [NumSegments] [$];
  flow_beat_t flow_hold      [NumSegments];
  bit         flow_hold_valid[NumSegments];
  bit         flow_forward   [NumSegments];
  longint     flow_ended     [NumSegments];
  int         flow_credits;
  longint     flow_checked;

  // Count one check
  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 40) $display("ERROR [bc %0d] %s: %s", bc_now, test_name, what);
    end
  endfunction

  // Leading-edge window and ToT of a pulse
  function automatic longint pulse_window(pulse_t pulse);
    return (pulse.first - longint'(cfg.window_phase)) / PhasesPerBc;
  endfunction

  function automatic int pulse_tot(pulse_t pulse);
    longint window = pulse_window(pulse);
    longint last_window_end = PhasesPerBc * window + cfg.window_phase + PhasesPerBc - 1;
    int n = 0;
    int knee = (pulse.knee == 0) ? 1 : pulse.knee;
    int saturation;
    if (pulse.last >= last_window_end) begin
      n = int'((pulse.last - cfg.window_phase - (PhasesPerBc - 1)) / PhasesPerBc - window + 1);
    end
    case (pulse.mode)
      TOT_LINEAR: saturation = 15;
      TOT_DUAL: saturation = knee + 4 * (15 - knee);
      default: saturation = 1;
    endcase
    if (n > saturation) n = saturation;
    case (pulse.mode)
      TOT_LINEAR: return (n > 15) ? 15 : n;
      TOT_DUAL: begin
        if (n <= knee) return n;
        return (knee + (n - knee) / 4 > 15) ? 15 : knee + (n - knee) / 4;
      end
      default: return 0;
    endcase
  endfunction

  // Fine phase of a pulse that rises from low: its first sample's place in its window
  function automatic int pulse_toa(pulse_t pulse);
    return int'(pulse.first - PhasesPerBc * pulse_window(pulse) - longint'(cfg.window_phase));
  endfunction

  function automatic slot_layout_t pulse_layout(pulse_t pulse);
    return '{tot: (pulse.mode inside {TOT_LINEAR, TOT_DUAL}), toa: pulse.toa};
  endfunction

  // Timestamp bits of window w: the region handles it RegionWindowDelay BCs later, and sees the
  // broadcast timestamp of ColBcastStages BCs before
  function automatic logic [BeatTsWidth-1:0] window_ts(longint window);
    logic [TsWidth-1:0] label = TsWidth'(window + RegionWindowDelay - ColBcastStages);
    return label[BeatTsWidth-1:0];
  endfunction

  // Expected column part of one tag, from the pulses of its windows: regions in ascending q,
  // the windows of one region oldest first, and the max(r, 1) beats of each entry in index order
  function automatic void expect_tag(int tag);
    int first_window = tag_window[tag];
    int windows = tag_last_window[tag] - tag_window[tag] + 1;
    logic [RegionPixels-1:0] hitmap[NumRegions][];
    slot_layout_t layout[NumRegions][];
    int tot[NumRegions][][RegionPixels];
    int toa[NumRegions][][RegionPixels];
    int first_beat = expected.size();
    if (expected.size() == 0) progress_bc = bc_now;
    for (int q = 0; q < NumRegions; q++) begin
      hitmap[q] = new[windows];
      layout[q] = new[windows];
      tot[q] = new[windows];
      toa[q] = new[windows];
      foreach (hitmap[q][w]) hitmap[q][w] = '0;
    end
    foreach (pulses[p]) begin
      longint window = pulse_window(pulses[p]);
      if (window >= first_window && window < first_window + windows) begin
        int q = 2 * (pulses[p].row / 4) + pulses[p].col / 4;
        int pixel = 4 * (pulses[p].row % 4) + pulses[p].col % 4;
        int w = int'(window - first_window);
        if (hitmap[q][w] != '0 && layout[q][w] != pulse_layout(pulses[p]))
          check(0, $sformatf(
                "testbench placed hits of two layouts in region %0d window %0d", q, window));
        hitmap[q][w][pixel] = 1'b1;
        layout[q][w] = pulse_layout(pulses[p]);
        tot[q][w][pixel] = pulse_tot(pulses[p]);
        toa[q][w][pixel] = pulse_toa(pulses[p]);
      end
    end
    for (int q = 0; q < NumRegions; q++) begin
      for (int w = 0; w < windows; w++) begin
        if (hitmap[q][w] != '0) begin
          int fields[$];
          int rows;
          // ToT fields in pixel order, then ToA fields in pixel order
          for (int pixel = 0; pixel < RegionPixels; pixel++)
          if (hitmap[q][w][pixel] && layout[q][w].tot) fields.push_back(tot[q][w][pixel]);
          for (int pixel = 0; pixel < RegionPixels; pixel++)
          if (hitmap[q][w][pixel] && layout[q][w].toa) fields.push_back(toa[q][w][pixel]);
          rows = (fields.size() + SlotsPerRow - 1) / SlotsPerRow;
          for (int part = 0; part < ((rows > 0) ? rows : 1); part++) begin
            expected_beat_t item;
            item.beat = '0;
            item.beat.tag = TagWidth'(tag);
            item.beat.region = RegionIndexWidth'(q);
            item.beat.ts = window_ts(first_window + w);
            item.beat.hitmap = hitmap[q][w];
            item.beat.index = BeatIndexWidth'(part);
            item.beat.layout = layout[q][w];
            item.slots = 0;
            for (
                int slot = 0;
                slot < SlotsPerRow && SlotsPerRow * part + slot < fields.size();
                slot++
            ) begin
              item.beat.slots[slot] = TotWidth'(fields[SlotsPerRow*part+slot]);
              item.slots++;
            end
            expected.push_back(item);
          end
        end
      end
    end
    if (expected.size() == first_beat) begin
      expected_beat_t item;
      item.beat = '0;
      item.beat.tag = TagWidth'(tag);
      item.beat.empty = 1'b1;
      item.slots = 0;
      expected.push_back(item);
    end
    expected[expected.size()-1].beat.last = 1'b1;
  endfunction

  // Compare one output beat with the head of the expected list
  function automatic void check_beat(col_beat_t seen);
    expected_beat_t want;
    bit same;
    if (expected.size() == 0) begin
      check(0, $sformatf("unexpected beat tag %0d region %0d", seen.tag, seen.region));
      return;
    end
    want = expected.pop_front();
    same = (seen.tag == want.beat.tag) && (seen.last == want.beat.last) &&
        (seen.empty == want.beat.empty) && (seen.hitmap == want.beat.hitmap);
    if (!want.beat.empty) begin
      same &= (seen.region == want.beat.region) && (seen.index == want.beat.index) &&
          (seen.layout == want.beat.layout) && (seen.ts == want.beat.ts);
      for (int slot = 0; slot < want.slots; slot++)
      same &= (seen.slots[slot] == want.beat.slots[slot]);
    end
    check(same, $sformatf(
          {
            "beat tag %0d region %0d ts %0d hitmap %h last %0d empty %0d index %0d layout %b ",
            "slots %h, expected tag %0d region %0d ts %0d hitmap %h last %0d empty %0d index %0d ",
            "layout %b slots %h (%0d used)"
          },
          seen.tag,
          seen.region,
          seen.ts,
          seen.hitmap,
          seen.last,
          seen.empty,
          seen.index,
          seen.layout,
          seen.slots,
          want.beat.tag,
          want.beat.region,
          want.beat.ts,
          want.beat.hitmap,
          want.beat.last,
          want.beat.empty,
          want.beat.index,
          want.beat.layout,
          want.beat.slots,
          want.slots
          ));
  endfunction

  // Drive one sample of every pulse
  function automatic void drive_samples(longint sample);
    for (int p = active_pulses.size() - 1; p >= 0; p--) begin
      if (active_pulses[p].first == sample)
        pix_disc[active_pulses[p].col][active_pulses[p].row] = 1'b1;
      if (active_pulses[p].last + 1 == sample) begin
        pix_disc[active_pulses[p].col][active_pulses[p].row] = 1'b0;
        active_pulses.delete(p);
      end
    end
  endfunction

  // Periphery side at the start of BC n
  function automatic void start_bc(longint n);
    bcast_t word = '0;
    word.ts = TsWidth'(n);
    periph_rst = periph_rst_at.exists(n);

    // The periphery forgets every read and trigger in its reset
    if (periph_rst) begin
      read_queue.delete();
      expected.delete();
      trig_at.delete();
      outstanding = 0;
      for (int tag = 0; tag < NumTags; tag++) tag_in_use[tag] = 1'b0;
    end
    if (trig_at.exists(n)) begin
      word.trig_valid = 1'b1;
      word.trig_tag = TagWidth'(trig_at[n].tag);
      word.trig_discard = trig_at[n].discard;
      word.trig_ts = TsWidth'(n - (cfg.latency + TrigDelayK - RegionWindowDelay));
    end
    if (!periph_rst && read_queue.size() != 0 && read_queue[0].earliest <= n &&
        outstanding < SegTagQueueDepth) begin
      read_request_t request = read_queue.pop_front();
      word.read_valid = 1'b1;
      word.read_tag   = TagWidth'(request.tag);
      outstanding++;
      expect_tag(request.tag);
    end
    bcast = word;
    driven_bcast[n] = word;
    if (driven_bcast.exists(n - HistoryBcs)) driven_bcast.delete(n - HistoryBcs);
    credit = ColCreditWidth'(credit_next);
    credit_history[n] = credit_next;
    pixcfg.shift = pixcfg_shift_next;
    pixcfg.recirculate = pixcfg_recirculate_next;
    pixcfg.data = pixcfg_data_next;
    pixcfg_shift_next = 1'b0;
  endfunction

  // Clear the flow state in a reset
  function automatic void flow_clear();
    for (int segment = 0; segment < NumSegments; segment++) begin
      flow_queue[segment].delete();
      flow_repeater[segment].delete();
      flow_hold_valid[segment] = 1'b0;
      flow_forward[segment] = 1'b0;
      flow_ended[segment] = -1;
    end
    flow_credits = ColFifoDepth;
  endfunction

  // Predict the grants and the send of BC n from the state at its start, and compare
  function automatic void flow_step(longint n);
    int size[NumSegments];
    bit send;
    col_beat_t sent;

    if (!rst_bx_n || periph_rst) begin
      flow_clear();
      return;
    end
    foreach (size[segment]) size[segment] = flow_repeater[segment].size();

    // Send the oldest beat of segment 0 while a credit is left
    send = dut.seg_down_beat_valid[0] && dut.down_seg_beat_ready[0];
    sent = dut.seg_down_beat[0];
    check(send == (size[0] > 0 && flow_credits > 0), $sformatf(
          "flow: send %0d, expected %0d (repeater %0d, credits %0d)",
          send,
          !send,
          size[0],
          flow_credits
          ));
    if (send && size[0] > 0) begin
      flow_beat_t want = flow_repeater[0].pop_front();
      check(
          sent.tag == want.tag && sent.last == want.last && sent.empty == want.empty &&
                (want.empty || sent.region == want.q),
          $sformatf(
          "flow: sent tag %0d region %0d last %0d empty %0d, expected %0d %0d %0d %0d",
          sent.tag,
          sent.region,
          sent.last,
          sent.empty,
          want.tag,
          want.q,
          want.last,
          want.empty
          ));
      flow_credits--;
    end
    flow_credits += int'(credit);

    // Each segment acts on its head tag
    for (int segment = 0; segment < NumSegments; segment++) begin
      int first = segment * SegmentRegions;
      int regions = (NumRegions - first < SegmentRegions) ? NumRegions - first : SegmentRegions;
      int grant = -1;
      logic [MaxRegionsPerCol-1:0] granted = '0;
      if (flow_queue[segment].size() != 0 && flow_queue[segment][0].arrived < n &&
          flow_ended[segment] < n) begin
        int tag = flow_queue[segment][0].tag;
        check(dut.seg_region_read_valid[segment] && dut.seg_region_read_tag[segment] == tag,
              $sformatf("flow: segment %0d head tag %0d", segment, tag));
        if (!flow_forward[segment]) begin
          int lowest = -1;
          for (int q = first + regions - 1; q >= first; q--) if (dut.region_seg_pend[q]) lowest = q;
          if (lowest < 0) begin
            flow_forward[segment] = 1'b1;
          end else if (dut.region_seg_ready[lowest] &&
                       (!flow_hold_valid[segment] || size[segment] < 2)) begin
            grant = lowest;
            if (flow_hold_valid[segment]) flow_repeater[segment].push_back(flow_hold[segment]);
            flow_hold[segment] = '{q: lowest, tag: tag, last: 1'b0, empty: 1'b0};
            flow_hold_valid[segment] = 1'b1;
          end
        end else if ((segment == NumSegments - 1 || size[segment+1] > 0) && size[segment] < 2) begin
          bit top = (segment == NumSegments - 1);
          flow_beat_t above;
          flow_beat_t moved;
          above = top ?
          '{q: 0, tag: tag, last: 1'b1, empty: 1'b1}
          : flow_repeater[segment+1][0];
          if (flow_hold_valid[segment]) begin
            moved = flow_hold[segment];
            moved.last = above.empty;
            flow_hold_valid[segment] = 1'b0;
            if (above.empty && !top) void'(flow_repeater[segment+1].pop_front());
          end else begin
            moved = above;
            if (!top) void'(flow_repeater[segment+1].pop_front());
          end
          flow_repeater[segment].push_back(moved);
          if (moved.last) begin
            void'(flow_queue[segment].pop_front());
            flow_forward[segment] = 1'b0;
            flow_ended[segment]   = n;
          end
        end
      end
      if (grant >= 0) granted[grant] = 1'b1;
      for (int q = first; q < first + regions; q++) begin
        if (dut.seg_region_grant[q] != granted[q]) begin
          check(0, $sformatf(
                "flow: segment %0d grants region %0d: %0d, expected %0d",
                segment,
                q,
                dut.seg_region_grant[q],
                granted[q]
                ));
        end
      end
      if (grant >= 0) flow_checked++;

      // Queue the read tag that reaches the segment in this BC
      if (dut.seg_bcast[segment].read_valid) begin
        flow_tag_t item;
        item.tag = int'(dut.seg_bcast[segment].read_tag);
        item.arrived = n;
        flow_queue[segment].push_back(item);
      end
    end
  endfunction

  // Column side at the end of BC n
  function automatic void end_bc(longint n);
    col_report_t sum = '0;
    longint credit_available;
    bit in_reset = !rst_bx_n;

    flow_step(n);

    // Beats and credits
    if (!in_reset && beat_valid) begin
      credit_available = ColFifoDepth + credit_sum_presented - credit_sum_beats;
      check(credit_available > 0, "beat sent without a credit");
      check(!periph_rst, "beat sent while the periphery is in reset");
      check_beat(beat);
      fifo_count++;
      check(fifo_count <= ColFifoDepth, "column FIFO overflow");
      credit_sum_beats++;
      beats_seen++;
      last_beat_bc = n;
      progress_bc  = n;
      if (beat.last) begin
        if (outstanding > 0) outstanding--;
        tag_in_use[beat.tag] = 1'b0;
      end
    end
    if (credit_history.exists(n - 1)) credit_sum_presented += credit_history[n-1];
    if (credit_history.exists(n - 2)) credit_history.delete(n - 2);

    // Return credits for beats taken out in this BC
    case (pop_policy)
      PopAll:  credit_next = fifo_count;
      PopNone: credit_next = 0;
      default: credit_next = $urandom_range(0, (fifo_count > 2) ? 2 : fifo_count);
    endcase
    if (pop_budget > 0) begin
      credit_next = (fifo_count > 0) ? 1 : 0;
      pop_budget--;
    end
    fifo_count -= credit_next;
    if (periph_rst || in_reset) begin
      fifo_count = 0;
      credit_next = 0;
      credit_sum_presented = 0;
      credit_sum_beats = 0;
      credit_history.delete();
    end

    // Broadcast reaches the bottom and top regions exactly ColBcastStages later
    if (in_reset) begin
      reset_end_bc = n + 1;
    end else if (n >= reset_end_bc + ColBcastStages && n >= periph_end_bc + ColBcastStages &&
                 driven_bcast.exists(
            n - ColBcastStages
        )) begin
      check(bottom_bcast == driven_bcast[n-ColBcastStages], "broadcast at the bottom region");
      check(top_bcast == driven_bcast[n-ColBcastStages], "broadcast at the top region");
    end
    if (periph_rst) periph_end_bc = n + 1;

    // Report sums lag the region outputs by a fixed number of BCs
    foreach (region_report[q]) begin
      sum.hits_written += ColSumWidth'(region_report[q].hits_written);
      sum.lost_staging += ColSumWidth'(region_report[q].lost_staging);
      sum.lost_buffer += ColSumWidth'(region_report[q].lost_buffer);
      sum.lost_refused += ColSumWidth'(region_report[q].lost_refused);
    end
    region_sum_history[n] = sum;
    if (region_sum_history.exists(n - HistoryBcs)) region_sum_history.delete(n - HistoryBcs);
    if (!in_reset && n >= reset_end_bc + RegionReportLag + 1 && region_sum_history.exists(
            n - RegionReportLag
        )) begin
      check(report == region_sum_history[n-RegionReportLag], $sformatf(
            "column report %p, regions gave %p", report, region_sum_history[n-RegionReportLag]));
    end
    if (!in_reset) begin
      report_hits_total += report.hits_written;
      report_lost_total += report.lost_staging + report.lost_buffer + report.lost_refused;
    end

    // Occupancy samples rotate through the regions in ascending q
    if (in_reset) begin
      occupancy_pointer = 0;
      occupancy_armed   = 0;
    end else begin
      if (occupancy_armed) check(occupancy == occupancy_expected, "occupancy sample");
      occupancy_expected = region_occupancy[occupancy_pointer];
      occupancy_pointer = (occupancy_pointer + 1) % NumRegions;
      occupancy_armed = 1;
    end

    // Hit-OR follows the leading edges of window n - 5
    if (!in_reset && n >= reset_end_bc + 8) begin
      logic [NumHitOrLines-1:0] lines = '0;
      foreach (pulses[p]) begin
        if (pulse_window(
                pulses[p]
            ) == n - 5 && chain_image[pulses[p].col][PixCfgBits*pulses[p].row+2] &&
                !chain_image[pulses[p].col][PixCfgBits*pulses[p].row]) begin
          lines[2*(pulses[p].row%2)+pulses[p].col%2] = 1'b1;
        end
      end
      check(hit_or == lines, $sformatf("hit-OR %b, expected %b", hit_or, lines));
      if (lines != '0) hit_or_checked++;
    end

  endfunction

  // Clocks: clk_bx rises with every twelfth clk_480 edge
  initial begin
    clk_480 = 1'b0;
    clk_bx = 1'b0;
    edge_count = 0;
    bc_now = 0;
    forever begin
      #1;
      clk_480 = 1'b1;
      if (edge_count % PhasesPerBc == 0) clk_bx = 1'b1;
      if (edge_count % PhasesPerBc == PhasesPerBc / 2) clk_bx = 1'b0;
      #1;
      clk_480 = 1'b0;
      if (edge_count % PhasesPerBc == PhasesPerBc - 1) end_bc(edge_count / PhasesPerBc);
      drive_samples(edge_count + 1);
      if (edge_count % PhasesPerBc == 0) begin
        bc_now = edge_count / PhasesPerBc;
        start_bc(bc_now);
        ->bc_started;
      end
      edge_count++;
    end
  end

  event bc_started;

  // Wait for a number of BC starts
  task automatic wait_bcs(int count);
    repeat (count) @(bc_started);
  endtask

  // Add a pulse of one pixel, in samples
  function automatic void add_pulse(int col, int row, longint first, longint last);
    pulse_t pulse;
    pulse.col   = col;
    pulse.row   = row;
    pulse.first = first;
    pulse.last  = last;
    pulse.mode  = cfg.tot_mode;
    pulse.knee  = int'(cfg.tot_knee);
    pulse.toa   = cfg.toa_enable;
    pulses.push_back(pulse);
    active_pulses.push_back(pulse);
  endfunction

  // Hit pixel i of region q in window w, lasting a number of windows
  function automatic void hit_pixel(int q, int pixel, longint window, int offset, int windows);
    int col = 4 * (q % 2) + pixel % 4;
    int row = 4 * (q / 2) + pixel / 4;
    longint first = PhasesPerBc * window + cfg.window_phase + offset;
    longint last = first + PhasesPerBc * windows - 1;
    add_pulse(col, row, first, last);
  endfunction

  // Trigger window w with a tag, and queue its read
  function automatic longint trigger(longint window, int tag, int read_delay);
    longint word_bc = window + cfg.latency + TrigDelayK - ColBcastStages;
    trigger_t item;
    read_request_t request;
    item.tag = tag;
    item.discard = 1'b0;
    trig_at[word_bc] = item;
    tag_window[tag] = int'(window);
    tag_last_window[tag] = int'(window);
    tag_in_use[tag] = 1'b1;
    request.tag = tag;
    request.earliest = word_bc + ReadHoldMargin + read_delay;
    read_queue.push_back(request);
    return word_bc;
  endfunction


  // Trigger every window of a frame with one tag, and queue the frame's read after its last window
  function automatic longint trigger_frame(longint first, int frame_length, int tag,
                                           int read_delay);
    longint word_bc = 0;
    trigger_t item;
    read_request_t request;
    item.tag = tag;
    item.discard = 1'b0;
    for (longint window = first; window < first + frame_length; window++) begin
      word_bc = window + cfg.latency + TrigDelayK - ColBcastStages;
      trig_at[word_bc] = item;
    end
    tag_window[tag] = int'(first);
    tag_last_window[tag] = int'(first + frame_length - 1);
    tag_in_use[tag] = 1'b1;
    request.tag = tag;
    request.earliest = word_bc + ReadHoldMargin + read_delay;
    read_queue.push_back(request);
    return word_bc;
  endfunction

  // Hits of one region in some windows of a frame, at most one new staging row every three
  // windows, and each pixel only after its last pulse has ended. A row is left out, with the
  // same random draws, when the entries and slot rows left to the region might not hold it,
  // because under backpressure the region keeps every entry of the test.
  function automatic void frame_region_hits(
      int q, longint first, int frame_length, int rows,
      ref longint pixel_free[CorePixelCols][NumPixRows], ref longint region_free[NumRegions],
      ref int entries_left[NumRegions], ref int slot_rows_left[NumRegions]);
    longint window = (region_free[q] > first) ? region_free[q] : first;
    window += $urandom_range(0, 2);
    for (int row = 0; row < rows && window < first + frame_length; row++) begin
      int count = ($urandom_range(0, 4) == 0) ? $urandom_range(9, 16) : $urandom_range(1, 4);
      int length = $urandom_range(1, 3);
      int offset = $urandom_range(0, 11);
      bit room = (entries_left[q] > 0) && (slot_rows_left[q] >= (count + SlotsPerRow - 1) / SlotsPerRow);
      int placed = 0;
      for (int h = 0; h < count; h++) begin
        int pixel = $urandom_range(0, RegionPixels - 1);
        int col = 4 * (q % 2) + pixel % 4;
        int pixel_row = 4 * (q / 2) + pixel / 4;
        if (room && pixel_free[col][pixel_row] <= PhasesPerBc * window) begin
          hit_pixel(q, pixel, window, offset, length);
          pixel_free[col][pixel_row] = PhasesPerBc * (window + length + 4);
          placed++;
        end
      end
      if (placed > 0) begin
        entries_left[q]--;
        slot_rows_left[q] -= (placed + SlotsPerRow - 1) / SlotsPerRow;
      end
      region_free[q] = window + 3;
      window += 3 + $urandom_range(0, frame_length / 8);
    end
  endfunction

  function automatic int take_tag();
    for (int i = 0; i < NumTags; i++) begin
      int tag = (next_tag + i) % NumTags;
      if (!tag_in_use[tag]) begin
        next_tag = (tag + 1) % NumTags;
        return tag;
      end
    end
    return -1;
  endfunction

  // Wait until every queued read has drained, under a watchdog
  task automatic drain(int limit);
    longint start = bc_now;
    while (read_queue.size() != 0 || expected.size() != 0 || outstanding != 0) begin
      wait_bcs(1);
      if (bc_now - start > limit) begin
        check(0, $sformatf(
              "drain stuck, %0d beats and %0d reads left", expected.size(), read_queue.size()));
        expected.delete();
        read_queue.delete();
        outstanding = 0;
        break;
      end
    end
  endtask

  // Return one credit at a time after gaps of one to three BCs, until every read is out
  task automatic return_credits(int rounds);
    for (int round = 0; round < rounds && expected.size() + read_queue.size() != 0; round++) begin
      pop_budget = 1;
      wait_bcs(1 + round % 3);
    end
  endtask

  task automatic begin_test(string name);
    test_name = name;
    $display("[bc %0d] test %s: start", bc_now, name);
  endtask

  task automatic end_test(int unsigned errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("[bc %0d] test %s: pass", bc_now, test_name);
    end else begin
      tests_failed++;
      $display("[bc %0d] test %s: FAIL (%0d errors)", bc_now, test_name, errors - errors_before);
    end
  endtask

  // Every hit written is reported once, and nothing is lost
  task automatic check_totals(longint pulses_before, longint hits_before);
    wait_bcs(40);
    check(report_hits_total - hits_before == pulses.size() - pulses_before, $sformatf(
          "reported %0d hits written, %0d pulses sent",
          report_hits_total - hits_before,
          pulses.size() - pulses_before
          ));
    check(report_lost_total == 0, "reported losses in a loss-free test");
  endtask

  task automatic matrix_reset(int bcs);
    @(negedge clk_480);
    rst_bx_n = 1'b0;
    wait_bcs(bcs);
    @(negedge clk_480);
    rst_bx_n = 1'b1;
    read_queue.delete();
    expected.delete();
    trig_at.delete();
    outstanding = 0;
    fifo_count = 0;
    credit_next = 0;
    credit_sum_presented = 0;
    credit_sum_beats = 0;
    credit_history.delete();
    for (int tag = 0; tag < NumTags; tag++) tag_in_use[tag] = 1'b0;
    for (int col = 0; col < CorePixelCols; col++) chain_image[col] = '0;
  endtask

  //--------------------------------------------------------------------------------------------
  // Tests

  task automatic t_bcast_delay();
    int unsigned errors_before = errors;
    int unsigned checks_before = checks;
    begin_test("bcast_delay");
    for (int i = 0; i < 40; i++) begin
      trigger_t item;
      item.tag = $urandom_range(0, NumTags - 1);
      item.discard = $urandom_range(0, 1);
      if ($urandom_range(0, 1)) trig_at[bc_now+1] = item;
      wait_bcs(1);
    end
    wait_bcs(ColBcastStages + 2);
    check(checks - checks_before >= 80, "too few broadcast words compared");
    end_test(errors_before);
  endtask

  task automatic t_single_tag();
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    longint window = bc_now + 2;
    int tag = take_tag();
    begin_test("single_tag");
    hit_pixel(0, 0, window, 3, 2);
    hit_pixel(5, 7, window, 0, 1);
    hit_pixel(5, 9, window, 11, 4);
    hit_pixel(NumRegions - 1, 15, window, 6, 3);
    hit_pixel(NumRegions / 2, 4, window + 1, 2, 2);
    void'(trigger(window, tag, 0));
    drain(400);
    check_totals(pulses_before, hits_before);
    end_test(errors_before);
  endtask

  task automatic t_multi_tag();
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    longint window = bc_now + 2;
    begin_test("multi_tag");
    for (int t = 0; t < 7; t++) begin
      int regions = (t == 3) ? 0 : $urandom_range(1, 6);
      for (int r = 0; r < regions; r++) begin
        int q = $urandom_range(0, NumRegions - 1);
        int pixel = $urandom_range(0, RegionPixels - 1);
        bit taken = 0;
        foreach (pulses[p]) begin
          if (pulses[p].col == 4 * (q % 2) + pixel % 4 &&
              pulses[p].row == 4 * (q / 2) + pixel / 4 &&
              pulses[p].last + 40 > PhasesPerBc * (window + 3 * t))
            taken = 1;
        end
        if (!taken)
          hit_pixel(q, pixel, window + 3 * t, $urandom_range(0, 11), $urandom_range(1, 5));
      end
      void'(trigger(window + 3 * t, take_tag(), $urandom_range(0, 3)));
    end
    drain(800);
    check_totals(pulses_before, hits_before);
    end_test(errors_before);
  endtask

  task automatic t_empty_tags();
    int unsigned errors_before = errors;
    longint window = bc_now + 2;
    begin_test("empty_tags");
    for (int t = 0; t < 6; t++) void'(trigger(window + t, take_tag(), 0));
    drain(400);
    end_test(errors_before);
  endtask

  task automatic t_two_beats();
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    longint window = bc_now + 2;
    int tag = take_tag();
    begin_test("two_beats");
    for (int pixel = 0; pixel < RegionPixels; pixel++)
      hit_pixel(1, pixel, window, pixel % 12, 1 + pixel % 3);
    for (int pixel = 0; pixel < 9; pixel++) hit_pixel(NumRegions - 2, 7 * pixel % 16, window, 5, 2);
    for (int pixel = 0; pixel < 8; pixel++) hit_pixel(NumRegions - 1, pixel + 8, window, 1, 1);
    for (int pixel = 3; pixel < 15; pixel++) hit_pixel(6, pixel, window, 7, 6);
    void'(trigger(window, tag, 1));
    drain(400);
    check_totals(pulses_before, hits_before);
    end_test(errors_before);
  endtask

  task automatic t_binary_mode();
    int unsigned errors_before = errors;
    longint window;
    int tag;
    begin_test("binary_mode");
    cfg.tot_mode = TOT_BINARY;
    wait_bcs(2);
    window = bc_now + 2;
    tag = take_tag();
    for (int pixel = 0; pixel < RegionPixels; pixel++) hit_pixel(3, pixel, window, 4, 2);
    hit_pixel(NumRegions - 3, 2, window, 4, 2);
    void'(trigger(window, tag, 0));
    drain(400);
    cfg.tot_mode = TOT_LINEAR;
    wait_bcs(2);
    end_test(errors_before);
  endtask

  task automatic t_credits();
    int unsigned errors_before = errors;
    longint window = bc_now + 2;
    longint beats_before;
    longint credit_bc;
    int tag = take_tag();
    begin_test("credits");
    for (int q = 0; q < NumRegions; q++) hit_pixel(q, q % 16, window, 2, 1);
    pop_policy = PopNone;
    void'(trigger(window, tag, 0));
    beats_before = beats_seen;
    while (beats_seen - beats_before < ColFifoDepth) wait_bcs(1);
    wait_bcs(60);
    check(beats_seen - beats_before == ColFifoDepth, "beats beyond the credits");

    // A credit presented in BC t is spent for the beat sent in BC t + 2
    for (int round = 0; round < 3; round++) begin
      pop_budget = 1;
      wait_bcs(1);
      credit_bc = bc_now;
      beats_before = beats_seen;
      wait_bcs(2);
      check(beats_seen == beats_before, "beat before the returned credit was added");
      wait_bcs(1);
      check(beats_seen == beats_before + 1 && last_beat_bc == credit_bc + 2, $sformatf(
            "credit presented in BC %0d, beat in BC %0d", credit_bc, last_beat_bc));
      wait_bcs(5);
    end
    pop_policy = PopAll;
    drain(400);
    end_test(errors_before);
  endtask

  task automatic t_slow_credits();
    int unsigned errors_before = errors;
    longint window = bc_now + 2;
    begin_test("slow_credits");

    // Fill the FIFO with a long tag, then queue short tags, one of them empty, so that tags end
    // while beats wait for credits
    pop_policy = PopNone;
    for (int q = 0; q < NumRegions; q++) hit_pixel(q, (q + 5) % 16, window, 2, 1);
    void'(trigger(window, take_tag(), 0));
    window += 2;
    for (int t = 0; t < 8; t++) begin
      if (t != 3) begin
        for (int k = 0; k < 3; k++) begin
          hit_pixel((5 * t + 11 * k) % NumRegions, (t + k) % 16, window + 2 * t, 1, 1);
        end
      end
      if (t == 5) hit_pixel((5 * t + 1) % NumRegions, 2, window + 2 * t, 1, 1);
      void'(trigger(window + 2 * t, take_tag(), 0));
    end

    // Return one credit after gaps of one to three BCs
    wait_bcs(60);
    for (int round = 0; round < 160; round++) begin
      pop_budget = 1;
      wait_bcs(1 + round % 3);
    end
    pop_policy = PopAll;
    drain(400);
    end_test(errors_before);
  endtask

  task automatic t_staging_overtake();
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    longint window;
    longint word_bc;
    longint first_beat_bc;
    longint beats_before;
    int tag;
    begin_test("staging_overtake");
    cfg.tot_mode = TOT_DUAL;
    cfg.tot_knee = 4'd1;
    cfg.latency  = LatencyWidth'(LatencyMin);
    wait_bcs(2);
    window = bc_now + 2;
    tag = take_tag();

    // Region row 3 stays in staging long after the read arrives
    hit_pixel(6, 0, window, 5, 40);
    hit_pixel(14, 5, window, 5, 2);
    hit_pixel(15, 10, window, 8, 1);
    word_bc = trigger(window, tag, 0);
    beats_before = beats_seen;
    while (beats_seen == beats_before) wait_bcs(1);
    first_beat_bc = last_beat_bc;
    check(first_beat_bc > window + 40, $sformatf(
          "first beat in BC %0d, before the long pulse of window %0d ended", first_beat_bc, window
          ));
    check(word_bc + ReadHoldMargin + ColBcastStages < window + 40,
          "read did not meet the staging row");
    drain(400);
    check_totals(pulses_before, hits_before);
    cfg.tot_mode = TOT_LINEAR;
    cfg.tot_knee = 4'd0;
    wait_bcs(2);
    end_test(errors_before);
  endtask

  task automatic t_readout_stuck();
    int unsigned errors_before = errors;
    begin_test("readout_stuck");
    for (int offset = 1; offset <= 8; offset++) begin
      longint window = bc_now + 2;
      int tag_a = take_tag();
      int tag_b;
      read_request_t request;
      hit_pixel(NumRegions - 1, 3, window, 0, 1);
      void'(trigger(window, tag_a, 4));
      tag_b = take_tag();
      if (offset % 2 == 1) hit_pixel(0, 12, window + 1, 2, 1);
      if (offset % 3 == 0) hit_pixel(NumRegions - 1, 6, window + 1, 2, 1);
      void'(trigger(window + 1, tag_b, 0));

      // Place the second read a fixed number of BCs after the first
      request = read_queue.pop_back();
      request.earliest = read_queue[read_queue.size()-1].earliest + offset;
      read_queue.push_back(request);
      drain(300);
    end
    end_test(errors_before);
  endtask

  task automatic t_periph_reset();
    int unsigned errors_before = errors;
    longint window = bc_now + 2;
    longint beats_before;
    int tag;
    begin_test("periph_reset");
    pop_policy = PopNone;
    for (int t = 0; t < 5; t++) begin
      for (int q = t % 2; q < NumRegions; q += 3) hit_pixel(q, (q + t) % 16, window + 2 * t, 1, 1);
      void'(trigger(window + 2 * t, take_tag(), 0));
    end
    wait_bcs(80);
    check(outstanding == SegTagQueueDepth, $sformatf(
          "%0d tags outstanding before the reset", outstanding));
    check(segment0_spare_full, "skid buffer not full before the reset");

    // Reset the periphery in mid-drain
    for (longint n = bc_now + 1; n < bc_now + 4; n++) periph_rst_at[n] = 1'b1;
    wait_bcs(3);
    check(dut.u_output.credit_q == ColFifoDepth, "credits in the periphery reset");

    // Read in the first BC after the reset, then a full tag with credits stalled
    beats_before = beats_seen;
    tag = take_tag();
    tag_window[tag] = -1000;
    tag_last_window[tag] = -1000;
    begin
      read_request_t request;
      request.tag = tag;
      request.earliest = bc_now + 1;
      tag_in_use[tag] = 1'b1;
      read_queue.push_back(request);
    end
    drain(200);
    window = bc_now + 2;
    for (int q = 0; q < NumRegions; q++) hit_pixel(q, q % 16, window, 3, 1);
    void'(trigger(window, take_tag(), 0));
    wait_bcs(80);
    check(beats_seen - beats_before == ColFifoDepth, $sformatf(
          "%0d beats after the reset with no credits returned", beats_seen - beats_before));
    check(expected.size() == NumRegions + 1 - ColFifoDepth, "beats left waiting for credits");
    pop_policy = PopAll;
    drain(400);
    end_test(errors_before);
  endtask

  task automatic t_periph_reset_read();
    int unsigned errors_before = errors;
    longint read_bc;
    longint window;
    int tag;
    begin_test("periph_reset_read");
    pop_policy = PopAll;

    // Start the periphery reset as an empty read reaches the segments, a BC before and a BC after
    for (int offset = ColBcastStages - 1; offset <= ColBcastStages + 1; offset++) begin
      read_request_t request;
      tag = take_tag();
      tag_window[tag] = -1000;
      tag_last_window[tag] = -1000;
      tag_in_use[tag] = 1'b1;
      request.tag = tag;
      read_bc = bc_now + 1;
      request.earliest = read_bc;
      read_queue.push_back(request);
      for (longint n = read_bc + offset; n < read_bc + offset + 3; n++) periph_rst_at[n] = 1'b1;
      wait_bcs(offset + 8);
      check(read_queue.size() == 0 && expected.size() == 0, $sformatf(
            "read at offset %0d still expected after the reset", offset));
    end

    // Read a tag with hits after the last reset
    window = bc_now + 2;
    for (int q = 0; q < NumRegions; q += 5) hit_pixel(q, q % 16, window, 2, 1);
    void'(trigger(window, take_tag(), 0));
    drain(300);
    end_test(errors_before);
  endtask

  task automatic t_matrix_reset();
    int unsigned errors_before = errors;
    longint window = bc_now + 2;
    int tag;
    begin_test("matrix_reset");
    pop_policy = PopRandom;
    for (int t = 0; t < 4; t++) begin
      for (int q = t % 3; q < NumRegions; q += 4) hit_pixel(q, (3 * q + t) % 16, window + t, 0, 2);
      void'(trigger(window + t, take_tag(), 0));
    end
    wait_bcs(45);
    matrix_reset(MatrixResetBcs);
    wait_bcs(1);

    // First access after the reset
    window = bc_now + 2;
    tag = take_tag();
    hit_pixel(2, 9, window, 4, 2);
    hit_pixel(NumRegions - 2, 1, window, 4, 2);
    void'(trigger(window, tag, 0));
    pop_policy = PopAll;
    drain(400);
    end_test(errors_before);
  endtask

  task automatic t_config();
    int unsigned errors_before = errors;
    logic [CorePixelCols-1:0][ChainBits-1:0] loaded;
    begin_test("config_chains");

    // Load every chain with random bits, first bit ends at the top
    for (int col = 0; col < CorePixelCols; col++) begin
      for (int bit_index = 0; bit_index < ChainBits; bit_index++)
      loaded[col][bit_index] = 1'($urandom);
    end
    for (int step = 0; step < ChainBits; step++) begin
      for (int col = 0; col < CorePixelCols; col++)
      pixcfg_data_next[col] = loaded[col][ChainBits-1-step];
      pixcfg_recirculate_next = 1'b0;
      pixcfg_shift_next = 1'b1;
      wait_bcs(1);
    end
    wait_bcs(2);
    for (int col = 0; col < CorePixelCols; col++) begin
      for (int row = 0; row < NumPixRows; row++) begin
        check(pix_trim[col][row] == loaded[col][PixCfgBits*row+3+:TrimWidth], $sformatf(
              "trim of pixel %0d,%0d", col, row));
        check(pix_inj_en[col][row] == loaded[col][PixCfgBits*row+1], $sformatf(
              "injection enable of pixel %0d,%0d", col, row));
      end
    end

    // Read back without changing, tails come out top bit first
    for (int step = 0; step < ChainBits; step++) begin
      pixcfg_recirculate_next = 1'b1;
      pixcfg_shift_next = 1'b1;
      wait_bcs(1);
      @(negedge clk_bx);
      for (int col = 0; col < CorePixelCols; col++) begin
        check(cfg_tail[col] == loaded[col][(ChainBits-1-step+ChainBits)%ChainBits], $sformatf(
              "tail of chain %0d at readback step %0d", col, step));
      end
    end
    wait_bcs(2);
    for (int col = 0; col < CorePixelCols; col++) begin
      for (int row = 0; row < NumPixRows; row++) begin
        check(pix_trim[col][row] == loaded[col][PixCfgBits*row+3+:TrimWidth], $sformatf(
              "trim of pixel %0d,%0d after readback", col, row));
      end
    end

    // Clear the chains again
    for (int step = 0; step < ChainBits; step++) begin
      pixcfg_data_next = '0;
      pixcfg_recirculate_next = 1'b0;
      pixcfg_shift_next = 1'b1;
      wait_bcs(1);
    end
    wait_bcs(2);
    end_test(errors_before);
  endtask


  // Frames of 8 to 64 windows back to back, several entries per region, regions spread over
  // every segment, with and without FIFO backpressure
  task automatic t_stream_frames(bit backpressure);
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    longint pixel_free[CorePixelCols][NumPixRows];
    longint region_free[NumRegions];
    int entries_left[NumRegions];
    int slot_rows_left[NumRegions];
    int lengths[5] = '{8, 16, 32, 64, 16};
    longint first = bc_now + 2;
    longint grants_before = flow_checked;
    begin_test(backpressure ? "stream_backpressure" : "stream_frames");
    foreach (pixel_free[col, row]) pixel_free[col][row] = 0;
    foreach (region_free[q]) region_free[q] = 0;
    // Only a run under backpressure keeps every entry until the end
    foreach (entries_left[q])
      entries_left[q] = backpressure ? NUM_ENTRIES : NumRegions * NUM_ENTRIES;
    foreach (slot_rows_left[q])
      slot_rows_left[q] = backpressure ? NUM_SLOT_ROWS : NumRegions * NUM_SLOT_ROWS;
    pop_policy = backpressure ? PopNone : PopAll;
    for (int index = 0; index < 5; index++) begin
      int regions = backpressure ? $urandom_range(6, 12) : $urandom_range(2, 6);
      for (int r = 0; r < regions; r++) begin
        int q = (r == 0) ? 0 : ((r == 1) ? NumRegions - 1 : $urandom_range(0, NumRegions - 1));
        frame_region_hits(q, first, lengths[index], $urandom_range(2, 6), pixel_free, region_free,
                          entries_left, slot_rows_left);
      end
      void'(trigger_frame(first, lengths[index], take_tag(), $urandom_range(0, 3)));
      first += lengths[index];
    end

    // Hold the FIFO full, then return credits one at a time after gaps of one to three BCs
    if (backpressure) begin
      wait_bcs(lengths.sum() + 60);
      return_credits(300);
    end
    pop_policy = PopAll;
    drain(1500);
    check(flow_checked - grants_before > 20, $sformatf(
          "only %0d grants in the frames", flow_checked - grants_before));
    check_totals(pulses_before, hits_before);
    end_test(errors_before);
  endtask

  // A long pulse keeps the oldest row of a region in staging while its younger entries wait
  task automatic t_stream_staging();
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    longint window;
    longint word_bc;
    longint beats_before;
    int q = (NumRegions > 8) ? 6 : 2;
    begin_test("stream_staging");
    cfg.tot_mode = TOT_DUAL;
    cfg.tot_knee = 4'd1;
    wait_bcs(2);
    window = bc_now + 2;
    beats_before = beats_seen;
    hit_pixel(q, 0, window, 5, 55);
    hit_pixel(q, 5, window + 2, 3, 1);
    hit_pixel(q, 9, window + 4, 3, 2);
    hit_pixel(q, 5, window + 7, 1, 1);
    hit_pixel(q - 1, 3, window + 3, 2, 1);
    hit_pixel(NumRegions - 1, 7, window + 1, 2, 2);
    hit_pixel(NumRegions - 1, 8, window + 6, 2, 1);
    word_bc = trigger_frame(window, 8, take_tag(), 0);
    while (beats_seen - beats_before < 2) wait_bcs(1);
    check(last_beat_bc > window + 55, $sformatf(
          "region %0d sent in BC %0d, before its oldest row left staging", q, last_beat_bc));
    check(word_bc + ReadHoldMargin + ColBcastStages < window + 50,
          "read did not meet the staging row");
    drain(400);
    check(beats_seen - beats_before == 7, $sformatf(
          "%0d beats for seven entries", beats_seen - beats_before));
    check_totals(pulses_before, hits_before);
    cfg.tot_mode = TOT_LINEAR;
    cfg.tot_knee = 4'd0;
    wait_bcs(2);
    end_test(errors_before);
  endtask

  task automatic t_random(int bcs);
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    longint pixel_free[CorePixelCols][NumPixRows];
    longint region_free[NumRegions];
    longint start = bc_now;
    begin_test($sformatf("random_%0d", bcs));
    pop_policy = PopRandom;
    foreach (pixel_free[col, row]) pixel_free[col][row] = 0;
    foreach (region_free[q]) region_free[q] = 0;
    while (bc_now < start + bcs) begin
      longint window = bc_now + 2;
      bit any = 0;

      // Hits in a few regions, each region at most one new row every eight BCs
      if ($urandom_range(0, 3) == 0) begin
        int regions = $urandom_range(1, 4);
        for (int r = 0; r < regions; r++) begin
          int q = $urandom_range(0, NumRegions - 1);
          int count = ($urandom_range(0, 9) == 0) ? $urandom_range(9, 16) : $urandom_range(1, 4);
          int length = $urandom_range(1, 6);
          int offset = $urandom_range(0, 11);
          if (region_free[q] > window) continue;
          for (int h = 0; h < count; h++) begin
            int pixel = $urandom_range(0, RegionPixels - 1);
            int col = 4 * (q % 2) + pixel % 4;
            int row = 4 * (q / 2) + pixel / 4;
            if (pixel_free[col][row] <= PhasesPerBc * window) begin
              hit_pixel(q, pixel, window, offset, length);
              pixel_free[col][row] = PhasesPerBc * (window + length + 4);
              any = 1;
            end
          end
          region_free[q] = window + 8;
        end
      end

      // Trigger some windows, with or without hits
      if (bc_now + 40 < start + bcs && $urandom_range(0, (any ? 2 : 12)) == 0) begin
        int tag = take_tag();
        if (tag >= 0 && !trig_at.exists(window + cfg.latency + TrigDelayK - ColBcastStages)) begin
          void'(trigger(window, tag, $urandom_range(0, 6)));
        end
      end
      wait_bcs(1);
    end
    drain(1500);
    check_totals(pulses_before, hits_before);
    pop_policy = PopAll;
    end_test(errors_before);
  endtask

  task automatic t_hit_or();
    int unsigned errors_before = errors;
    longint checked_before = hit_or_checked;
    longint window;
    begin_test("hit_or");

    // Enable hit-OR on every pixel, mask one pixel column
    for (int step = 0; step < ChainBits; step++) begin
      for (int col = 0; col < CorePixelCols; col++) begin
        pixcfg_data_next[col] = ((ChainBits - 1 - step) % PixCfgBits == 2) ||
            ((col == 5) && ((ChainBits - 1 - step) % PixCfgBits == 0));
      end
      pixcfg_recirculate_next = 1'b0;
      pixcfg_shift_next = 1'b1;
      wait_bcs(1);
    end
    for (int col = 0; col < CorePixelCols; col++) begin
      for (int row = 0; row < NumPixRows; row++) begin
        chain_image[col][PixCfgBits*row+:PixCfgBits] = (col == 5) ? 8'h05 : 8'h04;
      end
    end
    wait_bcs(4);
    window = bc_now + 2;
    hit_pixel(0, 0, window, 3, 1);
    hit_pixel(3, 5, window + 2, 3, 1);
    hit_pixel(NumRegions - 1, 10, window + 4, 9, 2);
    hit_pixel(NumRegions - 1, 15, window + 6, 0, 1);
    hit_pixel(1, 2, window + 8, 0, 1);
    wait_bcs(30);
    check(hit_or_checked - checked_before >= 4, "too few hit-OR pulses seen");

    // Clear the chains again
    for (int step = 0; step < ChainBits; step++) begin
      pixcfg_data_next = '0;
      pixcfg_recirculate_next = 1'b0;
      pixcfg_shift_next = 1'b1;
      wait_bcs(1);
    end
    for (int col = 0; col < CorePixelCols; col++) chain_image[col] = '0;
    wait_bcs(4);
    end_test(errors_before);
  endtask

  //--------------------------------------------------------------------------------------------
  // Time of arrival

  // Regions at both ends of the column and of every segment, then random ones
  function automatic void pick_regions(int count, output int regions[$]);
    regions.delete();
    regions.push_back(0);
    regions.push_back(NumRegions - 1);
    for (int segment = 1; segment < NumSegments; segment++) begin
      regions.push_back(segment * SegmentRegions - 1);
      regions.push_back(segment * SegmentRegions);
    end
    while (regions.size() < count) begin
      int q = $urandom_range(0, NumRegions - 1);
      bit taken = 0;
      foreach (regions[r]) if (regions[r] == q) taken = 1;
      if (!taken) regions.push_back(q);
    end
  endfunction

  // Hits of one region in window w, each pixel with its own fine phase and length
  function automatic void region_row(int q, longint window, int hits, int windows_max);
    logic [RegionPixels-1:0] hitmap = '0;
    while ($countones(hitmap) < hits) hitmap[$urandom_range(0, RegionPixels-1)] = 1'b1;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      if (hitmap[pixel])
        hit_pixel(q, pixel, window, $urandom_range(0, PhasesPerBc - 1), $urandom_range(
                  1, windows_max));
    end
  endfunction

  function automatic int toa_hit_count();
    return ($urandom_range(0, 1) == 0) ? $urandom_range(13, 16) : $urandom_range(1, 12);
  endfunction

  // Entries of one to four beats in regions of every segment, one ToT mode per tag, through full
  // FIFOs, full skid buffers and credits returned one at a time
  task automatic t_toa_beats(bit backpressure);
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    longint beats_before = beats_seen;
    int expected_beats = 0;
    tot_mode_e modes[3] = '{TOT_LINEAR, TOT_DUAL, TOT_BINARY};
    begin_test(backpressure ? "toa_backpressure" : "toa_beats");
    pop_policy = backpressure ? PopNone : PopRandom;
    cfg.toa_enable = 1'b1;
    for (int t = 0; t < 6; t++) begin
      int regions[$];
      longint window;
      cfg.tot_mode = modes[t%3];
      cfg.tot_knee = 4'(t);
      wait_bcs(1);
      window = bc_now + 2;
      pick_regions((NumRegions < 12) ? NumRegions : 12, regions);
      foreach (regions[r]) region_row(regions[r], window, toa_hit_count(), 3);
      void'(trigger(window, take_tag(), $urandom_range(0, 3)));
      // Keep the setting until the row of this window is allocated
      wait_bcs(6);
    end
    cfg.tot_mode   = TOT_LINEAR;
    cfg.tot_knee   = 4'd0;
    cfg.toa_enable = 1'b0;

    // Hold the FIFO full, then return credits one at a time after gaps of one to three BCs
    if (backpressure) begin
      wait_bcs(120);
      check(segment0_spare_full, "skid buffer not full under backpressure");
      return_credits(400);
    end
    pop_policy = PopAll;
    drain(2000);
    check(beats_seen - beats_before > 6 * ((NumRegions < 12) ? NumRegions : 12), $sformatf(
          "only %0d beats for the ToA tags", beats_seen - beats_before));
    check_totals(pulses_before, hits_before);
    end_test(errors_before);
  endtask

  // Streaming frames with ToA, several multi-beat entries per region, with and without FIFO
  // backpressure; every region is kept within its slot rows
  task automatic t_stream_toa(bit backpressure);
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    int lengths[4] = '{8, 16, 32, 64};
    int rows_left[NumRegions];
    longint region_free[NumRegions];
    longint first;
    begin_test(backpressure ? "stream_toa_backpressure" : "stream_toa");
    foreach (rows_left[q]) rows_left[q] = NUM_SLOT_ROWS;
    foreach (region_free[q]) region_free[q] = 0;
    pop_policy = backpressure ? PopNone : PopRandom;
    cfg.toa_enable = 1'b1;
    cfg.tot_mode = backpressure ? TOT_DUAL : TOT_LINEAR;
    cfg.tot_knee = 4'd3;
    wait_bcs(2);
    first = bc_now + 2;
    for (int index = 0; index < 4; index++) begin
      int regions[$];
      pick_regions((NumRegions < 10) ? NumRegions : 10, regions);
      foreach (regions[r]) begin
        int q = regions[r];
        longint window = (region_free[q] > first) ? region_free[q] : first;
        window += $urandom_range(0, 2);
        // Place rows at least four windows apart while four slot rows are left
        while (window < first + lengths[index] && rows_left[q] >= EntrySlotRowsMax) begin
          region_row(q, window, toa_hit_count(), 2);
          rows_left[q] -= EntrySlotRowsMax;
          region_free[q] = window + 4;
          window += 4 + $urandom_range(0, lengths[index] / 8);
        end
      end
      void'(trigger_frame(first, lengths[index], take_tag(), $urandom_range(0, 3)));
      first += lengths[index];
    end

    if (backpressure) begin
      wait_bcs(lengths.sum() + 80);
      return_credits(600);
    end
    pop_policy = PopAll;
    drain(2500);
    check_totals(pulses_before, hits_before);
    // Keep the setting until every row of the frames has been allocated
    cfg.tot_mode   = TOT_LINEAR;
    cfg.tot_knee   = 4'd0;
    cfg.toa_enable = 1'b0;
    wait_bcs(2);
    end_test(errors_before);
  endtask

  // One frame whose windows take different ToT modes and ToA enables, written while the frame
  // runs: the entries of one read carry their own layouts
  task automatic t_stream_layouts();
    int unsigned errors_before = errors;
    longint pulses_before = pulses.size();
    longint hits_before = report_hits_total;
    longint first;
    tot_mode_e modes[3] = '{TOT_LINEAR, TOT_BINARY, TOT_DUAL};
    int regions[$];
    begin_test("stream_layouts");
    pop_policy = PopRandom;
    pick_regions((NumRegions < 6) ? NumRegions : 6, regions);
    first = bc_now + 3;
    void'(trigger_frame(first, 32, take_tag(), 0));
    for (int step = 0; step < 4; step++) begin
      longint window;
      cfg.tot_mode   = modes[step%3];
      cfg.tot_knee   = 4'd2;
      cfg.toa_enable = (step % 2 == 0);
      wait_bcs(1);
      window = bc_now + 2;
      foreach (regions[r])
      if ((r + step) % 3 != 0) region_row(regions[r], window, toa_hit_count(), 2);
      wait_bcs(6);
    end
    cfg.tot_mode = TOT_LINEAR;
    cfg.tot_knee = 4'd0;
    cfg.toa_enable = 1'b0;
    pop_policy = PopAll;
    drain(1000);
    check_totals(pulses_before, hits_before);
    end_test(errors_before);
  endtask

  //--------------------------------------------------------------------------------------------
  // Main

  initial begin
    int unsigned seed;
    int unsigned window_phase;
    string only = "";
    string group = "";
    bit run_directed;
    bit run_chains;
    bit run_random;
    int unsigned random_bcs = CHAIN_TESTS ? 2500 : 600;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("test=%s", only));
    void'($value$plusargs("group=%s", group));
    void'($value$plusargs("random_bcs=%d", random_bcs));
    window_phase = $urandom() % PhasesPerBc;
    $display("tb_core_col: %0d region rows, window phase %0d", NUM_REGION_ROWS, window_phase);

    errors = 0;
    checks = 0;
    tests_passed = 0;
    tests_failed = 0;
    test_name = "reset";
    next_tag = 0;
    outstanding = 0;
    fifo_count = 0;
    credit_next = 0;
    pop_policy = PopAll;
    pop_budget = 0;
    reset_end_bc = 0;
    periph_end_bc = 0;
    credit_sum_presented = 0;
    credit_sum_beats = 0;
    last_beat_bc = 0;
    progress_bc = 0;
    beats_seen = 0;
    report_hits_total = 0;
    report_lost_total = 0;
    occupancy_pointer = 0;
    occupancy_armed = 0;
    hit_or_checked = 0;
    flow_checked = 0;
    flow_clear();
    pixcfg_shift_next = 1'b0;
    pixcfg_recirculate_next = 1'b0;
    pixcfg_data_next = '0;
    for (int tag = 0; tag < NumTags; tag++) tag_in_use[tag] = 1'b0;
    for (int col = 0; col < CorePixelCols; col++) chain_image[col] = '0;
    pix_disc = '0;
    bcast = '0;
    credit = '0;
    pixcfg = '0;
    periph_rst = 1'b0;
    cfg = '0;
    cfg.latency = LatencyWidth'(LatencyMin);
    cfg.tot_mode = TOT_LINEAR;
    cfg.window_phase = PhaseWidth'(window_phase);
    // Give the reset a falling edge whatever the random start value
    rst_bx_n = 1'b1;
    #0;
    rst_bx_n = 1'b0;
    wait_bcs(MatrixResetBcs);
    @(negedge clk_480);
    rst_bx_n = 1'b1;
    wait_bcs(ColBcastStages + 4);

    // A coverage run can take the directed cases, the chain cases and the random case as parts
    run_directed = (group == "") || (group == "directed");
    run_chains = (group == "") || (group == "chains");
    run_random = (group == "") || (group == "random");
    if (TRIGGERED_TESTS && run_directed) begin
      if (only == "" || only == "bcast_delay") t_bcast_delay();
      if (only == "" || only == "single_tag") t_single_tag();
      if (only == "" || only == "multi_tag") t_multi_tag();
      if (only == "" || only == "empty_tags") t_empty_tags();
      if (only == "" || only == "two_beats") t_two_beats();
      if (only == "" || only == "binary_mode") t_binary_mode();
      if (only == "" || only == "credits") t_credits();
      if (only == "" || only == "slow_credits") t_slow_credits();
      if (only == "" || only == "staging_overtake") t_staging_overtake();
      if (only == "" || only == "readout_stuck") t_readout_stuck();
      if (only == "" || only == "periph_reset") t_periph_reset();
      if (only == "" || only == "periph_reset_read") t_periph_reset_read();
      if (only == "" || only == "matrix_reset") t_matrix_reset();
    end

    // Give the chain part grants of its own for the flow check
    if (TRIGGERED_TESTS && (group == "chains") && (only == "")) t_single_tag();

    if (TRIGGERED_TESTS && run_chains) begin
      if ((only == "" && CHAIN_TESTS) || only == "config_chains") t_config();
      if ((only == "" && CHAIN_TESTS) || only == "hit_or") t_hit_or();
    end
    if (STREAM_TESTS && run_directed) begin
      if (only == "" || only == "stream_frames") t_stream_frames(1'b0);
      if (only == "" || only == "stream_backpressure") t_stream_frames(1'b1);
      if (only == "" || only == "stream_staging") t_stream_staging();
    end
    if (TRIGGERED_TESTS && run_random) begin
      if (only == "" || only == "random") t_random(random_bcs);
    end
    if (TRIGGERED_TESTS && run_directed) begin
      if (only == "" || only == "toa_beats") t_toa_beats(1'b0);
      if (only == "" || only == "toa_backpressure") t_toa_beats(1'b1);
    end
    if (STREAM_TESTS && run_directed) begin
      if (only == "" || only == "stream_toa") t_stream_toa(1'b0);
      if (only == "" || only == "stream_toa_backpressure") t_stream_toa(1'b1);
      if (only == "" || only == "stream_layouts") t_stream_layouts();
    end

    $display("tb_core_col: %0d grants followed by the flow rule", flow_checked);
    check(flow_checked > 0, "no grant followed by the flow rule");
    $display("tb_core_col: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && tests_failed == 0 && tests_passed > 0) begin
      $display("PASS: %0d passed, %0d failed", tests_passed, tests_failed);
    end else begin
      $display("FAIL: %0d passed, %0d failed", tests_passed, tests_failed);
      $fatal(1, "tb_core_col failed");
    end
    $finish;
  end

  // Stop a run that no longer makes progress
  initial begin
    forever begin
      wait_bcs(1);
      if (expected.size() != 0 && progress_bc + StallWatchdogBcs < bc_now) begin
        $display("ERROR [bc %0d] %s: watchdog, no beat for %0d BCs", bc_now, test_name,
                 StallWatchdogBcs);
        $display("FAIL: %0d passed, %0d failed", tests_passed, tests_failed + 1);
        $fatal(1, "tb_core_col stopped by the watchdog");
      end
    end
  end

endmodule
