// Monitoring unit testbench

module tb_jr_mon #(
    parameter int unsigned NUM_CORE_COLS = 50,
    parameter int unsigned NUM_ENTRIES   = 24
);
  import jr_pkg::*;
  import jr_evb_pkg::LossReportWidth;
  import jr_evb_pkg::ClusterItemHitsMax;

  localparam time ClockPeriod = 2ns;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned MessagesMax = 20;
  localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1);
  localparam int unsigned NumBins = NUM_ENTRIES + 1;
  localparam int unsigned NumCounters = 6;
  localparam int unsigned NumReportCounters = 4;
  localparam int unsigned NumLossCauses = 2;
  localparam int unsigned ColsPerPass = 8;
  localparam int unsigned MaxColumnSum = 3072;
  localparam int unsigned BinIndexBase = 'h8000;

  logic                                                  clk;
  // The checkers read the reset in disable iff as well as the flops
  /* verilator lint_off SYNCASYNCNET */
  logic                                                  rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic        [     PhaseWidth-1:0]                     bx_phase;
  logic                                                  bx_start;
  periph_cfg_t                                           cfg;
  col_report_t [  NUM_CORE_COLS-1:0]                     col_report;
  logic        [  NUM_CORE_COLS-1:0][OccupancyWidth-1:0] col_occupancy;
  logic        [  NUM_CORE_COLS-1:0][ NumHitOrLines-1:0] col_hit_or;
  logic                                                  loss_valid;
  logic        [   CoreColWidth-1:0]                     loss_column;
  loss_cause_e                                           loss_cause;
  logic        [LossReportWidth-1:0]                     loss_count;
  logic        [   CoreColWidth-1:0]                     sel_column;
  logic        [                2:0]                     sel_counter;
  logic        [               31:0]                     register_value;
  logic                                                  clear;
  logic                                                  word_valid;
  svc_word_t                                             word;
  logic                                                  word_ready;
  logic        [  NumHitOrLines-1:0]                     hit_or;

  jr_mon #(
      .NUM_CORE_COLS(NUM_CORE_COLS),
      .NUM_ENTRIES  (NUM_ENTRIES)
  ) dut (
      .clk_480_i            (clk),
      .rst_ni               (rst_n),
      .bx_phase_i           (bx_phase),
      .bx_start_i           (bx_start),
      .cfg_i                (cfg),
      .col_mon_report_i     (col_report),
      .col_mon_occupancy_i  (col_occupancy),
      .col_mon_hit_or_i     (col_hit_or),
      .evb_mon_loss_valid_i (loss_valid),
      .evb_mon_loss_column_i(loss_column),
      .evb_mon_loss_cause_i (loss_cause),
      .evb_mon_loss_count_i (loss_count),
      .cfg_mon_sel_column_i (sel_column),
      .cfg_mon_sel_counter_i(sel_counter),
      .mon_cfg_value_o      (register_value),
      .cfg_mon_clear_i      (clear),
      .mon_out_svc_valid_o  (word_valid),
      .mon_out_svc_o        (word),
      .out_mon_svc_ready_i  (word_ready),
      .hit_or_o             (hit_or)
  );

  // Reference state
  longint                     cycle;
  longint                     bc;
  longint                     report_total        [NUM_CORE_COLS] [NumReportCounters];
  longint                     loss_total          [NUM_CORE_COLS] [    NumLossCauses];
  longint                     bin_total           [      NumBins];
  longint                     report_at           [longint];
  longint                     loss_at             [longint];
  longint                     bin_at              [longint];
  // Each epoch starts at a clear, a reset or a deposit, with its own bases and offsets
  longint                     epoch_from          [            $];
  longint                     epoch_value         [longint];
  bit                         counters_valid;
  longint                     first_pass;
  bit                         release_request;
  bit                         clear_pending;
  bit                         awaiting_first_pass;
  longint                     loss_release        [NUM_CORE_COLS] [    NumLossCauses];
  longint                     register_expected;
  bit                         word_expected_valid;
  int                         word_next_column;
  int                         word_next_counter;
  int                         word_next_bin;
  bit                         word_next_bin_turn;
  int                         word_shown_index;
  logic   [NumHitOrLines-1:0] hit_or_capture      [NUM_CORE_COLS];
  logic   [NumHitOrLines-1:0] hit_or_expected;

  // Stimulus settings
  int                         loss_rate;
  int                         report_mode;
  int                         ready_rate;
  int                         hit_or_rate;
  int                         loss_mode;
  int                         loss_focus_column;

  // Results
  int                         errors;
  int                         phase_errors;
  int                         checks;
  int                         words_checked;
  int                         register_checks;
  int                         phases_passed;
  int                         phases_failed;

  bit                         bench_ready;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("tb_jr_mon: watchdog expired after %0d cycles", WatchdogCycles);
    $display("FAIL: %0d passed, %0d failed", phases_passed, phases_failed + 1);
    $fatal(1, "tb_jr_mon: hang");
  end

  function automatic void fail(string message);
    errors++;
    phase_errors++;
    if (errors <= MessagesMax) begin
      $display("ERROR at cycle %0d (BC %0d phase %0d): %s", cycle, bc, bx_phase, message);
    end
  endfunction

  function automatic longint key(longint pass, int column, int counter);
    return (pass * 64 + longint'(column)) * 8 + longint'(counter);
  endfunction

  function automatic longint lookup(ref longint counts[longint], input longint index);
    return counts.exists(index) ? counts[index] : 0;
  endfunction

  function automatic longint epoch_key(int epoch, int column, int item);
    return (longint'(epoch) * 64 + longint'(column)) * 64 + longint'(item);
  endfunction

  // Items of an epoch: report bases, loss bases, counter offsets and bin bases
  localparam int unsigned ItemLoss = 4;
  localparam int unsigned ItemOffset = 8;
  localparam int unsigned ItemBin = 16;

  // Epoch that holds the counters after a given pass
  function automatic int epoch_of(longint pass);
    int found;
    found = 0;
    for (int index = 0; index < epoch_from.size(); index++) begin
      if (epoch_from[index] <= pass) found = index;
    end
    return found;
  endfunction

  // Count since the start of an epoch, before any deposit
  function automatic longint raw_count(int epoch, longint pass, int column, int counter);
    if (counter < NumReportCounters) begin
      return lookup(report_at, key(pass, column, counter)) -
          lookup(epoch_value, epoch_key(epoch, column, counter));
    end
    return lookup(
        loss_at, key(pass, column, counter - NumReportCounters)
    ) - lookup(
        epoch_value, epoch_key(epoch, column, counter)
    );
  endfunction

  // Counter value after the pass of a BC
  function automatic longint counter_after(longint pass, int column, int counter);
    int epoch;
    epoch = epoch_of(pass);
    return (raw_count(
        epoch, pass, column, counter
    ) + lookup(
        epoch_value, epoch_key(epoch, column, int'(ItemOffset) + counter)
    )) & 64'hFFFF_FFFF;
  endfunction

  function automatic longint bin_after(longint pass, int bin);
    int epoch;
    epoch = epoch_of(pass);
    return (lookup(
        bin_at, key(pass, bin, 0)
    ) - lookup(
        epoch_value, epoch_key(epoch, 0, int'(ItemBin) + bin)
    )) & 64'hFFFF_FFFF;
  endfunction

  // Start counting again from a pass, as a clear or a reset does
  function automatic void new_epoch(longint pass, bit losses_from_snapshot);
    int epoch;
    epoch = epoch_from.size();
    epoch_from.push_back(pass);
    for (int column = 0; column < NUM_CORE_COLS; column++) begin
      for (int counter = 0; counter < NumReportCounters; counter++) begin
        epoch_value[epoch_key(epoch, column, counter)] =
            lookup(report_at, key(pass - 1, column, counter));
      end
      for (int cause = 0; cause < NumLossCauses; cause++) begin
        epoch_value[epoch_key(epoch, column, int'(ItemLoss)+cause)] = losses_from_snapshot ?
            lookup(loss_at, key(pass - 1, column, cause)) : loss_release[column][cause];
      end
    end
    for (int bin = 0; bin < NumBins; bin++) begin
      epoch_value[epoch_key(epoch, 0, int'(ItemBin)+bin)] = lookup(bin_at, key(pass - 1, bin, 0));
    end
  endfunction

  function automatic int word_index(bit bin_turn, int column, int counter, int bin);
    return bin_turn ? int'(BinIndexBase) + bin : 8 * column + counter;
  endfunction

  function automatic void word_step();
    if (!word_next_bin_turn) begin
      if (word_next_counter < NumCounters - 1) begin
        word_next_counter++;
      end else if (word_next_column < NUM_CORE_COLS - 1) begin
        word_next_counter = 0;
        word_next_column++;
      end else begin
        word_next_counter  = 0;
        word_next_column   = 0;
        word_next_bin_turn = 1;
      end
    end else if (word_next_bin < NumBins - 1) begin
      word_next_bin++;
    end else begin
      word_next_bin = 0;
      word_next_bin_turn = 0;
    end
  endfunction

  function automatic void word_restart();
    word_next_column = 0;
    word_next_counter = 0;
    word_next_bin = 0;
    word_next_bin_turn = 0;
  endfunction

  function automatic void reset_reference();
    counters_valid = 0;
    clear_pending = 0;
    awaiting_first_pass = 1;
    first_pass = -1;
    for (int column = 0; column < NUM_CORE_COLS; column++) begin
      for (int cause = 0; cause < NumLossCauses; cause++) begin
        loss_release[column][cause] = loss_total[column][cause];
      end
    end
    register_expected   = 0;
    word_expected_valid = 0;
    word_restart();
    for (int column = 0; column < NUM_CORE_COLS; column++) hit_or_capture[column] = '0;
    hit_or_expected = '0;
  endfunction

  // Check a monitor word against the counters at the end of the BC before the one it is taken in
  function automatic void check_word();
    longint expected;
    int     index;
    index = int'(word.index);
    if (word.kind != SVC_MONITOR) begin
      fail($sformatf("monitor word kind %02h", word.kind));
    end
    if (index != word_shown_index) begin
      fail($sformatf("monitor word index %04h, expected %04h", index, word_shown_index));
      return;
    end
    if (index >= int'(BinIndexBase)) begin
      expected = bin_after(bc - 1, index - int'(BinIndexBase));
    end else begin
      expected = counter_after(bc - 1, index / 8, index % 8);
    end
    if (longint'(word.value) != expected) begin
      fail($sformatf("monitor word %04h value %0d, expected %0d", index, word.value, expected));
    end
    words_checked++;
  endfunction

  // Check the outputs of this cycle and follow the unit's state
  function automatic void check_cycle();
    int phase;
    bit taken;
    cycle++;
    if (release_request) begin
      release_request = 0;
      rst_n = 1'b1;
      reset_reference();
    end
    phase = int'(bx_phase);
    checks++;

    if (!rst_n) begin
      if (hit_or !== '0 || word_valid !== 1'b0 || register_value !== '0) begin
        fail("outputs active in reset");
      end
    end else begin
      if (hit_or !== hit_or_expected) begin
        fail($sformatf("hit-OR %b, expected %b", hit_or, hit_or_expected));
      end
      if (register_value !== 32'(register_expected)) begin
        fail($sformatf("register value %0d, expected %0d", register_value, register_expected));
      end
      if (word_valid !== word_expected_valid) begin
        fail($sformatf("monitor word valid %b, expected %b", word_valid, word_expected_valid));
      end
    end

    // Losses of this cycle reach the counters when their column is next folded in
    if (rst_n && loss_valid) begin
      loss_total[int'(loss_column)][int'(loss_cause==LOSS_TRUNCATED)] += longint'(loss_count);
    end
    for (int column = 0; column < NUM_CORE_COLS; column++) begin
      if (phase == ((column % ColsPerPass) + PhasesPerBc - 1) % PhasesPerBc) begin
        for (int cause = 0; cause < NumLossCauses; cause++) begin
          loss_at[key((phase==PhasesPerBc-1)?bc+1 : bc, column, cause)] = loss_total[column][cause];
        end
      end
    end

    if (rst_n) begin
      // First pass after a release counts from a clean state
      if (phase == 0 && awaiting_first_pass) begin
        awaiting_first_pass = 0;
        first_pass = bc;
        new_epoch(bc, 0);
      end

      // A clear takes the next pass
      if (phase == 0 && clear_pending) begin
        clear_pending = 0;
        new_epoch(bc, 1);
      end
      if (clear) clear_pending = 1;

      // Monitor words
      taken = word_expected_valid && word_ready;
      if (taken) check_word();
      if (phase == 0 && counters_valid) begin
        if (cfg.mon_enable && (!word_expected_valid || taken)) begin
          word_shown_index =
              word_index(word_next_bin_turn, word_next_column, word_next_counter, word_next_bin);
          word_step();
          word_expected_valid = 1;
        end else if (taken) begin
          word_expected_valid = 0;
        end
      end else if (taken) begin
        word_expected_valid = 0;
      end
      if (!cfg.mon_enable) word_restart();

      // Register read port and hit-OR, refreshed at the end of the BC
      if (phase == PhasesPerBc - 1) begin
        if (counters_valid) begin
          if (int'(sel_column) < NUM_CORE_COLS && int'(sel_counter) < NumCounters) begin
            register_expected = counter_after(bc, int'(sel_column), int'(sel_counter));
          end else begin
            register_expected = 0;
          end
          register_checks++;
        end
        if (!awaiting_first_pass && bc >= first_pass) counters_valid = 1;
        hit_or_expected = '0;
        for (int column = 0; column < NUM_CORE_COLS; column++) begin
          hit_or_expected |= hit_or_capture[column];
        end
        hit_or_expected &= cfg.hitor_mask;
      end
      if (phase == 0) begin
        for (int column = 0; column < NUM_CORE_COLS; column++) begin
          hit_or_capture[column] = col_hit_or[column];
        end
      end
    end

  endfunction

  // Start checking once the bench is set up, since the clock may show an edge at time 0
  always @(negedge clk) begin
    if (bench_ready) check_cycle();
  end

  always @(posedge clk) begin
    if (bench_ready) begin
      #(ClockPeriod / 4);
      drive_inputs();
    end
  end

  // Let one cycle pass; the bench then acts after the inputs of the next cycle are driven
  task automatic tick();
    @(posedge clk);
    #(ClockPeriod * 3 / 8);
  endtask

  // Move the timer and the column inputs, and draw new loss reports
  function automatic void drive_inputs();
    bx_phase = (int'(bx_phase) == PhasesPerBc - 1) ? '0 : bx_phase + 1'b1;
    bx_start = bx_phase == '0;
    if (bx_start) begin
      bc++;
      for (int column = 0; column < NUM_CORE_COLS; column++) begin
        col_report[column].hits_written = ColSumWidth'(column_sum());
        col_report[column].lost_staging = ColSumWidth'(column_sum());
        col_report[column].lost_buffer = ColSumWidth'(column_sum());
        col_report[column].lost_refused = ColSumWidth'(column_sum());
        col_occupancy[column] = OccupancyWidth'($urandom_range(0, NUM_ENTRIES));
        col_hit_or[column] = ($urandom_range(0, 99) < hit_or_rate) ?
            NumHitOrLines'($urandom_range(0, (1 << NumHitOrLines) - 1)) : '0;
        report_total[column][0] += longint'(col_report[column].hits_written);
        report_total[column][1] += longint'(col_report[column].lost_staging);
        report_total[column][2] += longint'(col_report[column].lost_buffer);
        report_total[column][3] += longint'(col_report[column].lost_refused);
        for (int counter = 0; counter < NumReportCounters; counter++) begin
          report_at[key(bc, column, counter)] = report_total[column][counter];
        end
        bin_total[col_occupancy[column]]++;
      end
      for (int bin = 0; bin < NumBins; bin++) begin
        bin_at[key(bc, bin, 0)] = bin_total[bin];
      end
    end
    loss_valid  = rst_n && ($urandom_range(0, 99) < loss_rate);
    loss_column = CoreColWidth'($urandom_range(0, NUM_CORE_COLS - 1));
    loss_cause  = ($urandom_range(0, 1) == 0) ? LOSS_TAG_TIMEOUT : LOSS_TRUNCATED;
    loss_count  = LossReportWidth'($urandom_range(0, ClusterItemHitsMax));
    // Whole clustered items into one column and cause, or items larger than a region anywhere
    if (loss_mode == 1) begin
      loss_column = CoreColWidth'(loss_focus_column);
      loss_cause  = LOSS_TRUNCATED;
      loss_count  = LossReportWidth'(ClusterItemHitsMax);
    end else if (loss_mode == 2) begin
      loss_count = LossReportWidth'($urandom_range(RegionPixels + 1, ClusterItemHitsMax));
    end
    word_ready = $urandom_range(0, 99) < ready_rate;
    clear = 1'b0;
  endfunction

  function automatic int column_sum();
    unique case (report_mode)
      0: return 0;
      1: return $urandom_range(0, 3);
      default:
      return ($urandom_range(0, 9) == 0) ? $urandom_range(0, MaxColumnSum) : $urandom_range(0, 40);
    endcase
  endfunction

  task automatic begin_phase(string name);
    phase_errors = 0;
    $display("[tb_jr_mon] phase %s", name);
  endtask

  task automatic end_phase(string name);
    if (phase_errors == 0) begin
      phases_passed++;
      $display("[tb_jr_mon] phase %s passed (%0d monitor words, %0d register reads checked)", name,
               words_checked, register_checks);
    end else begin
      phases_failed++;
      $display("[tb_jr_mon] phase %s FAILED with %0d errors", name, phase_errors);
    end
  endtask

  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    release_request = 1;
  endtask

  // Read every counter through the register port
  task automatic read_all_counters();
    for (int column = 0; column < NUM_CORE_COLS; column++) begin
      for (int counter = 0; counter < 8; counter++) begin
        sel_column  = CoreColWidth'(column);
        sel_counter = 3'(counter);
        repeat (PhasesPerBc + 1) tick();
      end
    end
    sel_column  = CoreColWidth'(NUM_CORE_COLS);
    sel_counter = 3'd0;
    repeat (PhasesPerBc + 1) tick();
  endtask

  // Set the counters of column 0 near the top, so that they wrap
  // Write between the pass and the register read, while the unit sits in phase 9
  task automatic deposit_near_wrap();
    logic [NumCounters-1:0][31:0] word_value;
    int last;
    int epoch;
    while (int'(bx_phase) != PhasesPerBc - 3) tick();
    last  = epoch_from.size() - 1;
    epoch = last + 1;
    epoch_from.push_back(bc);
    for (int column = 0; column < NUM_CORE_COLS; column++) begin
      for (int item = 0; item < int'(ItemBin) + NumBins; item++) begin
        epoch_value[epoch_key(epoch, column, item)] =
            lookup(epoch_value, epoch_key(last, column, item));
      end
    end
    for (int counter = 0; counter < NumCounters; counter++) begin
      word_value[counter] = 32'hFFFF_FF00 + 32'(counter * 16);
      epoch_value[epoch_key(epoch, 0, int'(ItemOffset)+counter)] = longint'(word_value[counter]) -
          raw_count(last, bc, 0, counter);
    end
    dut.u_counters.g_bank[0].u_ram.memory_q[0] = word_value;
    $display("[tb_jr_mon] column 0 counters set near 2^32 at BC %0d", bc);
  endtask

  task automatic traffic(int reports, int losses, int ready, int hit_ors);
    report_mode = reports;
    loss_rate   = losses;
    ready_rate  = ready;
    hit_or_rate = hit_ors;
  endtask

  initial begin
    int seed;
    // Take the seed from +seed=N, or else keep the one the simulator was started with
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end else begin
      seed = -1;
    end
    $display("[tb_jr_mon] seed %0d, %0d core columns, %0d entries", seed, NUM_CORE_COLS,
             NUM_ENTRIES);

    // Give the asynchronous reset an edge before the first clock edge
    rst_n = 1'b1;
    #(ClockPeriod / 8);
    rst_n = 1'b0;
    cfg = '0;
    cfg.hitor_mask = '1;
    bx_phase = PhaseWidth'($urandom_range(0, PhasesPerBc - 1));
    bx_start = bx_phase == '0;
    col_report = '0;
    col_occupancy = '0;
    col_hit_or = '0;
    loss_valid = 1'b0;
    loss_column = '0;
    loss_cause = LOSS_TAG_TIMEOUT;
    loss_count = '0;
    sel_column = '0;
    sel_counter = '0;
    clear = 1'b0;
    word_ready = 1'b0;
    cycle = 0;
    bc = 0;
    first_pass = -1;
    clear_pending = 0;
    release_request = 0;
    errors = 0;
    checks = 0;
    words_checked = 0;
    register_checks = 0;
    phases_passed = 0;
    phases_failed = 0;
    for (int column = 0; column < NUM_CORE_COLS; column++) begin
      for (int counter = 0; counter < NumReportCounters; counter++)
      report_total[column][counter] = 0;
      for (int cause = 0; cause < NumLossCauses; cause++) loss_total[column][cause] = 0;
    end
    for (int bin = 0; bin < NumBins; bin++) bin_total[bin] = 0;
    loss_mode = 0;
    loss_focus_column = 0;
    reset_reference();
    traffic(2, 50, 50, 30);
    bench_ready = 1'b1;
    reset_unit(5);

    // Counters and the register port under traffic, then exactly at rest
    begin_phase("counters and register port");
    for (int read = 0; read < 200; read++) begin
      sel_column  = CoreColWidth'($urandom_range(0, NUM_CORE_COLS - 1));
      sel_counter = 3'($urandom_range(0, 7));
      repeat ($urandom_range(1, 30)) tick();
    end
    traffic(0, 0, 50, 30);
    repeat (3 * PhasesPerBc) tick();
    read_all_counters();
    end_phase("counters and register port");

    // Monitor words and the histogram, with random and constant readiness
    begin_phase("monitor words and histogram");
    traffic(2, 80, 40, 30);
    cfg.mon_enable = 1'b1;
    repeat ((NUM_CORE_COLS * NumCounters + NumBins) * PhasesPerBc * 2) tick();
    traffic(1, 100, 100, 30);
    repeat ((NUM_CORE_COLS * NumCounters + NumBins) * PhasesPerBc + 100) tick();
    end_phase("monitor words and histogram");

    // Enable toggling restarts the sequence
    begin_phase("monitor enable");
    traffic(1, 20, 60, 30);
    for (int round = 0; round < 6; round++) begin
      repeat ($urandom_range(50, 400)) tick();
      cfg.mon_enable = 1'b0;
      repeat ($urandom_range(1, 40)) tick();
      cfg.mon_enable = 1'b1;
    end
    repeat (200) tick();
    end_phase("monitor enable");

    // Clear at rest, then under traffic
    begin_phase("clear");
    traffic(0, 0, 60, 30);
    repeat (2 * PhasesPerBc) tick();
    clear = 1'b1;
    tick();
    repeat (3 * PhasesPerBc) tick();
    read_all_counters();
    traffic(2, 60, 60, 30);
    for (int round = 0; round < 5; round++) begin
      repeat ($urandom_range(20, 200)) tick();
      clear = 1'b1;
      tick();
    end
    repeat (40) begin
      sel_column  = CoreColWidth'($urandom_range(0, NUM_CORE_COLS - 1));
      sel_counter = 3'($urandom_range(0, 5));
      repeat (PhasesPerBc + 1) tick();
    end
    end_phase("clear");

    // Hit-OR timing and mask
    begin_phase("hit-OR");
    traffic(1, 10, 60, 60);
    for (int round = 0; round < 20; round++) begin
      cfg.hitor_mask = NumHitOrLines'($urandom_range(0, (1 << NumHitOrLines) - 1));
      repeat ($urandom_range(10, 100)) tick();
    end
    cfg.hitor_mask = '1;
    end_phase("hit-OR");

    // Loss reports of up to a whole clustered item, in every cycle, so that a column's pending
    // losses reach twelve full reports between two folds
    begin_phase("wide loss reports");
    for (int round = 0; round < 4; round++) begin
      traffic(1, 100, 60, 30);
      loss_mode = 1;
      loss_focus_column = (round == 0) ? NUM_CORE_COLS - 1 : $urandom_range(0, NUM_CORE_COLS - 1);
      repeat ($urandom_range(3, 10) * PhasesPerBc) tick();
      loss_mode = 2;
      repeat ($urandom_range(3, 10) * PhasesPerBc) tick();
    end
    loss_mode = 0;
    traffic(0, 0, 60, 30);
    repeat (3 * PhasesPerBc) tick();
    read_all_counters();
    end_phase("wide loss reports");

    // Wrap of 32-bit counters
    begin_phase("counter wrap");
    traffic(2, 60, 80, 30);
    deposit_near_wrap();
    repeat (40 * PhasesPerBc) tick();
    traffic(0, 0, 80, 30);
    repeat (3 * PhasesPerBc) tick();
    for (int counter = 0; counter < NumCounters; counter++) begin
      sel_column  = '0;
      sel_counter = 3'(counter);
      repeat (PhasesPerBc + 1) tick();
    end
    end_phase("counter wrap");

    // Resets in mid-traffic, with a register read right after each
    begin_phase("reset during traffic");
    traffic(2, 60, 60, 30);
    for (int round = 0; round < 5; round++) begin
      repeat ($urandom_range(100, 600)) tick();
      #(ClockPeriod / 8);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 30)) tick();
      sel_column = CoreColWidth'($urandom_range(0, NUM_CORE_COLS - 1));
      sel_counter = 3'($urandom_range(0, 5));
      release_request = 1;
    end
    repeat (400) tick();
    traffic(0, 0, 60, 30);
    repeat (3 * PhasesPerBc) tick();
    read_all_counters();
    end_phase("reset during traffic");

    if (errors == 0 && phases_failed == 0) begin
      $display("[tb_jr_mon] %0d cycles, %0d monitor words, %0d register reads checked", cycle,
               words_checked, register_checks);
      $display("PASS: %0d passed, %0d failed", phases_passed, phases_failed);
    end else begin
      $display("[tb_jr_mon] %0d errors in %0d cycles", errors, cycle);
      $display("FAIL: %0d passed, %0d failed", phases_passed, phases_failed);
      $fatal(1, "tb_jr_mon failed");
    end
    $finish;
  end

endmodule
