// Pixel region testbench

module tb_pix_region;
  import jr_pkg::*;

  localparam int NumEntries = DefaultNumEntries;
  localparam int NumSlotRows = DefaultNumSlotRows;
  localparam int OccupancyWidth = $clog2(NumEntries + 1);
  localparam int MaxBcs = 120_000;
  localparam int MaxSamples = MaxBcs * PhasesPerBc;
  localparam int TsModulus = 1 << TsWidth;
  localparam int MessagesMax = 20;
  localparam int RandomBcs = 30_000;
  localparam int IdleTimeoutBcs = 4_000;
  localparam int ChainBits = RegionPixelRows * PixCfgBits;

  localparam int ModeLinear = 0;
  localparam int ModeDual = 1;
  localparam int ModeBinary = 2;

  localparam int TrigOpen = 0;
  localparam int TrigTriggered = 1;
  localparam int TrigRefused = 2;
  localparam int TrigExpired = 3;

  localparam int PixelIdle = 0;
  localparam int PixelMeasuring = 1;
  localparam int PixelBusy = 2;

  typedef struct packed {
    bit                  valid;
    logic [TsWidth-1:0]  label;
    logic [TagWidth-1:0] tag;
    bit                  discard;
  } tb_trig_t;

  typedef struct packed {
    int tag;
    int earliest;
  } tb_read_t;

  // ---------------------------------------------------------------------------
  // Clocks and the design

  logic                                                clk_bx;
  logic                                                clk_480;
  logic                                                rst_bx_n;
  logic                                                periph_rst;
  logic           [   RegionPixels-1:0]                pix_disc;
  logic           [   RegionPixels-1:0][TrimWidth-1:0] pix_trim;
  logic           [   RegionPixels-1:0]                pix_inj_en;
  bcast_t                                              bcast;
  matrix_cfg_t                                         cfg;
  logic                                                read_valid;
  logic           [       TagWidth-1:0]                read_tag;
  logic                                                pend;
  logic                                                ready;
  col_beat_t                                           beat;
  logic                                                grant;
  region_report_t                                      report;
  logic           [ OccupancyWidth-1:0]                occupancy;
  logic           [  NumHitOrLines-1:0]                hit_or;
  logic                                                cfg_shift;
  logic           [RegionPixelCols-1:0]                cfg_chain_in;
  logic           [RegionPixelCols-1:0]                cfg_chain_out;

  int                                                  edge480;

  jr_pix_region #(
      .NUM_ENTRIES  (NumEntries),
      .NUM_SLOT_ROWS(NumSlotRows)
  ) dut (
      .clk_bx_i               (clk_bx),
      .clk_480_i              (clk_480),
      .rst_bx_ni              (rst_bx_n),
      .periph_rst_i           (periph_rst),
      .pix_disc_i             (pix_disc),
      .pix_trim_o             (pix_trim),
      .pix_inj_en_o           (pix_inj_en),
      .bcast_i                (bcast),
      .cfg_i                  (cfg),
      .seg_region_read_valid_i(read_valid),
      .seg_region_read_tag_i  (read_tag),
      .region_seg_pend_o      (pend),
      .region_seg_ready_o     (ready),
      .region_seg_beat_o      (beat),
      .seg_region_grant_i     (grant),
      .region_col_report_o    (report),
      .region_col_occupancy_o (occupancy),
      .region_col_hit_or_o    (hit_or),
      .col_region_cfg_shift_i (cfg_shift),
      .col_region_cfg_chain_i (cfg_chain_in),
      .region_col_cfg_chain_o (cfg_chain_out)
  );

  // Both clocks from one process, so their shared edges fall in one time step
  initial begin
    int tick;
    clk_480 = 1'b0;
    clk_bx = 1'b0;
    edge480 = -1;
    tick = 0;
    forever begin
      #1;
      tick++;
      if (clk_480 == 1'b0) begin
        edge480++;
      end
      clk_480 = !clk_480;
      clk_bx  = ((tick - 1) % (4 * PhasesPerBc / 2)) < PhasesPerBc;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus, indexed by sample or by BC

  bit          [   RegionPixels-1:0] disc_at                [];
  bit          [    PhasesPerBc-1:0] inject_at              [int];
  tb_trig_t                          trig_at                [int];
  bit          [RegionPixelCols-1:0] chain_at               [int];
  bit                                shift_at               [int];
  bit                                periph_rst_at          [int];
  matrix_cfg_t                       cfg_change_at          [int];
  bit                                grant_block_at         [int];

  // What each BC saw
  matrix_cfg_t                       cfg_applied            [];
  bit                                read_valid_applied     [];
  logic        [       TagWidth-1:0] read_tag_applied       [];
  bit                                grant_applied          [];
  bit                                pend_applied           [];
  bit                                ready_applied          [];

  matrix_cfg_t                       cfg_now;
  int                                ts_base;
  int                                bc_now;
  int                                sample_blank_until;
  int                                grant_percent;
  int                                quiet_after_bc;

  // Column segment as seen by one region
  tb_read_t                          read_queue             [$      ];
  bit                                read_active;
  int                                read_tag_current;
  bit                                tag_busy               [NumTags];
  int                                tag_done_bc            [NumTags];

  // Beats taken by the segment
  col_beat_t                         beat_log               [$      ];
  int                                beat_log_bc            [$      ];

  // Matrix reset control
  int                                reset_assert_bc;
  int                                reset_release_bc;
  bit                                model_in_reset;

  // Random traffic
  bit                                random_on;
  int                                random_hit_percent;
  int                                random_trig_percent;
  int                                random_discard_percent;
  int                                random_long_percent;
  int                                random_inject_percent;

  // Hits the region reported refused
  int                                seen_refused;

  // Results
  int                                errors;
  int                                checks;
  int                                beats_checked;
  int                                tests_run;
  string                             test_name;

  function automatic void fail(string message);
    errors++;
    if (errors <= MessagesMax) begin
      $display("ERROR [%s] BC %0d: %s", test_name, bc_now, message);
    end
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic logic [TsWidth-1:0] ts_of(int bc);
    return TsWidth'((ts_base + bc) % TsModulus);
  endfunction

  // Slot rows in use at the start of this BC, as the bound checker counts them
  function automatic int slot_rows_used();
    return int'(dut.u_jr_pix_region_chk.chk_slot_rows_used);
  endfunction

  function automatic int popcount(logic [RegionPixels-1:0] bits);
    int count = 0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      count += int'(bits[pixel]);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the region rules, cycle by cycle

  typedef struct packed {
    int state;
    int count;
    int mode;
    int knee;
    int row;
  } ref_pixel_t;

  typedef struct packed {
    bit                           valid;
    int                           alloc_bc;
    int                           window;
    logic [TsWidth-1:0]           label;
    logic [RegionPixels-1:0]      hitmap;
    logic [RegionPixels-1:0]      measuring;
    logic [RegionPixels-1:0][7:0] count;
    logic [RegionPixels-1:0][3:0] phase;
    int                           mode;
    int                           knee;
    bit                           toa;
    int                           trig;
    logic [TagWidth-1:0]          tag;
  } ref_row_t;

  typedef struct packed {
    int                                     window;
    logic [TsWidth-1:0]                     label;
    logic [RegionPixels-1:0]                hitmap;
    logic [EntrySlotsMax-1:0][TotWidth-1:0] fields;
    slot_layout_t                           layout;
    int                                     slots;
    bit                                     triggered;
    logic [TagWidth-1:0]                    tag;
    int                                     sent;
  } ref_entry_t;

  ref_pixel_t                                      ref_pixel         [  RegionPixels];
  ref_row_t                                        ref_row           [NumStagingRows];
  ref_entry_t                                      ref_entry         [             $];
  int                                              ref_slots_used;
  bit                                              ref_last_seen     [  RegionPixels];
  logic       [RegionPixelCols-1:0][ChainBits-1:0] ref_chain;

  // Outputs of the last BC stepped, due on the registered ports one BC later
  int                                              ref_out_written;
  int                                              ref_out_staging;
  int                                              ref_out_buffer;
  int                                              ref_out_refused;
  int                                              ref_out_occupancy;
  logic       [  NumHitOrLines-1:0]                ref_out_hit_or;
  bit                                              ref_out_valid;

  // Totals, for the scenario checks
  int                                              total_written;
  int                                              total_staging;
  int                                              total_buffer;
  int                                              total_refused;
  int                                              total_expired;
  int                                              total_edges;
  int                                              match_staying;
  int                                              match_leaving;
  int                                              match_entry;
  int                                              gate_closed_bcs;

  function automatic int norm_mode(tot_mode_e mode);
    if (mode == TOT_LINEAR) return ModeLinear;
    if (mode == TOT_DUAL) return ModeDual;
    return ModeBinary;
  endfunction

  function automatic int norm_knee(logic [3:0] knee);
    return (knee == 0) ? 1 : int'(knee);
  endfunction

  function automatic int saturation(int mode, int knee);
    if (mode == ModeLinear) return 15;
    if (mode == ModeDual) return knee + 4 * (15 - knee);
    return 1;
  endfunction

  function automatic int tot_of(int count, int mode, int knee);
    int value;
    if (mode == ModeBinary) return 0;
    if (mode == ModeLinear) return (count < 15) ? count : 15;
    if (count <= knee) return count;
    value = knee + (count - knee) / 4;
    return (value < 15) ? value : 15;
  endfunction

  // Slot rows of an entry: ceil(hits x fields / 8)
  function automatic int slot_rows_of(int hits, slot_layout_t layout);
    int fields = int'(layout.tot) + int'(layout.toa);
    return (hits * fields + SlotsPerRow - 1) / SlotsPerRow;
  endfunction

  // Beats of an entry: one per slot row, and one without slot rows
  function automatic int beats_of_entry(int hits, slot_layout_t layout);
    int rows = slot_rows_of(hits, layout);
    return (rows > 0) ? rows : 1;
  endfunction

  function automatic logic [PixCfgBits-1:0] ref_pixel_cfg(int pixel);
    return ref_chain[pixel%RegionPixelCols][(pixel/RegionPixelCols)*PixCfgBits+:PixCfgBits];
  endfunction

  function automatic bit raw_sample(int pixel, int sample);
    if (sample < 0 || sample < sample_blank_until || sample >= MaxSamples) return 1'b0;
    return disc_at[sample][pixel];
  endfunction

  function automatic bit inject_sample(int sample);
    int bc;
    if (sample < 0) return 1'b0;
    bc = sample / PhasesPerBc + InjectSampleLag;
    if (!inject_at.exists(bc)) return 1'b0;
    return inject_at[bc][sample%PhasesPerBc];
  endfunction

  function automatic void ref_reset();
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      ref_pixel[pixel] = '{state: PixelIdle, count: 0, mode: 0, knee: 1, row: -1};
      ref_last_seen[pixel] = 1'b0;
    end
    for (int row = 0; row < NumStagingRows; row++) begin
      ref_row[row] = '0;
    end
    ref_entry.delete();
    ref_slots_used = 0;
    ref_chain = '0;
    ref_out_valid = 1'b0;
  endfunction

  // Samples of window n-3 as the region sees them
  function automatic void ref_window(int bc, output logic [RegionPixels-1:0] rise,
                                     output logic [RegionPixels-1:0] last,
                                     output logic [RegionPixels-1:0][3:0] phase);
    int window = bc - RegionWindowDelay;
    int window_phase =
        (int'(cfg_applied[bc].window_phase) > 11) ? 11 : int'(cfg_applied[bc].window_phase);
    bit blank = periph_rst_at.exists(bc) || shift_at.exists(bc);
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      logic [PixCfgBits-1:0] pixel_cfg = ref_pixel_cfg(pixel);
      bit masked = blank || pixel_cfg[0];
      bit previous = ref_last_seen[pixel];
      bit seen;
      rise[pixel]  = 1'b0;
      phase[pixel] = '0;
      for (int position = 0; position < PhasesPerBc; position++) begin
        int sample = PhasesPerBc * window + window_phase + position;
        seen = !masked && (raw_sample(pixel, sample) || (pixel_cfg[1] && inject_sample(sample)));
        if (seen && !previous && !rise[pixel]) begin
          rise[pixel]  = 1'b1;
          phase[pixel] = 4'(position);
        end
        previous = seen;
      end
      last[pixel] = previous;
      ref_last_seen[pixel] = previous;
    end
  endfunction

  // Entry a grant of this BC would take: a partly sent entry, else the oldest triggered entry of
  // the read tag, and none while a triggered row of the tag in staging is older still
  function automatic int ref_select(int bc, output bit exp_pend);
    int selected = -1;
    exp_pend = 1'b0;
    if (periph_rst_at.exists(bc) || !read_valid_applied[bc]) return -1;
    foreach (ref_entry[index]) begin
      if (ref_entry[index].triggered && ref_entry[index].tag == read_tag_applied[bc]) begin
        exp_pend = 1'b1;
        if (selected < 0 || (ref_entry[selected].sent == 0
            && (ref_entry[index].sent > 0 || ref_entry[index].window < ref_entry[selected].window)))
          selected = index;
      end
    end
    for (int row = 0; row < NumStagingRows; row++) begin
      if (ref_row[row].valid && ref_row[row].trig == TrigTriggered
          && ref_row[row].tag == read_tag_applied[bc]) begin
        exp_pend = 1'b1;
        if (selected >= 0 && ref_entry[selected].sent == 0
            && ref_row[row].window < ref_entry[selected].window)
          selected = -1;
      end
    end
    return selected;
  endfunction

  // Expected pend, ready and beat in this BC, before its steps
  function automatic void ref_read(int bc, output bit exp_pend, output bit exp_ready,
                                   output col_beat_t exp_beat);
    int index = ref_select(bc, exp_pend);
    exp_ready = (index >= 0);
    exp_beat  = '0;
    if (index < 0) return;
    exp_beat.index = BeatIndexWidth'(ref_entry[index].sent);
    exp_beat.layout = ref_entry[index].layout;
    exp_beat.tag = ref_entry[index].tag;
    exp_beat.ts = ref_entry[index].label[BeatTsWidth-1:0];
    exp_beat.hitmap = ref_entry[index].hitmap;
    if (ref_entry[index].slots > 0) begin
      for (int slot = 0; slot < SlotsPerRow; slot++) begin
        exp_beat.slots[slot] = ref_entry[index].fields[SlotsPerRow*ref_entry[index].sent+slot];
      end
    end
  endfunction

  // One BC of the region: match, expiry, drain, retire, allocate
  function automatic void ref_step(int bc);
    matrix_cfg_t step_cfg = cfg_applied[bc];
    bit reset_now = periph_rst_at.exists(bc);
    int trigger_window = int'(step_cfg.latency) + TrigDelayK;
    int mode_now = norm_mode(step_cfg.tot_mode);
    int knee_now = norm_knee(step_cfg.tot_knee);
    bit toa_now = step_cfg.toa_enable;
    logic [RegionPixels-1:0] rise;
    logic [RegionPixels-1:0] last;
    logic [RegionPixels-1:0][3:0] phase;
    logic [RegionPixels-1:0] edges;
    logic [RegionPixels-1:0] continuing;
    int written = 0;
    int lost_staging = 0;
    int lost_buffer = 0;
    int refused = 0;
    int entries_start = ref_entry.size();
    int slots_start = ref_slots_used;
    int slots_freed = 0;
    int matched_row = -1;
    int left_row = -1;
    int drain_window = -1;
    bit drain_pend;
    int drain_index = ref_select(bc, drain_pend);

    if (drain_index >= 0) drain_window = ref_entry[drain_index].window;
    ref_window(bc, rise, last, phase);

    if (!reset_now) begin
      // Trigger match
      if (trig_at.exists(bc)) begin
        tb_trig_t trig = trig_at[bc];
        int match_count = 0;
        if ($test$plusargs("trace")) begin
          $display(
              "trace BC %0d trigger label %0d tag %0d discard %b, rows %0d/%0d/%0d %0d/%0d/%0d %0d/%0d/%0d",
              bc, trig.label, trig.tag, trig.discard, ref_row[0].valid, ref_row[0].label,
              ref_row[0].trig, ref_row[1].valid, ref_row[1].label, ref_row[1].trig,
              ref_row[2].valid, ref_row[2].label, ref_row[2].trig);
        end
        for (int row = 0; row < NumStagingRows; row++) begin
          if (ref_row[row].valid && ref_row[row].trig == TrigOpen
              && ref_row[row].label == trig.label) begin
            match_count++;
            matched_row = row;
            ref_row[row].trig = trig.discard ? TrigRefused : TrigTriggered;
            ref_row[row].tag = trig.tag;
          end
        end
        for (int index = ref_entry.size() - 1; index >= 0; index--) begin
          if (!ref_entry[index].triggered && ref_entry[index].label == trig.label) begin
            match_count++;
            match_entry++;
            if (trig.discard) begin
              refused += popcount(ref_entry[index].hitmap);
              slots_freed += ref_entry[index].slots;
              ref_entry.delete(index);
            end else begin
              ref_entry[index].triggered = 1'b1;
              ref_entry[index].tag = trig.tag;
            end
          end
        end
        if (match_count > 1)
          fail($sformatf("reference: one trigger matched %0d times", match_count));
      end

      // Expiry
      for (int index = ref_entry.size() - 1; index >= 0; index--) begin
        if (!ref_entry[index].triggered && bc - ref_entry[index].window > trigger_window) begin
          total_expired += popcount(ref_entry[index].hitmap);
          slots_freed += ref_entry[index].slots;
          ref_entry.delete(index);
        end
      end
      for (int row = 0; row < NumStagingRows; row++) begin
        if (ref_row[row].valid && ref_row[row].trig == TrigOpen
            && bc - ref_row[row].window > trigger_window) begin
          ref_row[row].trig = TrigExpired;
        end
      end

      // Drain
      if (grant_applied[bc]) begin
        for (int index = ref_entry.size() - 1; index >= 0; index--) begin
          if (ref_entry[index].triggered && ref_entry[index].window == drain_window) begin
            if (ref_entry[index].sent + 1 < ref_entry[index].slots) begin
              ref_entry[index].sent++;
            end else begin
              slots_freed += ref_entry[index].slots;
              ref_entry.delete(index);
            end
          end
        end
      end

      // Retire the oldest ready row
      for (int row = 0; row < NumStagingRows; row++) begin
        if (ref_row[row].valid && ref_row[row].measuring == '0 && ref_row[row].alloc_bc < bc) begin
          if (left_row < 0 || ref_row[row].alloc_bc < ref_row[left_row].alloc_bc) begin
            left_row = row;
          end
        end
      end
      if (left_row >= 0) begin
        ref_row_t row = ref_row[left_row];
        int hits = popcount(row.hitmap);
        if (row.trig == TrigRefused) begin
          refused += hits;
        end else if (row.trig == TrigExpired) begin
          total_expired += hits;
        end else begin
          slot_layout_t layout = '{tot: (row.mode != ModeBinary), toa: row.toa};
          int needed = slot_rows_of(hits, layout);
          if (entries_start < NumEntries && slots_start + needed <= NumSlotRows) begin
            ref_entry_t entry = '0;
            int field = 0;
            entry.window = row.window;
            entry.label = row.label;
            entry.hitmap = row.hitmap;
            entry.layout = layout;
            entry.slots = needed;
            entry.triggered = (row.trig == TrigTriggered);
            entry.tag = row.tag;
            // ToT fields in pixel order, then ToA fields in pixel order
            for (int pixel = 0; pixel < RegionPixels; pixel++) begin
              if (row.hitmap[pixel] && layout.tot) begin
                entry.fields[field] = TotWidth'(tot_of(int'(row.count[pixel]), row.mode, row.knee));
                field++;
              end
            end
            for (int pixel = 0; pixel < RegionPixels; pixel++) begin
              if (row.hitmap[pixel] && layout.toa) begin
                entry.fields[field] = row.phase[pixel];
                field++;
              end
            end
            ref_entry.push_back(entry);
            ref_slots_used += needed;
            written += hits;
          end else begin
            lost_buffer += hits;
          end
        end
        if (left_row == matched_row) match_leaving++;
        ref_row[left_row] = '0;
      end
      if (matched_row >= 0 && matched_row != left_row) match_staying++;
    end

    // Count windows and find leading edges
    edges = '0;
    continuing = '0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      ref_pixel_t state = ref_pixel[pixel];
      bit ended = 1'b0;
      if (state.state == PixelMeasuring && state.row < 0) begin
        state.mode = mode_now;
        state.knee = knee_now;
      end
      case (state.state)
        PixelIdle: begin
          if (rise[pixel]) begin
            edges[pixel] = 1'b1;
            state.mode   = mode_now;
            state.knee   = knee_now;
            state.count  = last[pixel] ? 1 : 0;
            if (!last[pixel]) begin
              ended = 1'b1;
            end else if (state.count >= saturation(state.mode, state.knee)) begin
              state.state = PixelBusy;
              ended = 1'b1;
            end else begin
              state.state = PixelMeasuring;
            end
          end
        end
        PixelMeasuring: begin
          if (last[pixel]) begin
            state.count++;
            if (state.count >= saturation(state.mode, state.knee)) begin
              state.state = PixelBusy;
              ended = 1'b1;
            end
          end else begin
            state.state = PixelIdle;
            ended = 1'b1;
          end
        end
        default: begin
          if (!last[pixel]) state.state = PixelIdle;
        end
      endcase
      if (state.row >= 0) begin
        ref_row[state.row].count[pixel] = 8'(state.count);
        if (ended) begin
          ref_row[state.row].measuring[pixel] = 1'b0;
          state.row = -1;
        end
      end
      continuing[pixel] = edges[pixel] && !ended;
      ref_pixel[pixel]  = state;
    end

    // Allocate a staging row
    if (edges != '0 && !reset_now) begin
      int free_row = -1;
      total_edges += popcount(edges);
      for (int row = NumStagingRows - 1; row >= 0; row--) begin
        if (!ref_row[row].valid) free_row = row;
      end
      if (free_row >= 0) begin
        ref_row[free_row] = '0;
        ref_row[free_row].valid = 1'b1;
        ref_row[free_row].alloc_bc = bc;
        ref_row[free_row].window = bc - RegionWindowDelay;
        ref_row[free_row].label = ts_of(bc);
        ref_row[free_row].hitmap = edges;
        ref_row[free_row].measuring = continuing;
        ref_row[free_row].mode = mode_now;
        ref_row[free_row].knee = knee_now;
        ref_row[free_row].toa = toa_now;
        ref_row[free_row].trig = TrigOpen;
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (edges[pixel]) begin
            ref_row[free_row].count[pixel] = 8'(ref_pixel[pixel].count);
            ref_row[free_row].phase[pixel] = phase[pixel];
            if (continuing[pixel]) ref_pixel[pixel].row = free_row;
          end
        end
      end else begin
        lost_staging = popcount(edges);
      end
    end

    if (reset_now) begin
      for (int row = 0; row < NumStagingRows; row++) ref_row[row] = '0;
      for (int pixel = 0; pixel < RegionPixels; pixel++) ref_pixel[pixel].row = -1;
      ref_entry.delete();
      ref_slots_used = 0;
    end else begin
      ref_slots_used -= slots_freed;
    end

    // Registered outputs of this BC
    ref_out_written = written;
    ref_out_staging = lost_staging;
    ref_out_buffer = lost_buffer;
    ref_out_refused = refused;
    ref_out_occupancy = ref_entry.size();
    ref_out_hit_or = '0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      logic [PixCfgBits-1:0] pixel_cfg = ref_pixel_cfg(pixel);
      if (edges[pixel] && pixel_cfg[2]) begin
        ref_out_hit_or[2*((pixel/RegionPixelCols)%2)+(pixel%2)] = 1'b1;
      end
    end
    ref_out_valid = 1'b1;
    total_written += written;
    total_staging += lost_staging;
    total_buffer += lost_buffer;
    total_refused += refused;

    // Shift the configuration chains
    if (shift_at.exists(bc)) begin
      logic [RegionPixelCols-1:0] heads = chain_at.exists(bc) ? chain_at[bc] : '0;
      for (int column = 0; column < RegionPixelCols; column++) begin
        ref_chain[column] = {ref_chain[column][ChainBits-2:0], heads[column]};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-BC driver, checker and segment

  function automatic void random_traffic(int bc);
    int window;
    int latency = int'(cfg_now.latency);
    // Pulses, some long, starting at least two BCs ahead
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      if ($urandom_range(0, 999) < random_hit_percent) begin
        int start = PhasesPerBc * (bc + 2) + $urandom_range(0, PhasesPerBc - 1);
        int length = ($urandom_range(
            0, 99
        ) < random_long_percent) ? $urandom_range(
            1, 700
        ) : $urandom_range(
            1, 60
        );
        add_pulse(pixel, start, length);
      end
    end
    if ($urandom_range(0, 999) < random_inject_percent) begin
      inject_at[bc+1] = PhasesPerBc'($urandom_range(1, (1 << PhasesPerBc) - 1));
    end
    // Triggers on the trigger path timing, tags from a table
    window = bc - latency - TrigDelayK;
    if (window > 8 && !periph_rst_at.exists(
            bc
        ) && $urandom_range(
            0, 99
        ) < random_trig_percent) begin
      int tag = -1;
      int first = $urandom_range(0, NumTags - 1);
      for (int step = 0; step < NumTags; step++) begin
        int candidate = (first + step) % NumTags;
        if (tag < 0 && !tag_busy[candidate] && tag_done_bc[candidate] < bc) tag = candidate;
      end
      if (tag < 0 || $urandom_range(0, 99) < random_discard_percent) begin
        trig_at[bc] = '{
            valid: 1'b1,
            label: ts_of(window + RegionWindowDelay),
            tag: TagWidth'($urandom_range(0, NumTags - 1)),
            discard: 1'b1
        };
      end else begin
        trig_at[bc] = '{
            valid: 1'b1,
            label: ts_of(window + RegionWindowDelay),
            tag: TagWidth'(tag),
            discard: 1'b0
        };
        tag_busy[tag] = 1'b1;
        read_queue.push_back('{tag: tag, earliest: bc + ReadHoldMargin + $urandom_range(0, 40)});
      end
    end
  endfunction

  task automatic drive_bc(int bc);
    tb_trig_t trig;
    if (random_on) random_traffic(bc);
    if (cfg_change_at.exists(bc)) cfg_now = cfg_change_at[bc];
    cfg_applied[bc] = cfg_now;
    // A periphery reset clears the segment and the tag table
    if (periph_rst_at.exists(bc)) begin
      read_queue.delete();
      read_active = 1'b0;
      for (int tag = 0; tag < NumTags; tag++) tag_busy[tag] = 1'b0;
    end
    if (!read_active && read_queue.size() > 0 && read_queue[0].earliest <= bc) begin
      read_active = 1'b1;
      read_tag_current = read_queue[0].tag;
      void'(read_queue.pop_front());
    end
    read_valid_applied[bc] = read_active;
    read_tag_applied[bc] = TagWidth'(read_tag_current);
    trig = trig_at.exists(bc) ? trig_at[bc] : '0;
    bcast <= '{
        ts: ts_of(bc),
        trig_valid: trig.valid,
        trig_ts: trig.label,
        trig_tag: trig.tag,
        trig_discard: trig.discard,
        read_valid: 1'b0,
        read_tag: '0,
        inject_samples: inject_at.exists(bc) ? inject_at[bc] : '0
    };
    cfg <= cfg_now;
    read_valid <= read_active;
    read_tag <= TagWidth'(read_tag_current);
    cfg_shift <= shift_at.exists(bc);
    cfg_chain_in <= chain_at.exists(bc) ? chain_at[bc] : '0;
    periph_rst <= periph_rst_at.exists(bc);
  endtask

  task automatic check_bc(int bc);
    bit exp_pend;
    bit exp_ready;
    bit do_grant;
    col_beat_t exp_beat;

    // Registered outputs carry the previous BC
    if (ref_out_valid) begin
      check(int'(report.hits_written) == ref_out_written, $sformatf(
            "hits_written %0d, expected %0d", report.hits_written, ref_out_written));
      check(int'(report.lost_staging) == ref_out_staging, $sformatf(
            "lost_staging %0d, expected %0d", report.lost_staging, ref_out_staging));
      check(int'(report.lost_buffer) == ref_out_buffer, $sformatf(
            "lost_buffer %0d, expected %0d", report.lost_buffer, ref_out_buffer));
      check(int'(report.lost_refused) == ref_out_refused, $sformatf(
            "lost_refused %0d, expected %0d", report.lost_refused, ref_out_refused));
      seen_refused += int'(report.lost_refused);
      check(int'(occupancy) == ref_out_occupancy, $sformatf(
            "occupancy %0d, expected %0d", occupancy, ref_out_occupancy));
      check(slot_rows_used() == ref_slots_used, $sformatf(
            "%0d slot rows in use, expected %0d", slot_rows_used(), ref_slots_used));
      check(hit_or == ref_out_hit_or, $sformatf("hit_or %b, expected %b", hit_or, ref_out_hit_or));
    end

    // Configuration outputs
    for (int column = 0; column < RegionPixelCols; column++) begin
      check(cfg_chain_out[column] == ref_chain[column][ChainBits-1], $sformatf(
            "chain %0d tail %b", column, cfg_chain_out[column]));
    end
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      logic [PixCfgBits-1:0] pixel_cfg = ref_pixel_cfg(pixel);
      check(pix_trim[pixel] == pixel_cfg[7:3] && pix_inj_en[pixel] == pixel_cfg[1], $sformatf(
            "pixel %0d trim %0d inj_en %b", pixel, pix_trim[pixel], pix_inj_en[pixel]));
    end

    // Read side
    ref_read(bc, exp_pend, exp_ready, exp_beat);
    check(pend == exp_pend, $sformatf(
          "pend %b, expected %b (tag %0d)", pend, exp_pend, read_tag_applied[bc]));
    check(ready == exp_ready, $sformatf(
          "ready %b, expected %b (tag %0d)", ready, exp_ready, read_tag_applied[bc]));
    if (ready && exp_ready) begin
      col_beat_t seen = beat;
      seen.last   = 1'b0;
      seen.empty  = 1'b0;
      seen.region = '0;
      check(seen == exp_beat, $sformatf("beat %h, expected %h", seen, exp_beat));
    end

    pend_applied[bc] = pend;
    ready_applied[bc] = ready;
    do_grant = read_active && pend && ready && !grant_block_at.exists(bc) &&
        ($urandom_range(0, 99) < grant_percent);
    grant <= do_grant;
    grant_applied[bc] = do_grant;
    if (do_grant) begin
      beats_checked++;
      beat_log.push_back(beat);
      beat_log_bc.push_back(bc);
    end

    // The segment ends a tag once the region no longer holds it
    if (read_active && !pend) begin
      read_active = 1'b0;
      tag_busy[read_tag_current] = 1'b0;
      tag_done_bc[read_tag_current] = bc;
    end
  endtask

  initial begin
    forever begin
      @(posedge clk_bx);
      bc_now = edge480 / PhasesPerBc;
      if (bc_now >= MaxBcs - 2) $fatal(1, "tb_pix_region: stimulus space exhausted");
      drive_bc(bc_now);
      @(negedge clk_bx);
      if ($test$plusargs("trace") && (dut.window_tot_rise != 0 || dut.tot_staging_edge != 0)) begin
        $display("trace BC %0d rise %h edge %h rst %b", bc_now, dut.window_tot_rise,
                 dut.tot_staging_edge, rst_bx_n);
      end
      if (rst_bx_n && !dut.region_gate_enable) begin
        gate_closed_bcs++;
      end
      if (bc_now == reset_assert_bc) begin
        grant <= 1'b0;
        ref_reset();
        model_in_reset = 1'b1;
      end else if (model_in_reset && bc_now < reset_release_bc) begin
        grant <= 1'b0;
      end else if (model_in_reset) begin
        grant <= 1'b0;
        grant_applied[bc_now] = 1'b0;
        ref_reset();
        ref_step(bc_now);
        model_in_reset = 1'b0;
      end else begin
        check_bc(bc_now);
        ref_step(bc_now);
      end
    end
  end

  // Discriminators, one sample ahead of each clk_480 edge
  always @(posedge clk_480) begin
    if (edge480 + 1 < MaxSamples && edge480 >= 0) begin
      pix_disc <= disc_at[edge480+1];
    end
  end

  // Matrix reset between clk_480 edges
  initial begin
    forever begin
      @(negedge clk_bx);
      if (bc_now == reset_assert_bc) begin
        #0.5;
        rst_bx_n = 1'b0;
      end
      if (bc_now == reset_release_bc) begin
        sample_blank_until = PhasesPerBc * bc_now + PhasesPerBc / 2 + 1;
        #0.5;
        rst_bx_n = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario helpers

  function automatic void note_event(int bc);
    if (bc > quiet_after_bc) quiet_after_bc = bc;
  endfunction

  function automatic void add_pulse(int pixel, int start, int length);
    if (start <= edge480 + 1) fail($sformatf("pulse at sample %0d is already sampled", start));
    note_event((start + length) / PhasesPerBc + RegionWindowDelay + 2);
    for (int sample = start; sample < start + length && sample < MaxSamples; sample ++) begin
      disc_at[sample][pixel] = 1'b1;
    end
  endfunction

  // First sample of window w at the current phase
  function automatic int window_sample(int window);
    return PhasesPerBc * window + int'(cfg_now.window_phase);
  endfunction

  // Windows from w whose last sample is high, for a pulse alone in its pixel
  function automatic int pulse_count(int window, int start, int length);
    int count = 0;
    while (1) begin
      int last_sample = window_sample(window + count) + PhasesPerBc - 1;
      if (last_sample < start || last_sample >= start + length) break;
      count++;
    end
    return count;
  endfunction

  function automatic void set_cfg_toa(int bc, int latency, int mode, int knee, int phase, bit toa);
    matrix_cfg_t value;
    value.latency = LatencyWidth'(latency);
    value.tot_mode = tot_mode_e'(mode);
    value.tot_knee = 4'(knee);
    value.toa_enable = toa;
    value.window_phase = PhaseWidth'(phase);
    cfg_change_at[bc] = value;
  endfunction

  function automatic void set_cfg(int bc, int latency, int mode, int knee, int phase);
    set_cfg_toa(bc, latency, mode, knee, phase, 1'b0);
  endfunction

  function automatic void trigger_at(int bc, int window, int tag, bit discard);
    if (bc <= bc_now) fail($sformatf("trigger for BC %0d scheduled too late", bc));
    note_event(bc + 1);
    trig_at[bc] = '{
        valid: 1'b1,
        label: ts_of(window + RegionWindowDelay),
        tag: TagWidth'(tag),
        discard: discard
    };
  endfunction

  function automatic void trigger_window(int window, int tag, bit discard);
    trigger_at(window + int'(cfg_now.latency) + TrigDelayK, window, tag, discard);
  endfunction

  function automatic void request_read(int tag, int earliest);
    note_event(earliest + 1);
    read_queue.push_back('{tag: tag, earliest: earliest});
  endfunction

  task automatic wait_bc(int bc);
    while (bc_now < bc) @(negedge clk_bx);
  endtask

  task automatic wait_bcs(int count);
    wait_bc(bc_now + count);
  endtask

  // Wait until reads are done and the region holds nothing
  task automatic wait_idle();
    int limit;
    wait_bc(quiet_after_bc);
    limit = bc_now + IdleTimeoutBcs;
    while (read_queue.size() > 0 || read_active || ref_entry.size() > 0
           || ref_row[0].valid || ref_row[1].valid || ref_row[2].valid) begin
      if (bc_now > limit) begin
        fail("region did not drain");
        return;
      end
      @(negedge clk_bx);
    end
    wait_bcs(2);
  endtask

  // Wait until every queued read has ended
  task automatic wait_reads();
    int limit = bc_now + IdleTimeoutBcs;
    while (read_queue.size() > 0 || read_active) begin
      if (bc_now > limit) begin
        fail("reads did not end");
        return;
      end
      @(negedge clk_bx);
    end
    wait_bcs(2);
  endtask

  // Beats logged for one tag since a mark
  function automatic void beats_of(int tag, int from, output col_beat_t beats[$]);
    beats.delete();
    for (int index = from; index < beat_log.size(); index++) begin
      if (int'(beat_log[index].tag) == tag) beats.push_back(beat_log[index]);
    end
  endfunction

  // Check the beats of one record against fields worked out from the stimulus: max(r, 1) beats
  // with indices 0 to r - 1, every beat with the hitmap and layout, the ToT fields in pixel order
  // and then the ToA fields, and zeros past the last field
  function automatic void check_record_beats(
      col_beat_t beats[$], int first, logic [RegionPixels-1:0] hitmap, int tots[RegionPixels],
      int toas[RegionPixels], slot_layout_t layout, string what);
    int hits = popcount(hitmap);
    int count = beats_of_entry(hits, layout);
    logic [EntrySlotsMax-1:0][TotWidth-1:0] fields = '0;
    int field = 0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      if (hitmap[pixel] && layout.tot) begin
        fields[field] = TotWidth'(tots[pixel]);
        field++;
      end
    end
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      if (hitmap[pixel] && layout.toa) begin
        fields[field] = TotWidth'(toas[pixel]);
        field++;
      end
    end
    for (int part = 0; part < count; part++) begin
      col_beat_t seen;
      if (first + part >= beats.size()) begin
        fail($sformatf("%s: beat %0d of %0d missing", what, part, count));
        return;
      end
      seen = beats[first+part];
      check(int'(seen.index) == part, $sformatf(
            "%s: beat %0d carries index %0d", what, part, seen.index));
      check(seen.layout == layout, $sformatf(
            "%s: beat %0d layout tot %b toa %b, expected tot %b toa %b",
            what,
            part,
            seen.layout.tot,
            seen.layout.toa,
            layout.tot,
            layout.toa
            ));
      check(seen.hitmap == hitmap, $sformatf(
            "%s: beat %0d hitmap %h, expected %h", what, part, seen.hitmap, hitmap));
      for (int slot = 0; slot < SlotsPerRow; slot++) begin
        int position = SlotsPerRow * part + slot;
        check(seen.slots[slot] == fields[position], $sformatf(
              "%s: beat %0d slot %0d holds %0d, expected %0d (field %0d of %0d)",
              what,
              part,
              slot,
              seen.slots[slot],
              fields[position],
              position,
              field
              ));
      end
    end
  endfunction

  // Check one delivered record of a tag with ToT and ToA from the stimulus
  function automatic void expect_entry(int tag, int from, logic [RegionPixels-1:0] hitmap,
                                       int tots[RegionPixels], int toas[RegionPixels],
                                       slot_layout_t layout, string what);
    col_beat_t beats[$];
    int count = beats_of_entry(popcount(hitmap), layout);
    beats_of(tag, from, beats);
    check(beats.size() == count, $sformatf(
          "%s: %0d beats for tag %0d, expected %0d", what, beats.size(), tag, count));
    if (beats.size() == 0) return;
    check_record_beats(beats, 0, hitmap, tots, toas, layout, what);
  endfunction

  // Check one delivered record stored without ToA
  function automatic void expect_record(int tag, int from, logic [RegionPixels-1:0] hitmap,
                                        int tots[RegionPixels], bit binary, string what);
    int toas[RegionPixels] = '{default: 0};
    expect_entry(tag, from, hitmap, tots, toas, '{tot: !binary, toa: 1'b0}, what);
  endfunction

  function automatic void expect_no_beats(int tag, int from, string what);
    col_beat_t beats[$];
    beats_of(tag, from, beats);
    check(beats.size() == 0, $sformatf("%s: %0d beats for tag %0d", what, beats.size(), tag));
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    tests_run++;
    $display("[tb_pix_region] BC %0d: %s", bc_now, name);
  endtask

  task automatic end_test();
    $display("[tb_pix_region] BC %0d: %s done, %0d errors so far", bc_now, test_name, errors);
  endtask

  // Shift 32 bits into every chain, head first
  task automatic chain_load(logic [RegionPixelCols-1:0][ChainBits-1:0] bits, int start);
    for (int step = 0; step < ChainBits; step++) begin
      shift_at[start+step] = 1'b1;
      for (int column = 0; column < RegionPixelCols; column++) begin
        chain_at[start+step][column] = bits[column][ChainBits-1-step];
      end
    end
    wait_bc(start + ChainBits + 2);
  endtask

  // Random pixel configuration, each pixel masked with probability 1/10
  function automatic logic [RegionPixelCols-1:0][ChainBits-1:0] random_chain_bits();
    logic [RegionPixelCols-1:0][ChainBits-1:0] bits = '0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      int column = pixel % RegionPixelCols;
      int row = pixel / RegionPixelCols;
      bits[column][row*PixCfgBits+:PixCfgBits] = PixCfgBits'($urandom_range(0, 255));
      bits[column][row*PixCfgBits] = ($urandom_range(0, 9) == 0);
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed scenarios

  // Chain load and readback on an idle region
  task automatic test_config_chain();
    logic [RegionPixelCols-1:0][ChainBits-1:0] bits;
    logic [RegionPixelCols-1:0][ChainBits-1:0] tails;
    int start;
    begin_test("configuration load and readback, region idle");
    wait_idle();
    wait_bcs(4);
    check(!dut.region_gate_enable, "region is not idle before the chain load");
    for (int column = 0; column < RegionPixelCols; column++) begin
      bits[column] = ChainBits'({$urandom(), $urandom()});
    end
    start = bc_now + 2;
    chain_load(bits, start);
    // First bit in ends in bit 7 of pixel row 3
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      int column = pixel % RegionPixelCols;
      int row = pixel / RegionPixelCols;
      logic [PixCfgBits-1:0] expected;
      for (int bit_index = 0; bit_index < PixCfgBits; bit_index++) begin
        expected[bit_index] = bits[column][row*PixCfgBits+bit_index];
      end
      check(pix_trim[pixel] == expected[7:3] && pix_inj_en[pixel] == expected[1], $sformatf(
            "pixel %0d loaded trim %0d inj %b", pixel, pix_trim[pixel], pix_inj_en[pixel]));
    end
    // Read back with recirculation
    // Shift every other BC, feeding each tail back to its head
    start = bc_now + 2;
    for (int step = 0; step < ChainBits; step++) begin
      wait_bc(start + 2 * step);
      for (int column = 0; column < RegionPixelCols; column++) begin
        tails[column][ChainBits-1-step] = cfg_chain_out[column];
      end
      shift_at[start+2*step+1] = 1'b1;
      chain_at[start+2*step+1] = cfg_chain_out;
    end
    wait_bcs(4);
    for (int column = 0; column < RegionPixelCols; column++) begin
      check(tails[column] == bits[column], $sformatf(
            "chain %0d read back %h, loaded %h", column, tails[column], bits[column]));
    end
    // Clear for the scenarios that follow
    chain_load('0, bc_now + 2);
    end_test();
  endtask

  // One pulse in an otherwise quiet region, triggered and read
  task automatic single_hit(int pixel, int window, int offset, int length, int tag, output int tot,
                            output int beat_mark);
    int start = window_sample(window) + offset;
    int mode = norm_mode(cfg_now.tot_mode);
    int knee = norm_knee(cfg_now.tot_knee);
    add_pulse(pixel, start, length);
    tot = tot_of(pulse_count(window, start, length), mode, knee);
    trigger_window(window, tag, 1'b0);
    request_read(tag, window + int'(cfg_now.latency) + TrigDelayK + ReadHoldMargin);
    beat_mark = beat_log.size();
  endtask

  task automatic test_tot_modes();
    int modes[6] = '{0, 1, 1, 1, 2, 3};
    int knees[6] = '{8, 1, 4, 15, 8, 0};
    begin_test("ToT in every mode");
    for (int index = 0; index < 6; index++) begin
      int mode = modes[index] == 3 ? ModeBinary : modes[index];
      int saturated = saturation(mode, norm_knee(4'(knees[index])));
      int window;
      int marks[RegionPixels];
      int tots[RegionPixels][RegionPixels];
      int lengths[RegionPixels];
      set_cfg(bc_now + 2, 16, modes[index], knees[index], 5);
      wait_bcs(3);
      window = bc_now + 4;
      // Lengths from a short blip to past saturation, one pixel at a time
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        int tot;
        lengths[pixel] = (pixel == 0) ? 3 : ((pixel * (saturated + 3) * PhasesPerBc) / 15);
        single_hit(pixel, window, 2, lengths[pixel], pixel, tot, marks[pixel]);
        tots[pixel] = '{default: 0};
        tots[pixel][pixel] = tot;
        window += lengths[pixel] / PhasesPerBc + 2;
      end
      wait_idle();
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        expect_record(pixel, marks[pixel], RegionPixels'(1) << pixel, tots[pixel],
                      mode == ModeBinary, $sformatf(
                      "mode %0d knee %0d length %0d", modes[index], knees[index], lengths[pixel]));
      end
    end
    end_test();
  endtask

  // Trigger arriving around the BC in which a long row leaves staging
  task automatic test_staging_match();
    int modes[3] = '{ModeLinear, ModeDual, ModeBinary};
    begin_test("trigger while the row is in staging or leaving it");
    for (int mode_index = 0; mode_index < 3; mode_index++) begin
      int mode = modes[mode_index];
      int knee = 3;
      int saturated = saturation(mode, knee);
      for (int offset = -3; offset <= 3; offset++) begin
        for (int discard = 0; discard < 2; discard++) begin
          int window;
          int end_window;
          int retire_bc;
          int latency;
          int mark;
          int staying = match_staying;
          int leaving = match_leaving;
          int entry = match_entry;
          int refused = total_refused;
          int tots[RegionPixels] = '{default: 0};
          logic [RegionPixels-1:0] hitmap = 16'h0421;
          // The pulse saturates, so the row leaves four BCs after its last window
          end_window = saturated - 1;
          retire_bc = end_window + RegionWindowDelay + 1;
          latency = retire_bc + offset - TrigDelayK;
          if (latency < 0) latency = 0;
          set_cfg(bc_now + 2, latency, mode, knee, 7);
          wait_bcs(4);
          window = bc_now + 4;
          for (int pixel = 0; pixel < RegionPixels; pixel++) begin
            if (hitmap[pixel]) begin
              add_pulse(pixel, window_sample(window), (saturated + 2) * PhasesPerBc);
              tots[pixel] = tot_of(saturated, mode, knee);
            end
          end
          trigger_window(window, 20 + offset, discard[0]);
          mark = beat_log.size();
          if (discard == 0) begin
            request_read(20 + offset, window + latency + TrigDelayK + ReadHoldMargin);
          end
          wait_idle();
          check(match_staying + match_leaving + match_entry - staying - leaving - entry == 1,
                $sformatf(
                "mode %0d offset %0d: trigger matched %0d times",
                mode,
                offset,
                match_staying + match_leaving + match_entry - staying - leaving - entry
                ));
          if (latency + TrigDelayK < retire_bc) begin
            check(match_staying > staying, $sformatf(
                  "mode %0d offset %0d: not matched in staging", mode, offset));
          end
          if (latency + TrigDelayK == retire_bc) begin
            check(match_leaving > leaving, $sformatf(
                  "mode %0d offset %0d: not matched leaving", mode, offset));
          end
          if (discard == 0) begin
            expect_record(20 + offset, mark, hitmap, tots, mode == ModeBinary, $sformatf(
                          "mode %0d trigger offset %0d", mode, offset));
          end else begin
            check(total_refused - refused == popcount(hitmap), $sformatf(
                  "mode %0d offset %0d: %0d refused", mode, offset, total_refused - refused));
          end
        end
      end
    end
    end_test();
  endtask

  // Trigger window one BC around the saturation count of each mode
  task automatic test_window_at_saturation();
    int modes[3] = '{ModeLinear, ModeDual, ModeBinary};
    begin_test("L + K at S - 1, S and S + 1");
    for (int mode_index = 0; mode_index < 3; mode_index++) begin
      int mode = modes[mode_index];
      int knee = 2;
      int saturated = saturation(mode, knee);
      for (int offset = -1; offset <= 1; offset++) begin
        int latency = saturated + offset - TrigDelayK;
        int window;
        int mark;
        int tots[RegionPixels] = '{default: 0};
        logic [RegionPixels-1:0] hitmap = 16'h8001;
        if (latency < 0) begin
          $display("[tb_pix_region] mode %0d: L + K = %0d is below K, run at L = 0", mode,
                   saturated + offset);
          latency = 0;
        end
        set_cfg(bc_now + 2, latency, mode, knee, 0);
        wait_bcs(4);
        window = bc_now + 4;
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (hitmap[pixel]) begin
            add_pulse(pixel, window_sample(window) + 1, (saturated + 3) * PhasesPerBc);
            tots[pixel] = tot_of(saturated, mode, knee);
          end
        end
        trigger_window(window, 40 + mode_index * 3 + offset + 1, 1'b0);
        request_read(40 + mode_index * 3 + offset + 1, window + latency + TrigDelayK + 2);
        mark = beat_log.size();
        wait_idle();
        expect_record(40 + mode_index * 3 + offset + 1, mark, hitmap, tots, mode == ModeBinary,
                      $sformatf("mode %0d L + K = S + %0d", mode, offset));
      end
    end
    end_test();
  endtask

  // ToT mode writes with rows in staging
  task automatic test_mode_writes();
    int from_modes[6] = '{ModeDual, ModeBinary, ModeLinear, ModeDual, ModeBinary, ModeLinear};
    int to_modes  [6] = '{ModeBinary, ModeDual, ModeDual, ModeLinear, ModeLinear, ModeBinary};
    begin_test("ToT mode writes with rows in staging");
    for (int index = 0; index < 6; index++) begin
      int first_window;
      int second_window;
      int marks[2];
      int tots_first[RegionPixels] = '{default: 0};
      int tots_second[RegionPixels] = '{default: 0};
      int first_mode = from_modes[index];
      int second_mode = to_modes[index];
      int knee = 5;
      set_cfg(bc_now + 2, 40, first_mode, knee, 3);
      wait_bcs(4);
      first_window = bc_now + 4;
      // Long pulse in the old mode, then a write while its row is in staging
      add_pulse(2, window_sample(first_window), 20 * PhasesPerBc + 4);
      add_pulse(9, window_sample(first_window) + 6, 2 * PhasesPerBc);
      tots_first[2] = tot_of(
          pulse_count(
              first_window, window_sample(first_window), 20 * PhasesPerBc + 4
          ),
          first_mode,
          knee
      );
      tots_first[9] = tot_of(
          pulse_count(
              first_window, window_sample(first_window) + 6, 2 * PhasesPerBc
          ),
          first_mode,
          knee
      );
      set_cfg(first_window + RegionWindowDelay + 1, 40, second_mode, knee, 3);
      second_window = first_window + 3;
      add_pulse(5, window_sample(second_window) + 1, 30 * PhasesPerBc);
      tots_second[5] = tot_of(
          pulse_count(
              second_window, window_sample(second_window) + 1, 30 * PhasesPerBc
          ),
          second_mode,
          knee
      );
      trigger_at(first_window + 40 + TrigDelayK, first_window, 50, 1'b0);
      trigger_at(second_window + 40 + TrigDelayK, second_window, 51, 1'b0);
      request_read(50, first_window + 40 + TrigDelayK + 2);
      request_read(51, second_window + 40 + TrigDelayK + 2);
      marks[0] = beat_log.size();
      marks[1] = beat_log.size();
      wait_idle();
      expect_record(50, marks[0], 16'h0204, tots_first, first_mode == ModeBinary, $sformatf(
                    "row before write %0d -> %0d", first_mode, second_mode));
      expect_record(51, marks[1], 16'h0020, tots_second, second_mode == ModeBinary, $sformatf(
                    "row after write %0d -> %0d", first_mode, second_mode));
    end
    end_test();
  endtask

  // All sixteen pixels while one long ToT is still being measured
  task automatic test_all_pixels();
    int window;
    int mark;
    int edges_before = total_edges;
    int tots_first[RegionPixels] = '{default: 0};
    int tots_second[RegionPixels] = '{default: 0};
    int tots_third[RegionPixels] = '{default: 0};
    begin_test("all 16 pixels hit while a long ToT overlaps");
    set_cfg(bc_now + 2, 100, ModeDual, 2, 4);
    wait_bcs(4);
    window = bc_now + 4;
    // Pixel 6 starts a long pulse and dips inside window + 3
    add_pulse(6, window_sample(window) + 3, 3 * PhasesPerBc + 2);
    add_pulse(6, window_sample(window + 3) + 8, 30 * PhasesPerBc);
    tots_first[6] = tot_of(
        3 + pulse_count(window + 3, window_sample(window + 3) + 8, 30 * PhasesPerBc), ModeDual, 2);
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      if (pixel != 6) begin
        add_pulse(pixel, window_sample(window + 3) + pixel % 12, 5 * PhasesPerBc);
        tots_second[pixel] = tot_of(
            pulse_count(
                window + 3, window_sample(window + 3) + pixel % 12, 5 * PhasesPerBc
            ),
            ModeDual,
            2
        );
      end
    end
    // All sixteen again once pixel 6 has fallen
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      add_pulse(pixel, window_sample(window + 40) + 11, PhasesPerBc + 1);
      tots_third[pixel] = tot_of(
          pulse_count(window + 40, window_sample(window + 40) + 11, PhasesPerBc + 1), ModeDual, 2);
    end
    trigger_at(window + 100 + TrigDelayK, window, 1, 1'b0);
    trigger_at(window + 103 + TrigDelayK, window + 3, 2, 1'b0);
    trigger_at(window + 140 + TrigDelayK, window + 40, 3, 1'b0);
    request_read(1, window + 100 + TrigDelayK + 2);
    request_read(2, window + 103 + TrigDelayK + 2);
    request_read(3, window + 140 + TrigDelayK + 2);
    mark = beat_log.size();
    wait_idle();
    expect_record(1, mark, 16'h0040, tots_first, 1'b0, "long ToT");
    expect_record(2, mark, 16'hffbf, tots_second, 1'b0, "fifteen under a long ToT");
    expect_record(3, mark, 16'hffff, tots_third, 1'b0, "all sixteen");
    check(total_edges - edges_before == 32, $sformatf(
          "%0d leading edges, expected 32", total_edges - edges_before));
    end_test();
  endtask

  // Lone hit after idle at every phase
  task automatic test_idle_phases();
    begin_test("lone hit in an idle region at each phase");
    for (int phase = 0; phase < PhasesPerBc; phase++) begin
      int window;
      int tot;
      int mark;
      int tots[RegionPixels] = '{default: 0};
      int pixel = $urandom_range(0, RegionPixels - 1);
      int closed_before;
      set_cfg(bc_now + 2, 16, ModeLinear, 8, phase);
      wait_idle();
      wait_bcs(6);
      closed_before = gate_closed_bcs;
      window = bc_now + 3;
      // Rise on the first, a middle or the last sample of the window
      single_hit(pixel, window, (phase * 5) % PhasesPerBc, 2 * PhasesPerBc, 10 + phase, tot, mark);
      tots[pixel] = tot;
      wait_bc(window + RegionWindowDelay);
      check(gate_closed_bcs > closed_before, $sformatf(
            "phase %0d: clock was not gated before the hit", phase));
      wait_idle();
      expect_record(10 + phase, mark, RegionPixels'(1) << pixel, tots, 1'b0, $sformatf(
                    "phase %0d", phase));
    end
    end_test();
  endtask

  // Three long rows, then edges with no row
  task automatic test_staging_full();
    int window;
    int staging_before = total_staging;
    int written_before = total_written;
    begin_test("full staging");
    set_cfg(bc_now + 2, 200, ModeDual, 1, 2);
    wait_bcs(4);
    window = bc_now + 4;
    add_pulse(0, window_sample(window), 30 * PhasesPerBc);
    add_pulse(1, window_sample(window + 1), 30 * PhasesPerBc);
    add_pulse(2, window_sample(window + 2), 10 * PhasesPerBc);
    for (int pixel = 3; pixel < 7; pixel++) begin
      add_pulse(pixel, window_sample(window + 5) + pixel, 4);
    end
    // Row of window + 2 ends in window + 12 and leaves in the BC that allocates these edges
    add_pulse(8, window_sample(window + 13) + 1, 3);
    add_pulse(9, window_sample(window + 13) + 1, 3);
    wait_idle();
    check(total_staging - staging_before == 4, $sformatf(
          "STAGING_FULL %0d, expected 4", total_staging - staging_before));
    check(total_written - written_before == 5, $sformatf(
          "%0d hits written, expected 5", total_written - written_before));
    end_test();
  endtask

  // Fill the entries, then the slot rows
  task automatic test_buffer_full();
    int window;
    int buffer_before;
    int written_before;
    int drain_window;
    begin_test("full latency buffer");
    set_cfg(bc_now + 2, 600, ModeLinear, 8, 6);
    wait_bcs(4);
    window = bc_now + 4;
    buffer_before = total_buffer;
    written_before = total_written;
    // One-hit rows: 24 fit, the 25th and 26th are dropped
    for (int row = 0; row < NumEntries + 2; row++) begin
      add_pulse(row % RegionPixels, window_sample(window + 3 * row) + 2, 6);
    end
    wait_bc(window + 3 * (NumEntries + 2) + 8);
    check(total_buffer - buffer_before == 2, $sformatf(
          "BUFFER_FULL %0d, expected 2", total_buffer - buffer_before));
    check(occupancy == OccupancyWidth'(NumEntries), $sformatf("occupancy %0d", occupancy));
    // Free the buffer and fill the slot rows with nine-hit rows
    periph_rst_at[bc_now+2] = 1'b1;
    wait_bcs(6);
    check(occupancy == 0, $sformatf("occupancy %0d after the periphery reset", occupancy));
    window = bc_now + 4;
    buffer_before = total_buffer;
    written_before = total_written;
    // Leave one slot row free, so the next nine-hit row is dropped and a one-hit row fits
    begin
      int hits[$];
      for (int row = 0; row < NumSlotRows / 2 - 1; row++) hits.push_back(9);
      hits.push_back(1);
      hits.push_back(9);
      hits.push_back(1);
      hits.push_back(9);
      foreach (hits[row]) begin
        for (int pixel = 0; pixel < hits[row]; pixel++) begin
          add_pulse(pixel, window_sample(window + 3 * row) + 1, 4);
        end
      end
      // A binary row needs no slot row
      set_cfg(window + 3 * hits.size() + 3, 600, ModeBinary, 8, 6);
      add_pulse(12, window_sample(window + 3 * hits.size() + 2) + 1, 4);
      wait_bc(window + 3 * (hits.size() + 1) + 8);
      check(total_buffer - buffer_before == 18, $sformatf(
            "BUFFER_FULL %0d, expected 18", total_buffer - buffer_before));
      check(total_written - written_before == 9 * (NumSlotRows / 2 - 1) + 3, $sformatf(
            "%0d written", total_written - written_before));
    end
    // Free one entry by a read in the BC a new row leaves: the row is still dropped
    periph_rst_at[bc_now+2] = 1'b1;
    set_cfg(bc_now + 2, 600, ModeLinear, 8, 6);
    wait_bcs(6);
    window = bc_now + 4;
    for (int row = 0; row < NumEntries; row++) begin
      add_pulse(row % RegionPixels, window_sample(window + 2 * row) + 2, 6);
    end
    trigger_at(window + 60, window, 33, 1'b0);
    drain_window = window + 64;
    request_read(33, window + 62);
    for (int bc = window + 62; bc < drain_window + RegionWindowDelay + 1; bc++) begin
      grant_block_at[bc] = 1'b1;
    end
    add_pulse(3, window_sample(drain_window) + 2, 6);
    buffer_before = total_buffer;
    wait_bc(drain_window + 10);
    check(total_buffer - buffer_before == 1, $sformatf(
          "BUFFER_FULL %0d at a same-BC free", total_buffer - buffer_before));
    check(grant_applied[drain_window+RegionWindowDelay+1], "grant not in the BC the row left");
    periph_rst_at[bc_now+2] = 1'b1;
    wait_bcs(6);
    end_test();
  endtask

  // Refused triggers on an entry and on a row in staging
  task automatic test_refused();
    int window;
    int refused_before = total_refused;
    begin_test("discard trigger");
    set_cfg(bc_now + 2, 20, ModeDual, 1, 9);
    wait_bcs(4);
    window = bc_now + 4;
    for (int pixel = 0; pixel < 5; pixel++) add_pulse(pixel, window_sample(window) + 3, 8);
    add_pulse(7, window_sample(window + 2), 50 * PhasesPerBc);
    add_pulse(8, window_sample(window + 2) + 2, 3);
    trigger_window(window, 5, 1'b1);
    trigger_window(window + 2, 6, 1'b1);
    wait_bc(window + 20 + TrigDelayK + 2);
    check(total_refused - refused_before == 5, $sformatf(
          "TAG_REFUSED %0d from the entry", total_refused - refused_before));
    wait_idle();
    check(total_refused - refused_before == 7, $sformatf(
          "TAG_REFUSED %0d in total, expected 7", total_refused - refused_before));
    end_test();
  endtask

  // Expiry exactly one BC after the trigger window
  task automatic test_expiry_edge();
    int latencies[2] = '{1023, 16};
    begin_test("expiry at the trigger window edge");
    for (int index = 0; index < 2; index++) begin
      int latency = latencies[index];
      int window;
      int mark;
      int expire_bc;
      int tots[RegionPixels] = '{default: 0};
      set_cfg(bc_now + 2, latency, ModeLinear, 8, 11);
      wait_bcs(4);
      // Label the late window a few BCs before the timestamp wraps
      window = bc_now + 4;
      while (int'(ts_of(window + 1 + RegionWindowDelay)) != TsModulus - 3) window++;
      add_pulse(4, window_sample(window) + 11, 20);
      add_pulse(5, window_sample(window + 1) + 11, 20);
      tots[4] = tot_of(pulse_count(window, window_sample(window) + 11, 20), ModeLinear, 8);
      // Window w matched on its last BC, window w + 1 left to expire
      trigger_window(window, 60, 1'b0);
      request_read(60, window + latency + TrigDelayK + 10);
      mark = beat_log.size();
      expire_bc = window + 1 + latency + TrigDelayK + 1;
      wait_bc(expire_bc);
      check(int'(occupancy) == 2, $sformatf(
            "L = %0d: occupancy %0d in the last BC", latency, occupancy));
      wait_bc(expire_bc + 1);
      check(int'(occupancy) == 1, $sformatf(
            "L = %0d: occupancy %0d after expiry", latency, occupancy));
      trigger_at(bc_now + 2, window + 1, 61, 1'b0);
      request_read(61, bc_now + 4);
      wait_idle();
      expect_record(60, mark, 16'h0010, tots, 1'b0, $sformatf("L = %0d at the edge", latency));
      expect_no_beats(61, mark, $sformatf("L = %0d after expiry", latency));
    end
    // An untriggered row still in staging past its window leaves without an entry
    begin
      int window;
      int written = total_written;
      int expired = total_expired;
      set_cfg(bc_now + 2, 16, ModeDual, 1, 2);
      wait_bcs(4);
      window = bc_now + 4;
      add_pulse(7, window_sample(window) + 1, 40 * PhasesPerBc);
      wait_idle();
      check(total_written == written && total_expired == expired + 1, $sformatf(
            "row expired in staging: %0d written, %0d expired",
            total_written - written,
            total_expired - expired
            ));
    end
    // A trigger in the first BC past the window still matches, since matching comes first
    begin
      int window;
      int mark;
      int tots[RegionPixels] = '{default: 0};
      set_cfg(bc_now + 2, 16, ModeDual, 1, 2);
      wait_bcs(4);
      window = bc_now + 4;
      add_pulse(1, window_sample(window) + 4, 6);
      add_pulse(2, window_sample(window + 1), 40 * PhasesPerBc);
      tots[1] = tot_of(pulse_count(window, window_sample(window) + 4, 6), ModeDual, 1);
      trigger_at(window + 16 + TrigDelayK + 1, window, 62, 1'b0);
      trigger_at(window + 1 + 16 + TrigDelayK + 1, window + 1, 63, 1'b0);
      request_read(62, window + 16 + TrigDelayK + 4);
      request_read(63, window + 1 + 16 + TrigDelayK + 4);
      mark = beat_log.size();
      wait_idle();
      expect_record(62, mark, 16'h0002, tots, 1'b0, "entry triggered one BC late");
      tots[1] = 0;
      tots[2] =
          tot_of(pulse_count(window + 1, window_sample(window + 1), 40 * PhasesPerBc), ModeDual, 1);
      expect_record(63, mark, 16'h0004, tots, 1'b0, "row triggered one BC late");
    end
    end_test();
  endtask

  // Reads of one and two beats, slow grants, and pend across the move to the buffer
  task automatic test_read_drain();
    int window;
    int mark;
    int pend_bcs;
    int tots_one [RegionPixels] = '{default: 0};
    int tots_two [RegionPixels] = '{default: 0};
    begin_test("read drain and pend across staging");
    set_cfg(bc_now + 2, 16, ModeDual, 2, 1);
    grant_percent = 30;
    wait_bcs(4);
    window = bc_now + 4;
    for (int pixel = 0; pixel < 3; pixel++) begin
      add_pulse(pixel, window_sample(window) + pixel, PhasesPerBc + 2);
      tots_one[pixel] =
          tot_of(pulse_count(window, window_sample(window) + pixel, PhasesPerBc + 2), ModeDual, 2);
    end
    // Eleven hits, one of them long enough to stay in staging past the read
    for (int pixel = 4; pixel < 15; pixel++) begin
      int length = (pixel == 9) ? 45 * PhasesPerBc : 2 * PhasesPerBc;
      add_pulse(pixel, window_sample(window + 1) + 3, length);
      tots_two[pixel] =
          tot_of(pulse_count(window + 1, window_sample(window + 1) + 3, length), ModeDual, 2);
    end
    trigger_window(window, 7, 1'b0);
    trigger_window(window + 1, 8, 1'b0);
    request_read(8, window + 1 + 16 + TrigDelayK + 2);
    request_read(7, window + 1 + 16 + TrigDelayK + 2);
    mark = beat_log.size();
    wait_idle();
    // Pend stays up from the read until the last beat, ready only once the row has left
    pend_bcs = 0;
    begin
      int first_bc = window + 1 + 16 + TrigDelayK + 2;
      int last_bc = first_bc;
      for (int bc = first_bc; bc < bc_now; bc++) begin
        if (read_valid_applied[bc] && int'(read_tag_applied[bc]) == 8 && grant_applied[bc]) begin
          last_bc = bc;
        end
      end
      for (int bc = first_bc; bc <= last_bc; bc++) begin
        check(read_valid_applied[bc] && int'(read_tag_applied[bc]) == 8 && pend_applied[bc],
              $sformatf("tag 8 not pending in BC %0d", bc));
        if (!ready_applied[bc]) pend_bcs++;
      end
    end
    check(pend_bcs > 10, $sformatf("tag 8 waited on staging only %0d BCs", pend_bcs));
    grant_percent = 100;
    expect_record(7, mark, 16'h0007, tots_one, 1'b0, "one beat");
    expect_record(8, mark, 16'h7ff0, tots_two, 1'b0, "two beats");
    end_test();
  endtask

  // Periphery reset with rows and entries held, then a hit right after it
  task automatic test_periph_reset();
    int window;
    int mark;
    int tots[RegionPixels] = '{default: 0};
    begin_test("periphery reset frees everything");
    set_cfg(bc_now + 2, 300, ModeDual, 1, 8);
    wait_bcs(4);
    window = bc_now + 4;
    for (int row = 0; row < 10; row++) add_pulse(row, window_sample(window + row) + 2, 5);
    add_pulse(12, window_sample(window + 11), 40 * PhasesPerBc);
    trigger_at(window + 14, window, 9, 1'b0);
    for (int bc = window + 16; bc < window + 19; bc++) periph_rst_at[bc] = 1'b1;
    // First window handled after the reset; the long pulse on pixel 12 is seen rising again
    add_pulse(3, window_sample(window + 16), 20);
    tots[3] = tot_of(pulse_count(window + 16, window_sample(window + 16), 20), ModeDual, 1);
    tots[12] =
        tot_of(pulse_count(window + 16, window_sample(window + 11), 40 * PhasesPerBc), ModeDual, 1);
    trigger_window(window + 16, 11, 1'b0);
    wait_bc(window + 16);
    check(dut.staging_region_busy && occupancy != 0, "nothing held when the reset started");
    wait_bc(window + 19);
    check(occupancy == 0, $sformatf("occupancy %0d after the periphery reset", occupancy));
    check(!dut.staging_region_busy, "staging rows held after the periphery reset");
    // The reset cleared the segment, so queue the read now
    request_read(11, window + 16 + 300 + TrigDelayK + ReadHoldMargin);
    mark = beat_log.size();
    wait_idle();
    expect_record(11, mark, 16'h1008, tots, 1'b0, "hit right after the periphery reset");
    end_test();
  endtask

  // Matrix reset in traffic, then a hit, trigger and read right after it
  task automatic test_matrix_reset();
    int window;
    int mark;
    int tot;
    int tots[RegionPixels] = '{default: 0};
    begin_test("matrix reset in traffic");
    set_cfg(bc_now + 2, 50, ModeLinear, 8, 10);
    wait_bcs(4);
    window = bc_now + 4;
    for (int row = 0; row < 8; row++) add_pulse(row, window_sample(window + row) + 4, 30);
    trigger_window(window + 1, 12, 1'b0);
    request_read(12, window + 1 + 50 + TrigDelayK + 2);
    reset_assert_bc  = window + 30;
    reset_release_bc = window + 34;
    // Pulse on the first sample taken after the reset
    begin
      int start = PhasesPerBc * reset_release_bc + PhasesPerBc / 2 + 1;
      int hit_window = (start - int'(cfg_now.window_phase)) / PhasesPerBc;
      single_hit(6, hit_window, start - window_sample(hit_window), 30, 13, tot, mark);
    end
    tots[6] = tot;
    wait_bc(reset_release_bc + 1);
    check(occupancy == 0, "occupancy after the matrix reset");
    check(sample_blank_until == PhasesPerBc * reset_release_bc + PhasesPerBc / 2 + 1,
          "reset released at another sample");
    wait_idle();
    expect_record(13, mark, 16'h0040, tots, 1'b0, "hit right after the matrix reset");
    end_test();
  endtask

  // Injection, masks and hit-OR through the configuration
  task automatic test_inject_mask();
    logic [RegionPixelCols-1:0][ChainBits-1:0] bits;
    int window;
    begin_test("injection, masks and hit-OR");
    bits = '0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      int column = pixel % RegionPixelCols;
      int row = pixel / RegionPixelCols;
      bits[column][row*PixCfgBits+0] = (pixel == 5);
      bits[column][row*PixCfgBits+1] = (pixel % 3 == 0);
      bits[column][row*PixCfgBits+2] = (pixel % 2 == 1);
    end
    chain_load(bits, bc_now + 2);
    for (int phase_index = 0; phase_index < 3; phase_index++) begin
      int phase = (phase_index == 0) ? 0 : ((phase_index == 1) ? 4 : 11);
      int mark;
      int tots[RegionPixels] = '{default: 0};
      set_cfg(bc_now + 2, 30, ModeLinear, 8, phase);
      wait_bcs(4);
      // One injected sample at the start of two consecutive BCs: two hits of ToT 0
      window = bc_now + 4;
      inject_at[window+InjectSampleLag] = 12'h001;
      inject_at[window+1+InjectSampleLag] = 12'h001;
      if (phase == 0) begin
        trigger_window(window, 28, 1'b0);
        trigger_window(window + 1, 29, 1'b0);
        request_read(28, window + 30 + TrigDelayK + 2);
        request_read(29, window + 31 + TrigDelayK + 2);
        mark = beat_log.size();
        wait_idle();
        expect_record(28, mark, 16'h9249, tots, 1'b0, "first injected sample");
        expect_record(29, mark, 16'h9249, tots, 1'b0, "second injected sample");
      end
      // Patterns across BC boundaries, with pulses and reads
      for (int round = 0; round < 40; round++) begin
        window = bc_now + 4;
        case (round % 4)
          0: inject_at[window+InjectSampleLag] = 12'h800;
          1: inject_at[window+InjectSampleLag] = 12'h001;
          default: inject_at[window+InjectSampleLag] = PhasesPerBc'($urandom_range(1, 4095));
        endcase
        if (round % 4 == 0) inject_at[window+1+InjectSampleLag] = 12'h001;
        add_pulse(round % RegionPixels, window_sample(window) + round % 7, 3 + round);
        if (round % 5 == 0) trigger_window(window, 30 + round % 10, 1'b0);
        if (round % 5 == 0) request_read(30 + round % 10, window + 30 + TrigDelayK + 2);
        wait_bcs(2 + round % 3);
      end
      wait_idle();
    end
    chain_load('0, bc_now + 2);
    end_test();
  endtask

  // Configuration shifts during hits
  task automatic test_shift_masking();
    begin_test("pixels masked while the chains shift");
    set_cfg(bc_now + 2, 25, ModeLinear, 8, 6);
    wait_bcs(4);
    for (int round = 0; round < 30; round++) begin
      int window = bc_now + 4;
      add_pulse(round % RegionPixels, window_sample(window) + round % 12, 5 + 7 * round);
      add_pulse((round + 5) % RegionPixels, window_sample(window + 1), 14);
      if (round % 3 == 0) begin
        shift_at[window+RegionWindowDelay] = 1'b1;
        chain_at[window+RegionWindowDelay] = '0;
      end
      if (round % 4 == 1) shift_at[window+RegionWindowDelay+1] = 1'b1;
      trigger_window(window, 45 + round % 4, 1'b0);
      request_read(45 + round % 4, window + 25 + TrigDelayK + 2);
      wait_bcs(5);
    end
    wait_idle();
    end_test();
  endtask

  // Random pulses, triggers and reads, compared BC by BC with the reference
  task automatic test_random(int seed);
    int mode = $urandom_range(0, 3);
    int knee = $urandom_range(0, 15);
    int latency = ($urandom_range(0, 2) == 0) ? $urandom_range(16, 40) : $urandom_range(16, 260);
    int phase = $urandom_range(0, 11);
    int end_bc;
    begin_test($sformatf("random traffic, seed %0d", seed));
    chain_load(random_chain_bits(), bc_now + 2);
    set_cfg(bc_now + 2, latency, mode, knee, phase);
    $display("[tb_pix_region] mode %0d knee %0d latency %0d phase %0d", mode, knee, latency, phase);
    wait_bcs(4);
    random_hit_percent = $urandom_range(5, 40);
    random_trig_percent = $urandom_range(5, 60);
    random_discard_percent = $urandom_range(0, 15);
    random_long_percent = $urandom_range(0, 30);
    random_inject_percent = $urandom_range(0, 20);
    grant_percent = $urandom_range(30, 100);
    random_on = 1'b1;
    end_bc = bc_now + RandomBcs;
    while (bc_now < end_bc) begin
      if ($urandom_range(0, 2999) == 0) begin
        int length = $urandom_range(1, 4);
        for (int bc = bc_now + 2; bc < bc_now + 2 + length; bc++) periph_rst_at[bc] = 1'b1;
      end
      if ($urandom_range(0, 1999) == 0) begin
        shift_at[bc_now+2] = 1'b1;
        chain_at[bc_now+2] = RegionPixelCols'($urandom_range(0, 15));
      end
      if ((bc_now % 5000) == 0) begin
        $display(
            "[tb_pix_region] BC %0d: %0d beats, %0d written, %0d staging, %0d buffer, %0d refused",
            bc_now, beats_checked, total_written, total_staging, total_buffer, total_refused);
      end
      @(negedge clk_bx);
    end
    random_on = 1'b0;
    wait_bcs(latency + TrigDelayK + 80);
    grant_percent = 100;
    wait_idle();
    end_test();
  endtask


  // ---------------------------------------------------------------------------
  // Streaming: one trigger in every BC, one tag for every window of a frame

  typedef struct {
    int                      window;
    logic [RegionPixels-1:0] hitmap;
    int                      offset;
    int                      length;
    int                      tots[RegionPixels];
    int                      toas[RegionPixels];
    slot_layout_t            layout;
  } stream_hit_t;

  stream_hit_t stream_hits      [           $];
  int          stream_pixel_free[RegionPixels];

  // Pick pixels whose last pulse ended low before the window, so that each makes a new edge
  function automatic logic [RegionPixels-1:0] random_hitmap(int window, int pixels);
    logic [RegionPixels-1:0] hitmap = '0;
    logic [RegionPixels-1:0] free = '0;
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      free[pixel] = (stream_pixel_free[pixel] < window_sample(window) - 1);
    end
    if (pixels > popcount(free)) pixels = popcount(free);
    while (popcount(
        hitmap
    ) < pixels) begin
      int pixel = $urandom_range(0, RegionPixels - 1);
      if (free[pixel]) hitmap[pixel] = 1'b1;
    end
    return hitmap;
  endfunction

  // Plan the pulses of one window; each pixel gets the same pulse
  function automatic void stream_hit(int window, logic [RegionPixels-1:0] hitmap, int offset,
                                     int length);
    stream_hit_t hit;
    int start = window_sample(window) + offset;
    int count = pulse_count(window, start, length);
    if (hitmap == '0) return;
    hit.window = window;
    hit.hitmap = hitmap;
    hit.offset = offset;
    hit.length = length;
    hit.layout = '{tot: (norm_mode(cfg_now.tot_mode) != ModeBinary), toa: cfg_now.toa_enable};
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      hit.tots[pixel] = 0;
      hit.toas[pixel] = offset;
      if (hitmap[pixel]) begin
        add_pulse(pixel, start, length);
        stream_pixel_free[pixel] = start + length;
        hit.tots[pixel] = tot_of(count, norm_mode(cfg_now.tot_mode), norm_knee(cfg_now.tot_knee));
      end
    end
    stream_hits.push_back(hit);
  endfunction

  // Plan a row of one window with its own place and length for each pixel, under the ToT mode,
  // knee and ToA enable that the row will take
  function automatic void stream_row(int window, logic [RegionPixels-1:0] hitmap, int length_max,
                                     int mode, int knee, bit toa);
    stream_hit_t hit;
    if (hitmap == '0) return;
    hit.window = window;
    hit.hitmap = hitmap;
    hit.offset = -1;
    hit.length = length_max;
    hit.layout = '{tot: (mode != ModeBinary), toa: toa};
    plan_row(window, hitmap, length_max, mode, knee, hit.tots, hit.toas);
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      if (hitmap[pixel])
        stream_pixel_free[pixel] = window_sample(window) + PhasesPerBc + length_max;
    end
    stream_hits.push_back(hit);
  endfunction

  // Trigger every window of a frame with its tag, and read the tag after the last window
  function automatic void stream_frame(int first, int frame_length, int tag, bit discard);
    for (int window = first; window < first + frame_length; window++) begin
      trigger_window(window, tag, discard);
    end
    if (!discard) begin
      request_read(tag,
                   first + frame_length - 1 + int'(cfg_now.latency) + TrigDelayK + ReadHoldMargin);
    end
  endfunction

  // Hits planned for the windows of one frame, in window order
  function automatic void frame_hits(int first, int frame_length, output stream_hit_t hits[$]);
    hits.delete();
    foreach (stream_hits[index]) begin
      if (stream_hits[index].window >= first && stream_hits[index].window < first + frame_length)
        hits.push_back(stream_hits[index]);
    end
    hits.sort() with (item.window);
  endfunction

  // Every window with hits comes out once, oldest first, with its own timestamp bits, and the
  // beats of each entry in a row
  function automatic void expect_frame(int tag, int from, int first, int frame_length, string what);
    col_beat_t beats[$];
    stream_hit_t hits[$];
    int beat_index = 0;
    beats_of(tag, from, beats);
    frame_hits(first, frame_length, hits);
    foreach (hits[index]) begin
      int beat_count = beats_of_entry(popcount(hits[index].hitmap), hits[index].layout);
      logic [BeatTsWidth-1:0] ts_bits = ts_of(hits[index].window + RegionWindowDelay);
      if (beat_index + beat_count > beats.size()) begin
        fail($sformatf(
             "%s: window %0d missing, %0d beats for tag %0d",
             what,
             hits[index].window,
             beats.size(),
             tag
             ));
        return;
      end
      for (int part = 0; part < beat_count; part++) begin
        check(beats[beat_index+part].ts == ts_bits, $sformatf(
              "%s: beat %0d timestamp bits %0d, expected %0d (window %0d)",
              what,
              beat_index + part,
              beats[beat_index+part].ts,
              ts_bits,
              hits[index].window
              ));
      end
      check_record_beats(beats, beat_index, hits[index].hitmap, hits[index].tots, hits[index].toas,
                         hits[index].layout, $sformatf("%s: window %0d", what, hits[index].window));
      beat_index += beat_count;
    end
    check(beat_index == beats.size(), $sformatf(
          "%s: %0d beats for tag %0d, expected %0d", what, beats.size(), tag, beat_index));
  endfunction

  // Triggered rows and entries as the bound checker counts them
  function automatic int triggered_count();
    return int'(dut.u_jr_pix_region_chk.chk_triggered_count);
  endfunction

  // Frames of 8 to 64 BCs with hits in some windows, read after their last window
  task automatic test_stream_frames();
    int lengths[4] = '{8, 16, 32, 64};
    begin_test("streaming frames of 8 to 64 windows, drained oldest first");
    set_cfg(bc_now + 2, 16, ModeLinear, 8, 5);
    wait_bcs(4);
    for (int index = 0; index < 8; index++) begin
      int frame_length = lengths[index%4];
      int first = bc_now + 6;
      int tag = 20 + index;
      int mark;
      int hit_windows = 0;
      stream_hits.delete();
      grant_percent = (index < 4) ? 100 : 40;
      // Short pulses in about one window in three, some over two or three windows
      for (int window = first; window < first + frame_length; window++) begin
        if ((window == first) || (window == first + frame_length - 1) || ($urandom_range(
                0, 2
            ) == 0 && hit_windows < 18)) begin
          int planned = stream_hits.size();
          stream_hit(window, random_hitmap(window, $urandom_range(1, 4)), $urandom_range(0, 4),
                     $urandom_range(1, 3 * PhasesPerBc - 6));
          hit_windows += stream_hits.size() - planned;
        end
      end
      stream_frame(first, frame_length, tag, 1'b0);
      mark = beat_log.size();
      // Every hit window is triggered once the frame has been named, before the read
      wait_bc(first + frame_length - 1 + int'(cfg_now.latency) + TrigDelayK + 1);
      check(triggered_count() == hit_windows, $sformatf(
            "frame of %0d: %0d triggered rows and entries, expected %0d",
            frame_length,
            triggered_count(),
            hit_windows
            ));
      wait_idle();
      expect_frame(tag, mark, first, frame_length, $sformatf("frame of %0d", frame_length));
      check(triggered_count() == 0, $sformatf(
            "frame of %0d: %0d triggered left after the read", frame_length, triggered_count()));
    end
    grant_percent = 100;
    end_test();
  endtask

  // Two frames back to back, the second named while the first is read
  task automatic test_stream_back_to_back();
    int first;
    int mark;
    begin_test("streaming frames back to back");
    set_cfg(bc_now + 2, 16, ModeLinear, 8, 2);
    wait_bcs(4);
    first = bc_now + 6;
    stream_hits.delete();
    grant_percent = 60;
    for (int window = first; window < first + 48; window += 3) begin
      stream_hit(window, random_hitmap(window, $urandom_range(1, 3)), 1, PhasesPerBc + 4);
    end
    stream_frame(first, 16, 30, 1'b0);
    stream_frame(first + 16, 16, 31, 1'b0);
    stream_frame(first + 32, 16, 32, 1'b0);
    mark = beat_log.size();
    wait_idle();
    expect_frame(30, mark, first, 16, "first frame");
    expect_frame(31, mark, first + 16, 16, "second frame");
    expect_frame(32, mark, first + 32, 16, "third frame");
    check(triggered_count() == 0, "triggered rows or entries left after three frames");
    grant_percent = 100;
    end_test();
  endtask

  // A long pulse keeps the oldest row in staging while younger entries wait in the buffer
  task automatic test_stream_staging_wait();
    int first;
    int mark;
    int read_bc;
    int wait_bcs_seen = 0;
    int first_grant = -1;
    begin_test("streaming read waits for an older row in staging");
    set_cfg(bc_now + 2, 16, ModeDual, 1, 7);
    wait_bcs(4);
    first = bc_now + 6;
    stream_hits.delete();
    stream_hit(first, 16'h0001, 2, 55 * PhasesPerBc);
    for (int window = first + 1; window < first + 8; window++) begin
      stream_hit(window, RegionPixels'(1) << (window - first), 2, 5);
    end
    stream_frame(first, 8, 40, 1'b0);
    read_bc = first + 7 + int'(cfg_now.latency) + TrigDelayK + ReadHoldMargin;
    mark = beat_log.size();
    wait_idle();
    for (int bc = read_bc; bc < bc_now; bc++) begin
      if (read_valid_applied[bc] && int'(read_tag_applied[bc]) == 40) begin
        if (pend_applied[bc] && !ready_applied[bc] && first_grant < 0) wait_bcs_seen++;
        if (grant_applied[bc] && first_grant < 0) first_grant = bc;
      end
    end
    check(wait_bcs_seen > 5, $sformatf("read waited on the older row only %0d BCs", wait_bcs_seen));
    check(first_grant > first + 54 + RegionWindowDelay, $sformatf(
          "first grant in BC %0d, before the long row could leave staging", first_grant));
    expect_frame(40, mark, first, 8, "older row in staging");
    check(triggered_count() == 0, "triggered rows or entries left after the wait");
    end_test();
  endtask

  // Entries of two beats and of one beat in one frame, in every ToT mode
  task automatic test_stream_two_beats();
    int modes[3] = '{ModeLinear, ModeDual, ModeBinary};
    begin_test("streaming entries of one and two beats in one frame");
    for (int index = 0; index < 3; index++) begin
      int first;
      int mark;
      int tag = 44 + index;
      set_cfg(bc_now + 2, 16 + 37 * index, modes[index], 3, 9);
      wait_bcs(4);
      first = bc_now + 6;
      stream_hits.delete();
      grant_percent = 50 + 25 * index;
      // Two-beat windows hold 9 to 16 hits, one-beat windows 1 to 8; the buffer's 24 slot
      // rows hold them all
      for (int window = first; window < first + 32; window += 2) begin
        int pixels = ((window - first) % 4 == 0) ? $urandom_range(9, 16) : $urandom_range(1, 8);
        stream_hit(window, random_hitmap(window, pixels), 3, $urandom_range(2, 2 * PhasesPerBc));
      end
      stream_frame(first, 32, tag, 1'b0);
      mark = beat_log.size();
      wait_idle();
      expect_frame(tag, mark, first, 32, $sformatf("mixed beats, mode %0d", modes[index]));
      check(triggered_count() == 0, "triggered rows or entries left after mixed beats");
    end
    grant_percent = 100;
    end_test();
  endtask

  // A refused frame: every window triggered with discard, every hit counted TAG_REFUSED
  task automatic test_stream_refused();
    int lengths[2] = '{64, 8};
    begin_test("streaming frame refused, discard triggers over the whole frame");
    set_cfg(bc_now + 2, 16, ModeLinear, 8, 3);
    wait_bcs(4);
    for (int index = 0; index < 2; index++) begin
      int first = bc_now + 6;
      int frame_length = lengths[index];
      int refused_before = seen_refused;
      int expected = 0;
      int mark = beat_log.size();
      stream_hits.delete();
      for (int window = first; window < first + frame_length; window++) begin
        if ((window - first) % 3 == 0) begin
          logic [RegionPixels-1:0] hitmap = random_hitmap(window, $urandom_range(1, 12));
          // A long pulse leaves its row in staging when the discard trigger arrives
          stream_hit(window, hitmap, 2, ((window - first) % 9 == 0) ? 20 * PhasesPerBc : 7);
          expected += popcount(hitmap);
        end
      end
      stream_frame(first, frame_length, 50 + index, 1'b1);
      wait_idle();
      check(seen_refused - refused_before == expected, $sformatf(
            "frame of %0d refused: %0d hits counted TAG_REFUSED, expected %0d",
            frame_length,
            seen_refused - refused_before,
            expected
            ));
      expect_no_beats(50 + index, mark, "refused frame");
      check(triggered_count() == 0, "triggered rows or entries left after a refused frame");
      check(occupancy == 0, $sformatf("occupancy %0d after a refused frame", occupancy));
    end
    end_test();
  endtask

  // First BC in which the segment granted a tag from a BC on, or -1
  function automatic int first_grant_of(int tag, int from);
    for (int bc = from; bc < bc_now; bc++) begin
      if (grant_applied[bc] && read_valid_applied[bc] && int'(read_tag_applied[bc]) == tag)
        return bc;
    end
    return -1;
  endfunction

  // Reads that wait until the ages of their windows have wrapped past the timestamp span
  task automatic test_stream_wrap();
    int first;
    int mark;
    int read_bc;
    int unblock_bc;
    int first_grant;
    bit row_waiting;
    begin_test("streaming reads delayed past the timestamp wrap");

    // Start the read while a row of the frame still measures, then grant nothing until the
    // first windows of the frame are older than the timestamp span
    set_cfg(bc_now + 2, 16, ModeDual, 1, 4);
    wait_bcs(4);
    first = bc_now + 6;
    stream_hits.delete();
    grant_percent = 100;
    stream_hit(first, 16'h0003, 2, 5);
    stream_hit(first + 3, 16'h0ffc, 2, 5);
    stream_hit(first + 5, 16'h0001, 3, 4);
    stream_hit(first + 8, 16'h7000, 1, 6);
    stream_hit(first + 11, 16'h8000, 2, 45 * PhasesPerBc);
    stream_hit(first + 13, 16'h0030, 2, 5);
    stream_hit(first + 15, 16'h0100, 2, 5);
    stream_frame(first, 16, 56, 1'b0);
    read_bc = first + 15 + int'(cfg_now.latency) + TrigDelayK + ReadHoldMargin;
    unblock_bc = first + RegionWindowDelay + TsModulus + 6;
    for (int bc = bc_now + 1; bc < unblock_bc; bc++) grant_block_at[bc] = 1'b1;
    note_event(unblock_bc);
    mark = beat_log.size();
    wait_bc(read_bc + 2);
    row_waiting = 1'b0;
    for (int row = 0; row < NumStagingRows; row++) begin
      if (ref_row[row].valid && ref_row[row].window == first + 11
          && ref_row[row].trig == TrigTriggered && int'(ref_row[row].tag) == 56)
        row_waiting = 1'b1;
    end
    check(row_waiting, "the long row of the frame left staging before the read began");
    wait_idle();
    first_grant = first_grant_of(56, read_bc);
    check(first_grant >= unblock_bc, $sformatf(
          "first grant in BC %0d, before the ages wrapped in BC %0d", first_grant, unblock_bc));
    expect_frame(56, mark, first, 16, "read held past the wrap");
    check(triggered_count() == 0, "triggered rows or entries left after the held read");

    // Queue the read of a frame at the longest latency more than one span after its first
    // window, so the wrap falls inside the frame, and grant about every other BC
    set_cfg(bc_now + 2, 1023, ModeLinear, 8, 6);
    wait_bcs(4);
    first = bc_now + 6;
    stream_hits.delete();
    grant_percent = 50;
    stream_hit(first, 16'h0003, 2, 5);
    stream_hit(first + 2, 16'hfff0, 1, 3 * PhasesPerBc);
    stream_hit(first + 6, 16'h0004, 2, 5);
    stream_hit(first + 9, 16'h0038, 4, 2 * PhasesPerBc);
    stream_hit(first + 14, 16'h0300, 2, 5);
    stream_hit(first + 19, 16'hff80, 2, 5);
    stream_hit(first + 23, 16'h0001, 2, 5);
    stream_hit(first + 27, 16'h0c00, 2, 5);
    stream_hit(first + 31, 16'h0002, 2, 5);
    for (int window = first; window < first + 32; window++) trigger_window(window, 57, 1'b0);
    read_bc = first + RegionWindowDelay + TsModulus + 12;
    request_read(57, read_bc);
    mark = beat_log.size();
    wait_idle();
    first_grant = first_grant_of(57, read_bc);
    check(first_grant - (first + RegionWindowDelay) >= TsModulus, $sformatf(
          "first grant in BC %0d, before the first window's age wrapped", first_grant));
    expect_frame(57, mark, first, 32, "read queued past the wrap");
    check(triggered_count() == 0, "triggered rows or entries left after the late read");

    set_cfg(bc_now + 2, 16, ModeLinear, 8, 0);
    wait_bcs(4);
    grant_percent = 100;
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Time of arrival

  // Random hitmap of a number of pixels
  function automatic logic [RegionPixels-1:0] pick_pixels(int pixels);
    logic [RegionPixels-1:0] hitmap = '0;
    while (popcount(hitmap) < pixels) hitmap[$urandom_range(0, RegionPixels-1)] = 1'b1;
    return hitmap;
  endfunction

  // One row: each pixel of the hitmap rises at its own place in the window and stays high up to
  // a number of samples; its ToT comes from the windows that end high, its ToA is that place
  function automatic void plan_row(int window, logic [RegionPixels-1:0] hitmap, int length_max,
                                   int mode, int knee, output int tots[RegionPixels],
                                   output int toas[RegionPixels]);
    for (int pixel = 0; pixel < RegionPixels; pixel++) begin
      tots[pixel] = 0;
      toas[pixel] = 0;
      if (hitmap[pixel]) begin
        int offset = $urandom_range(0, PhasesPerBc - 1);
        int length = $urandom_range(1, length_max);
        add_pulse(pixel, window_sample(window) + offset, length);
        tots[pixel] =
            tot_of(pulse_count(window, window_sample(window) + offset, length), mode, knee);
        toas[pixel] = offset;
      end
    end
  endfunction

  function automatic slot_layout_t layout_of(int mode, bit toa);
    return '{tot: (mode != ModeBinary), toa: toa};
  endfunction

  // Every fine phase, at three window phases, in one row and one pixel at a time
  task automatic test_toa_phases();
    int window_phases[3] = '{0, 5, 11};
    begin_test("ToA at every fine phase");
    chain_load('0, bc_now + 2);
    for (int phase_index = 0; phase_index < 3; phase_index++) begin
      int window;
      int mark;
      int tots[RegionPixels] = '{default: 0};
      int toas[RegionPixels] = '{default: 0};
      int marks[PhasesPerBc];
      int single_tots[PhasesPerBc][RegionPixels];
      int single_toas[PhasesPerBc][RegionPixels];
      int pixels[PhasesPerBc];
      logic [RegionPixels-1:0] hitmap = '0;
      set_cfg_toa(bc_now + 2, 16, ModeLinear, 8, window_phases[phase_index], 1'b1);
      wait_bcs(4);
      window = bc_now + 4;

      // Hit twelve pixels of one row, one per fine phase
      for (int fine = 0; fine < PhasesPerBc; fine++) begin
        int pixel = (fine + 3 * phase_index) % RegionPixels;
        int length = 1 + (7 * fine) % 30;
        add_pulse(pixel, window_sample(window) + fine, length);
        hitmap[pixel] = 1'b1;
        tots[pixel] =
            tot_of(pulse_count(window, window_sample(window) + fine, length), ModeLinear, 8);
        toas[pixel] = fine;
      end
      trigger_window(window, 1, 1'b0);
      request_read(1, window + 16 + TrigDelayK + ReadHoldMargin);
      mark = beat_log.size();

      // Hit one pixel alone in a window at each fine phase
      for (int fine = 0; fine < PhasesPerBc; fine++) begin
        int tot;
        window += 6;
        pixels[fine] = $urandom_range(0, RegionPixels - 1);
        single_tots[fine] = '{default: 0};
        single_toas[fine] = '{default: 0};
        single_hit(pixels[fine], window, fine, 2 + fine * 3, 2 + fine, tot, marks[fine]);
        single_tots[fine][pixels[fine]] = tot;
        single_toas[fine][pixels[fine]] = fine;
      end
      wait_idle();
      expect_entry(1, mark, hitmap, tots, toas, layout_of(ModeLinear, 1'b1), $sformatf(
                   "window phase %0d, twelve phases in one row", window_phases[phase_index]));
      for (int fine = 0; fine < PhasesPerBc; fine++) begin
        expect_entry(2 + fine, marks[fine], RegionPixels'(1) << pixels[fine], single_tots[fine],
                     single_toas[fine], layout_of(ModeLinear, 1'b1), $sformatf(
                     "window phase %0d, fine phase %0d alone", window_phases[phase_index], fine));
      end
    end
    end_test();
  endtask

  // Two rising steps in one window give the first; a pulse high into the window after a masked,
  // a periphery reset or a matrix reset window rises at fine phase 0 of its first sample seen
  task automatic test_toa_first_rise();
    int window;
    int mark;
    int tots[RegionPixels];
    int toas[RegionPixels];
    begin_test("ToA of the first rising step, after masked and reset windows");
    chain_load('0, bc_now + 2);

    // Blip, then raise the measured pulse in the same window
    for (int pair = 0; pair < 4; pair++) begin
      int firsts[4] = '{0, 3, 5, 9};
      int seconds[4] = '{2, 6, 11, 11};
      int first = firsts[pair];
      int second = seconds[pair];
      set_cfg_toa(bc_now + 2, 16, ModeDual, 2, 4, 1'b1);
      wait_bcs(4);
      window = bc_now + 4;
      tots   = '{default: 0};
      toas   = '{default: 0};
      add_pulse(9, window_sample(window) + first, 1);
      add_pulse(9, window_sample(window) + second, 3 * PhasesPerBc);
      tots[9] =
          tot_of(pulse_count(window, window_sample(window) + second, 3 * PhasesPerBc), ModeDual, 2);
      toas[9] = first;
      trigger_window(window, 20, 1'b0);
      request_read(20, window + 16 + TrigDelayK + ReadHoldMargin);
      mark = beat_log.size();
      wait_idle();
      expect_entry(20, mark, 16'h0200, tots, toas, layout_of(ModeDual, 1'b1), $sformatf(
                   "rising steps at %0d and %0d", first, second));
    end

    // Mask the window in which the pulse rises by a chain shift, so it rises in the next one
    set_cfg_toa(bc_now + 2, 16, ModeLinear, 8, 7, 1'b1);
    wait_bcs(4);
    window = bc_now + 4;
    tots   = '{default: 0};
    toas   = '{default: 0};
    add_pulse(3, window_sample(window) + 5, 4 * PhasesPerBc);
    shift_at[window+RegionWindowDelay] = 1'b1;
    chain_at[window+RegionWindowDelay] = '0;
    tots[3] =
        tot_of(pulse_count(window + 1, window_sample(window) + 5, 4 * PhasesPerBc), ModeLinear, 8);
    toas[3] = 0;
    trigger_window(window, 21, 1'b0);
    trigger_window(window + 1, 22, 1'b0);
    request_read(21, window + 16 + TrigDelayK + ReadHoldMargin);
    request_read(22, window + 1 + 16 + TrigDelayK + ReadHoldMargin);
    mark = beat_log.size();
    wait_idle();
    expect_no_beats(21, mark, "masked window");
    expect_entry(22, mark, 16'h0008, tots, toas, layout_of(ModeLinear, 1'b1),
                 "first window after a masked one");

    // Blank that window by a periphery reset instead
    set_cfg_toa(bc_now + 2, 16, ModeDual, 1, 2, 1'b1);
    wait_bcs(4);
    window = bc_now + 4;
    tots   = '{default: 0};
    toas   = '{default: 0};
    add_pulse(14, window_sample(window) + 1, 3 * PhasesPerBc);
    periph_rst_at[window+RegionWindowDelay] = 1'b1;
    tots[14] =
        tot_of(pulse_count(window + 1, window_sample(window) + 1, 3 * PhasesPerBc), ModeDual, 1);
    toas[14] = 0;
    trigger_window(window + 1, 23, 1'b0);
    wait_bc(window + RegionWindowDelay + 1);
    request_read(23, window + 1 + 16 + TrigDelayK + ReadHoldMargin);
    mark = beat_log.size();
    wait_idle();
    expect_entry(23, mark, 16'h4000, tots, toas, layout_of(ModeDual, 1'b1),
                 "first window after a periphery reset");

    // Hold a pulse high through a matrix reset, so it rises in the first sample taken after it
    set_cfg_toa(bc_now + 2, 16, ModeLinear, 8, 9, 1'b1);
    wait_bcs(4);
    window = bc_now + 4;
    reset_assert_bc = window + 6;
    reset_release_bc = window + 10;
    add_pulse(0, window_sample(window + 4), 16 * PhasesPerBc);
    begin
      int first_sample = PhasesPerBc * reset_release_bc + PhasesPerBc / 2 + 1;
      int hit_window = (first_sample - int'(cfg_now.window_phase)) / PhasesPerBc;
      tots = '{default: 0};
      toas = '{default: 0};
      tots[0] = tot_of(pulse_count(hit_window, window_sample(window + 4), 16 * PhasesPerBc),
                       ModeLinear, 8);
      toas[0] = first_sample - window_sample(hit_window);
      wait_bc(reset_release_bc + 1);
      check(sample_blank_until == first_sample, "reset released at another sample");
      trigger_window(hit_window, 24, 1'b0);
      request_read(24, hit_window + 16 + TrigDelayK + ReadHoldMargin);
      mark = beat_log.size();
      wait_idle();
      expect_entry(24, mark, 16'h0001, tots, toas, layout_of(ModeLinear, 1'b1),
                   "pulse high through a matrix reset");
    end
    end_test();
  endtask

  // Digital injection from sample 12 b + c gives fine phase (c - p) mod 12 at window phase p
  task automatic test_toa_inject();
    logic [RegionPixelCols-1:0][ChainBits-1:0] bits;
    int window_phases[3] = '{0, 4, 11};
    begin_test("ToA of digital injection at every injection phase");
    bits = '0;
    // Enable injection on pixels 5 and 10
    bits[1][1*PixCfgBits+1] = 1'b1;
    bits[2][2*PixCfgBits+1] = 1'b1;
    chain_load(bits, bc_now + 2);
    for (int phase_index = 0; phase_index < 3; phase_index++) begin
      int phase = window_phases[phase_index];
      set_cfg_toa(bc_now + 2, 16, ModeLinear, 8, phase, 1'b1);
      wait_bcs(4);
      for (int cal_phase = 0; cal_phase < PhasesPerBc; cal_phase++) begin
        int base = bc_now + 4;
        int start = PhasesPerBc * base + cal_phase;
        int hit_window = (cal_phase >= phase) ? base : base - 1;
        int fine = (cal_phase - phase + PhasesPerBc) % PhasesPerBc;
        int tag = 30 + cal_phase;
        int mark;
        int tots[RegionPixels] = '{default: 0};
        int toas[RegionPixels] = '{default: 0};
        for (int sample = start; sample < start + PhasesPerBc; sample ++) begin
          int bc = sample / PhasesPerBc + InjectSampleLag;
          if (!inject_at.exists(bc)) inject_at[bc] = '0;
          inject_at[bc][sample%PhasesPerBc] = 1'b1;
        end
        note_event(base + 4);
        check(window_sample(hit_window) <= start && start < window_sample(hit_window + 1),
              "injection outside the window it was planned for");
        tots[5]  = tot_of(pulse_count(hit_window, start, PhasesPerBc), ModeLinear, 8);
        tots[10] = tots[5];
        toas[5]  = fine;
        toas[10] = fine;
        trigger_window(hit_window, tag, 1'b0);
        request_read(tag, hit_window + 16 + TrigDelayK + ReadHoldMargin);
        mark = beat_log.size();
        wait_idle();
        expect_entry(tag, mark, 16'h0420, tots, toas, layout_of(ModeLinear, 1'b1), $sformatf(
                     "injection phase %0d, window phase %0d", cal_phase, phase));
      end
    end
    chain_load('0, bc_now + 2);
    end_test();
  endtask

  // Rows of 1 to 16 hits in every ToT mode with ToA on and off, read with slow grants
  task automatic test_toa_hit_counts();
    int modes[4] = '{ModeLinear, ModeDual, ModeBinary, 3};
    begin_test("1 to 16 hits in every ToT mode, ToA on and off");
    chain_load('0, bc_now + 2);
    grant_percent = 45;
    for (int mode_index = 0; mode_index < 4; mode_index++) begin
      for (int toa = 0; toa < 2; toa++) begin
        int mode = (modes[mode_index] == 3) ? ModeBinary : modes[mode_index];
        int knee = 3;
        int window;
        int marks[RegionPixels];
        int tots[RegionPixels][RegionPixels];
        int toas[RegionPixels][RegionPixels];
        logic [RegionPixels-1:0] hitmaps[RegionPixels];
        set_cfg_toa(bc_now + 2, 16, modes[mode_index], knee, 2 + 3 * mode_index, toa[0]);
        wait_bcs(4);
        window = bc_now + 4;
        for (int hits = 1; hits <= RegionPixels; hits++) begin
          hitmaps[hits-1] = pick_pixels(hits);
          plan_row(window, hitmaps[hits-1], 5 * PhasesPerBc, mode, knee, tots[hits-1],
                   toas[hits-1]);
          trigger_window(window, hits, 1'b0);
          request_read(hits, window + 16 + TrigDelayK + ReadHoldMargin);
          marks[hits-1] = beat_log.size();
          window += 12;
        end
        wait_idle();
        for (int hits = 1; hits <= RegionPixels; hits++) begin
          expect_entry(hits, marks[hits-1], hitmaps[hits-1], tots[hits-1], toas[hits-1], layout_of(
                       mode, toa[0]), $sformatf(
                       "mode %0d ToA %0d, %0d hits", modes[mode_index], toa, hits));
        end
      end
    end
    grant_percent = 100;
    end_test();
  endtask

  // TOT_CTRL written between two rows, one of them still in staging: each entry keeps its own
  // layout, for every pair of settings
  task automatic test_toa_layout_writes();
    int modes[3] = '{ModeLinear, ModeDual, ModeBinary};
    begin_test("ToA enable and ToT mode written between rows");
    chain_load('0, bc_now + 2);
    grant_percent = 70;
    for (int from = 0; from < 6; from ++) begin
      for (int to = 0; to < 6; to++) begin
        int first_mode = modes[from/2];
        int second_mode = modes[to/2];
        bit first_toa = from[0];
        bit second_toa = to[0];
        int knee = 2;
        int first_window;
        int second_window;
        int mark;
        int tots_first[RegionPixels];
        int toas_first[RegionPixels];
        int tots_second[RegionPixels];
        int toas_second[RegionPixels];
        logic [RegionPixels-1:0] first_hitmap = pick_pixels($urandom_range(9, 16));
        logic [RegionPixels-1:0] second_hitmap = ~first_hitmap;
        if (second_hitmap == '0) second_hitmap = 16'h0001;
        set_cfg_toa(bc_now + 2, 30, first_mode, knee, 6, first_toa);
        wait_bcs(4);
        first_window  = bc_now + 4;
        second_window = first_window + 2;
        if (second_hitmap == 16'h0001 && first_hitmap[0]) second_window = first_window + 40;
        // Keep the first row in staging across the write with one long pulse
        plan_row(first_window, first_hitmap, 2 * PhasesPerBc, first_mode, knee, tots_first,
                 toas_first);
        for (int pixel = 0; pixel < RegionPixels; pixel++) begin
          if (first_hitmap[pixel]) begin
            add_pulse(pixel, window_sample(first_window) + toas_first[pixel], 25 * PhasesPerBc);
            tots_first[pixel] = tot_of(
                pulse_count(
                    first_window, window_sample(first_window) + toas_first[pixel], 25 * PhasesPerBc
                ),
                first_mode,
                knee
            );
            break;
          end
        end
        set_cfg_toa(second_window + RegionWindowDelay, 30, second_mode, knee, 6, second_toa);
        plan_row(second_window, second_hitmap, 3 * PhasesPerBc, second_mode, knee, tots_second,
                 toas_second);
        trigger_window(first_window, 2, 1'b0);
        trigger_window(second_window, 3, 1'b0);
        request_read(2, first_window + 30 + TrigDelayK + ReadHoldMargin);
        request_read(3, second_window + 30 + TrigDelayK + ReadHoldMargin);
        mark = beat_log.size();
        wait_idle();
        expect_entry(2, mark, first_hitmap, tots_first, toas_first, layout_of(first_mode, first_toa
                     ), $sformatf("row before the write, mode %0d ToA %0d", first_mode, first_toa));
        expect_entry(3, mark, second_hitmap, tots_second, toas_second, layout_of(
                     second_mode, second_toa), $sformatf(
                     "row after the write, mode %0d ToA %0d", second_mode, second_toa));
      end
    end
    grant_percent = 100;
    end_test();
  endtask

  // Four-row entries fill the slot pool: BUFFER_FULL takes whole rows, smaller entries fit the
  // rows that are left, and after the reads the pool is empty and fills again
  task automatic test_toa_pool_full();
    int window;
    int buffer_before;
    int written_before;
    int full_entries = NumSlotRows / EntrySlotRowsMax;
    int tags[$];
    begin_test("slot pool full of four-row entries");
    chain_load('0, bc_now + 2);
    set_cfg_toa(bc_now + 2, 600, ModeLinear, 8, 3, 1'b1);
    wait_bcs(4);
    check(slot_rows_used() == 0, $sformatf("%0d slot rows in use at the start", slot_rows_used()));
    for (int round = 0; round < 2; round++) begin
      int marks[$];
      logic [RegionPixels-1:0] hitmaps[$];
      int row_tots[$][RegionPixels];
      int row_toas[$][RegionPixels];
      int hit_list[$];
      window = bc_now + 4;
      buffer_before = total_buffer;
      written_before = total_written;
      // Fill the pool with six entries of 13 to 16 hits, four rows each, so that a seventh and
      // a one-hit row are dropped
      for (int row = 0; row < full_entries; row++) hit_list.push_back($urandom_range(13, 16));
      hit_list.push_back(16);
      hit_list.push_back(1);
      foreach (hit_list[row]) begin
        int tots[RegionPixels];
        int toas[RegionPixels];
        logic [RegionPixels-1:0] hitmap = pick_pixels(hit_list[row]);
        plan_row(window + 3 * row, hitmap, 2 * PhasesPerBc, ModeLinear, 8, tots, toas);
        hitmaps.push_back(hitmap);
        row_tots.push_back(tots);
        row_toas.push_back(toas);
      end
      wait_bc(window + 3 * hit_list.size() + 8);
      check(total_buffer - buffer_before == 17, $sformatf(
            "round %0d: BUFFER_FULL %0d, expected 17", round, total_buffer - buffer_before));
      check(slot_rows_used() == NumSlotRows, $sformatf(
            "round %0d: %0d slot rows in use, expected %0d", round, slot_rows_used(), NumSlotRows));
      check(int'(occupancy) == full_entries, $sformatf(
            "round %0d: occupancy %0d, expected %0d", round, occupancy, full_entries));

      // Store a binary row without ToA, which needs no slot row
      set_cfg_toa(bc_now + 2, 600, ModeBinary, 8, 3, 1'b0);
      wait_bcs(4);
      add_pulse(7, window_sample(bc_now + 2) + 4, 5);
      wait_bcs(8);
      check(int'(occupancy) == full_entries + 1, $sformatf(
            "round %0d: occupancy %0d after a binary row", round, occupancy));
      check(total_buffer - buffer_before == 17, "binary row without ToA dropped");
      set_cfg_toa(bc_now + 2, 600, ModeLinear, 8, 3, 1'b1);
      wait_bcs(4);

      // Read the stored entries with slow grants
      grant_percent = 60;
      for (int row = 0; row < full_entries; row++) begin
        int trigger_bc = bc_now + 2 + 2 * row;
        trigger_at(trigger_bc, window + 3 * row, 4 + row, 1'b0);
        request_read(4 + row, trigger_bc + ReadHoldMargin);
        marks.push_back(beat_log.size());
      end
      wait_reads();
      for (int row = 0; row < full_entries; row++) begin
        expect_entry(4 + row, marks[row], hitmaps[row], row_tots[row], row_toas[row], layout_of(
                     ModeLinear, 1'b1), $sformatf("round %0d, four-row entry %0d", round, row));
      end
      check(total_written - written_before == hit_list.sum() - 17 + 1, $sformatf(
            "round %0d: %0d hits written", round, total_written - written_before));
      check(slot_rows_used() == 0, $sformatf(
            "round %0d: %0d slot rows in use after the reads", round, slot_rows_used()));
      grant_percent = 100;
      // Free the binary entry
      periph_rst_at[bc_now+2] = 1'b1;
      wait_bcs(6);
    end

    // Leave one row free with five four-row entries and a three-row one, so that a two-row
    // entry is dropped, a one-row entry takes the last row, and a one-hit row is dropped
    begin
      int hit_list[$] = '{16, 15, 14, 13, 16, 12, 8, 4, 1};
      window = bc_now + 4;
      buffer_before = total_buffer;
      foreach (hit_list[row]) begin
        int tots[RegionPixels];
        int toas[RegionPixels];
        plan_row(window + 3 * row, pick_pixels(hit_list[row]), 2 * PhasesPerBc, ModeLinear, 8, tots,
                 toas);
      end
      wait_bc(window + 3 * hit_list.size() + 8);
      check(total_buffer - buffer_before == 9, $sformatf(
            "BUFFER_FULL %0d, expected 9", total_buffer - buffer_before));
      check(slot_rows_used() == NumSlotRows, $sformatf(
            "%0d slot rows in use, expected %0d", slot_rows_used(), NumSlotRows));
      check(int'(occupancy) == 7, $sformatf("occupancy %0d, expected 7", occupancy));
    end

    // Let every entry expire, which frees all its rows
    set_cfg_toa(bc_now + 2, 16, ModeLinear, 8, 3, 1'b1);
    wait_bcs(16 + TrigDelayK + 4);
    check(int'(occupancy) == 0 && slot_rows_used() == 0, $sformatf(
          "occupancy %0d and %0d slot rows after expiry", occupancy, slot_rows_used()));

    // The last beat of a four-row entry frees its rows in the BC in which a 16-hit row leaves:
    // that row is still dropped, and the next one fits
    begin
      int drain_window;
      int leave_bc;
      int mark;
      col_beat_t beats[$];
      set_cfg_toa(bc_now + 2, 600, ModeLinear, 8, 3, 1'b1);
      wait_bcs(4);
      window = bc_now + 4;
      for (int row = 0; row < full_entries; row++) begin
        int tots[RegionPixels];
        int toas[RegionPixels];
        plan_row(window + 3 * row, 16'hffff, 2 * PhasesPerBc, ModeLinear, 8, tots, toas);
      end
      drain_window = window + 3 * full_entries + 20;
      leave_bc = drain_window + RegionWindowDelay + 1;
      trigger_at(drain_window - 10, window, 9, 1'b0);
      request_read(9, drain_window - 8);
      for (int bc = drain_window - 8; bc <= drain_window; bc++) grant_block_at[bc] = 1'b1;
      // End the pulses inside their window, so that the row leaves in the BC after allocation
      for (int pixel = 0; pixel < RegionPixels; pixel++) begin
        add_pulse(pixel, window_sample(drain_window) + pixel % 6, 1 + pixel % 5);
        add_pulse(pixel, window_sample(drain_window + 3) + pixel % 6, 1 + pixel % 5);
      end
      mark = beat_log.size();
      wait_bc(drain_window + 3);
      buffer_before = total_buffer;
      wait_bc(drain_window + 12);
      beats_of(9, mark, beats);
      check(beats.size() == EntrySlotRowsMax && grant_applied[leave_bc], $sformatf(
            "%0d beats, last grant in BC %0d: %0d", beats.size(), leave_bc, grant_applied[leave_bc]
            ));
      check(total_buffer - buffer_before == RegionPixels, $sformatf(
            "BUFFER_FULL %0d at a same-BC free of four slot rows", total_buffer - buffer_before));
      check(int'(occupancy) == full_entries && slot_rows_used() == NumSlotRows, $sformatf(
            "occupancy %0d and %0d slot rows after the next row", occupancy, slot_rows_used()));
      set_cfg_toa(bc_now + 2, 16, ModeLinear, 8, 3, 1'b1);
      wait_bcs(16 + TrigDelayK + 4);
      check(int'(occupancy) == 0 && slot_rows_used() == 0, $sformatf(
            "occupancy %0d and %0d slot rows at the end", occupancy, slot_rows_used()));
    end
    end_test();
  endtask

  // Streaming frames of entries with one to four beats, read with slow grants: every entry's
  // beats come in consecutive grants, oldest entry first
  task automatic test_stream_toa();
    int modes[3] = '{ModeLinear, ModeDual, ModeBinary};
    begin_test("streaming entries of one to four beats");
    chain_load('0, bc_now + 2);
    for (int index = 0; index < 6; index++) begin
      int first;
      int mark;
      int tag = 10 + index;
      int rows = 0;
      int mode = modes[index%3];
      slot_layout_t layout = layout_of(mode, 1'b1);
      set_cfg_toa(bc_now + 2, 16 + 29 * index, mode, 2, (5 * index) % 12, 1'b1);
      wait_bcs(4);
      first = bc_now + 6;
      stream_hits.delete();
      grant_percent = 35 + 13 * index;
      // Plan windows of 1 to 16 hits while their slot rows fit the pool
      for (int window = first; window < first + 32; window += 2) begin
        int pixels = ((window - first) % 6 == 0) ? $urandom_range(13, 16) : $urandom_range(1, 12);
        logic [RegionPixels-1:0] hitmap = random_hitmap(window, pixels);
        int needed = slot_rows_of(popcount(hitmap), layout);
        if (rows + needed <= NumSlotRows) begin
          stream_row(window, hitmap, 2 * PhasesPerBc, mode, 2, 1'b1);
          rows += needed;
        end
      end
      stream_frame(first, 32, tag, 1'b0);
      mark = beat_log.size();
      wait_idle();
      expect_frame(tag, mark, first, 32, $sformatf("ToA frame, mode %0d", mode));
      check(triggered_count() == 0 && slot_rows_used() == 0, $sformatf(
            "%0d triggered and %0d slot rows left after the frame",
            triggered_count(),
            slot_rows_used()
            ));
    end

    // A frame whose windows change layout: the ToT mode and ToA enable are written every four
    // windows, and every entry keeps its own
    begin
      int first;
      int mark;
      set_cfg_toa(bc_now + 2, 16, ModeLinear, 8, 1, 1'b0);
      wait_bcs(4);
      first = bc_now + 8;
      stream_hits.delete();
      grant_percent = 50;
      for (int step = 0; step < 8; step++) begin
        int mode = modes[step%3];
        bit toa = step[1];
        int window = first + 4 * step;
        set_cfg_toa(window + RegionWindowDelay, 16, mode, 8, 1, toa);
        stream_row(window, random_hitmap(window, $urandom_range(5, 11)), 2 * PhasesPerBc, mode, 8,
                   toa);
      end
      stream_frame(first, 32, 17, 1'b0);
      mark = beat_log.size();
      wait_idle();
      expect_frame(17, mark, first, 32, "frame of mixed layouts");
      check(triggered_count() == 0 && slot_rows_used() == 0,
            "triggered entries or slot rows left after the mixed frame");
    end
    grant_percent = 100;
    end_test();
  endtask

  // Random traffic with ToA and TOT_CTRL writes during traffic, compared BC by BC
  task automatic test_random_toa(int seed);
    int latency = $urandom_range(16, 120);
    int phase = $urandom_range(0, 11);
    int end_bc;
    begin_test($sformatf("random traffic with ToA and TOT_CTRL writes, seed %0d", seed));
    chain_load(random_chain_bits(), bc_now + 2);
    set_cfg_toa(bc_now + 2, latency, $urandom_range(0, 3), $urandom_range(0, 15), phase, 1'b1);
    wait_bcs(4);
    random_hit_percent = $urandom_range(10, 60);
    random_trig_percent = $urandom_range(10, 60);
    random_discard_percent = $urandom_range(0, 10);
    random_long_percent = $urandom_range(0, 20);
    random_inject_percent = $urandom_range(0, 10);
    grant_percent = $urandom_range(30, 100);
    $display("[tb_pix_region] latency %0d phase %0d hits %0d/1000 triggers %0d%%", latency, phase,
             random_hit_percent, random_trig_percent);
    random_on = 1'b1;
    end_bc = bc_now + RandomBcs / 2;
    while (bc_now < end_bc) begin
      if ($urandom_range(0, 59) == 0) begin
        set_cfg_toa(bc_now + 2, latency, $urandom_range(0, 3), $urandom_range(0, 15), phase,
                    $urandom_range(0, 2) != 0);
      end
      if ($urandom_range(0, 2999) == 0) begin
        int length = $urandom_range(1, 4);
        for (int bc = bc_now + 2; bc < bc_now + 2 + length; bc++) periph_rst_at[bc] = 1'b1;
      end
      if ((bc_now % 5000) == 0) begin
        $display(
            "[tb_pix_region] BC %0d: %0d beats, %0d written, %0d staging, %0d buffer, %0d refused",
            bc_now, beats_checked, total_written, total_staging, total_buffer, total_refused);
      end
      @(negedge clk_bx);
    end
    random_on = 1'b0;
    wait_bcs(latency + TrigDelayK + 80);
    grant_percent = 100;
    wait_idle();
    check(slot_rows_used() == 0, $sformatf("%0d slot rows in use at the end", slot_rows_used()));
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    int seed;
    string only;
    // Take the seed from the simulator when no plusarg gives one
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom_range(1, 999_999));
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", only)) only = "";
    disc_at = new[MaxSamples];
    cfg_applied = new[MaxBcs];
    read_valid_applied = new[MaxBcs];
    read_tag_applied = new[MaxBcs];
    grant_applied = new[MaxBcs];
    pend_applied = new[MaxBcs];
    ready_applied = new[MaxBcs];
    errors = 0;
    seen_refused = 0;
    stream_pixel_free = '{default: 0};
    checks = 0;
    beats_checked = 0;
    tests_run = 0;
    test_name = "setup";
    ts_base = $urandom_range(0, TsModulus - 1);
    bc_now = 0;
    sample_blank_until = 0;
    grant_percent = 100;
    quiet_after_bc = 0;
    random_on = 1'b0;
    read_active = 1'b0;
    read_tag_current = 0;
    for (int tag = 0; tag < NumTags; tag++) begin
      tag_busy[tag] = 1'b0;
      tag_done_bc[tag] = -1;
    end
    cfg_now = '0;
    cfg_now.latency = LatencyWidth'(16);
    cfg_now.tot_knee = 4'd8;
    rst_bx_n = 1'b0;
    periph_rst = 1'b0;
    pix_disc = '0;
    bcast = '0;
    cfg = cfg_now;
    read_valid = 1'b0;
    read_tag = '0;
    grant = 1'b0;
    cfg_shift = 1'b0;
    cfg_chain_in = '0;
    reset_assert_bc = -1;
    reset_release_bc = 2;
    model_in_reset = 1'b1;
    ref_reset();
    $display("[tb_pix_region] seed %0d, timestamp base %0d", seed, ts_base);

    wait_bc(8);
    if (only == "" || only == "config") test_config_chain();
    if (only == "" || only == "tot") test_tot_modes();
    if (only == "" || only == "staging") test_staging_match();
    if (only == "" || only == "saturation") test_window_at_saturation();
    if (only == "" || only == "modes") test_mode_writes();
    if (only == "" || only == "all") test_all_pixels();
    if (only == "" || only == "idle") test_idle_phases();
    if (only == "" || only == "staging_full") test_staging_full();
    if (only == "" || only == "buffer_full") test_buffer_full();
    if (only == "" || only == "refused") test_refused();
    if (only == "" || only == "expiry") test_expiry_edge();
    if (only == "" || only == "drain") test_read_drain();
    if (only == "" || only == "periph") test_periph_reset();
    if (only == "" || only == "matrix") test_matrix_reset();
    if (only == "" || only == "inject") test_inject_mask();
    if (only == "" || only == "shift") test_shift_masking();
    if (only == "" || only == "stream") test_stream_frames();
    if (only == "" || only == "stream_back") test_stream_back_to_back();
    if (only == "" || only == "stream_wait") test_stream_staging_wait();
    if (only == "" || only == "stream_beats") test_stream_two_beats();
    if (only == "" || only == "stream_refused") test_stream_refused();
    if (only == "" || only == "stream_wrap") test_stream_wrap();
    if (only == "" || only == "random") test_random(seed);
    if (only == "" || only == "toa_phases") test_toa_phases();
    if (only == "" || only == "toa_first_rise") test_toa_first_rise();
    if (only == "" || only == "toa_inject") test_toa_inject();
    if (only == "" || only == "toa_hits") test_toa_hit_counts();
    if (only == "" || only == "toa_writes") test_toa_layout_writes();
    if (only == "" || only == "toa_pool") test_toa_pool_full();
    if (only == "" || only == "stream_toa") test_stream_toa();
    if (only == "" || only == "random_toa") test_random_toa(seed);

    $display("[tb_pix_region] %0d scenarios, %0d checks, %0d beats, %0d errors", tests_run, checks,
             beats_checked, errors);
    if (errors == 0) begin
      $display("PASS: %0d scenarios, %0d checks", tests_run, checks);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
      $fatal(1, "tb_pix_region failed");
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(longint'(MaxBcs) * 24);
    $fatal(1, "tb_pix_region: watchdog expired");
  end

endmodule
