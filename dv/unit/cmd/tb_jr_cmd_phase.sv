// Command decoder phase sweep

module tb_jr_cmd_phase;
  import jr_pkg::*;

  localparam longint SamplesPerBit = 3;
  localparam longint BcCycles = 12;
  localparam int unsigned FrameBits = 16;
  localparam longint FrameBcs = 4;
  localparam longint ReleasePhase = 10;
  localparam longint LastInPhaseChange = 4;
  localparam int unsigned SyncFramesSent = 8;
  localparam int unsigned SyncFramesToLock = 4;
  localparam int unsigned BadFramesToLoseLock = 4;
  localparam int unsigned MaxFramesBetweenSyncs = 40;
  localparam int unsigned TailFrames = 3;
  localparam int unsigned MessagesMax = 12;
  localparam longint WatchdogCycles = 4_000_000;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;

  localparam logic [15:0] SyncFrame = 16'hF00F;
  localparam logic [3:0] Preamble = 4'b0101;
  localparam int unsigned PickWindows[11] = '{1, 2, 3, 5, 8, 13, 21, 34, 55, 89, 144};

  // Symbol indices in the ascending table of DC-balanced values
  localparam int unsigned NumSymbols = 68;
  localparam int unsigned SymData0 = 0;
  localparam int unsigned SymT1 = 32;
  localparam int unsigned SymNoop = 47;
  localparam int unsigned SymBcr = 48;
  localparam int unsigned SymReadL = 49;
  localparam int unsigned SymReadH = 50;
  localparam int unsigned SymWrreg = 51;
  localparam int unsigned SymRdreg = 52;
  localparam int unsigned SymCal = 53;
  localparam int unsigned SymFirstInvalid = 54;

  typedef enum logic [2:0] {
    EvTrigger,
    EvRead,
    EvBcr,
    EvRegWrite,
    EvRegRead,
    EvCal
  } event_kind_e;

  // The field when holds the first bit of the command's last frame while the stream is
  // built. Once the stream is sent, when and when_old are the release cycles for a decoder
  // pick that reads a changed bit at its boundary edge as the new and as the old value.
  typedef struct packed {
    event_kind_e kind;
    logic [7:0]  field;
    logic [15:0] data;
    longint      when;
    longint      when_old;
    bit          new_allowed;
    bit          old_allowed;
    int unsigned lock;
  } cmd_event_t;

  typedef enum int unsigned {
    LateNone,
    LateAll,
    LateRandom,
    LateWindows
  } late_mode_e;

  typedef enum int unsigned {
    SyncsClean,
    SyncsLate,
    SyncsRandom,
    SyncsSkewed
  } syncs_e;

  // ---------------------------------------------------------------------------
  // Clocks, reset and the unit

  logic clk_480 = 1'b0;
  logic clk_bx = 1'b0;
  logic rst_n = 1'b0;
  logic cmd = 1'b0;
  longint cycle = -1;

  logic bx_valid;
  logic [PhaseWidth-1:0] bx_phase;
  logic bx_start;
  logic [TsWidth-1:0] bx_ts;

  cmd_trig_t trigger;
  logic read_valid;
  logic [TagWidth-1:0] read_tag;
  logic bcr;
  reg_req_t reg_req;
  logic cal_valid;
  logic [1:0] cal_mode;
  logic locked;
  logic bad_frame;
  logic lock_loss;

  // Raise clk_bx with every twelfth clk_480 edge, in the same time step
  initial begin
    forever begin
      #1;
      cycle = cycle + 1;
      if (cycle % BcCycles == 0) clk_bx = 1'b1;
      if (cycle % BcCycles == BcCycles / 2) clk_bx = 1'b0;
      clk_480 = 1'b1;
      #1;
      clk_480 = 1'b0;
    end
  end

  jr_bx_timer u_jr_bx_timer (
      .clk_bx_i  (clk_bx),
      .clk_480_i (clk_480),
      .rst_480_ni(rst_n),
      .bx_valid_o(bx_valid),
      .bx_phase_o(bx_phase),
      .bx_start_o(bx_start),
      .bx_ts_o   (bx_ts)
  );

  jr_cmd u_jr_cmd (
      .clk_480_i            (clk_480),
      .rst_480_ni           (rst_n),
      .cmd_i                (cmd),
      .bx_valid_i           (bx_valid),
      .bx_phase_i           (bx_phase),
      .cmd_trig_trigger_o   (trigger),
      .cmd_trig_read_valid_o(read_valid),
      .cmd_trig_read_tag_o  (read_tag),
      .cmd_trig_bcr_o       (bcr),
      .cmd_cfg_reg_o        (reg_req),
      .cmd_cal_valid_o      (cal_valid),
      .cmd_cal_mode_o       (cal_mode),
      .cmd_cfg_locked_o     (locked),
      .cmd_cfg_bad_frame_o  (bad_frame),
      .cmd_cfg_lock_loss_o  (lock_loss)
  );

  // ---------------------------------------------------------------------------
  // Symbol table

  logic [7:0] symbols[NumSymbols];

  function automatic void build_symbols();
    int unsigned count = 0;
    for (int value = 0; value < 256; value++) begin
      logic [7:0] symbol = 8'(value);
      if ($countones(symbol) == 4 && symbol != 8'h0F && symbol != 8'hF0) begin
        symbols[count] = symbol;
        count++;
      end
    end

    // Spot-check the table against named rows
    if (count != NumSymbols || symbols[SymData0] != 8'h17 || symbols[31] != 8'h72 ||
        symbols[SymT1] != 8'h74 || symbols[SymT1 + 14] != 8'hA6 || symbols[SymNoop] != 8'hA9 ||
        symbols[SymBcr] != 8'hAA || symbols[SymCal] != 8'hB8 || symbols[SymFirstInvalid] != 8'hC3 ||
        symbols[NumSymbols - 1] != 8'hE8)
      $fatal(1, "tb_jr_cmd_phase: symbol table does not match its named rows");
  endfunction

  function automatic logic [7:0] data_symbol(logic [4:0] value);
    return symbols[SymData0+int'(value)];
  endfunction

  // ---------------------------------------------------------------------------
  // Stream builder

  bit stream_bits[$];
  bit stream_late[$];
  cmd_event_t stream_events[$];
  int unsigned stream_bad_frames;
  int unsigned stream_lock_losses;
  int unsigned locks_started;
  longint stream_lock_bit;
  longint stream_relock_bit;
  int unsigned frames_since_sync;

  late_mode_e late_mode;
  int unsigned late_percent;
  int unsigned late_window;
  bit late_window_first;
  int unsigned transitions;

  function automatic void clear_stream();
    stream_bits.delete();
    stream_late.delete();
    stream_events.delete();
    stream_bad_frames = 0;
    stream_lock_losses = 0;
    stream_lock_bit = 0;
    stream_relock_bit = Never;
    frames_since_sync = 0;
    transitions = 0;
  endfunction

  function automatic void set_late(late_mode_e mode, int unsigned percent = 50,
                                   int unsigned window = 8);
    late_mode = mode;
    late_percent = percent;
    late_window = window;
    late_window_first = coin();
  endfunction

  function automatic bit coin();
    return 1'($urandom_range(0, 1));
  endfunction

  function automatic bit choose_late();
    bit late;
    case (late_mode)
      LateNone: late = 1'b0;
      LateAll: late = 1'b1;
      LateRandom: late = $urandom_range(0, 99) < late_percent;
      default: late = late_window_first ^ 1'((transitions / late_window) % 2);
    endcase
    transitions++;
    return late;
  endfunction

  // Append one bit, where a force_late of 0 or 1 overrides the mode for a changed bit
  function automatic void append_bit(bit value, int force_late = -1);
    bit previous = stream_bits.size() == 0 ? 1'b0 : stream_bits[$];
    bit late = 1'b0;
    if (value != previous) begin
      late = choose_late();
      if (force_late >= 0) late = 1'(force_late);
    end
    stream_bits.push_back(value);
    stream_late.push_back(late);
  endfunction

  function automatic longint append_frame(logic [15:0] bits);
    longint start = longint'(stream_bits.size());
    for (int i = FrameBits - 1; i >= 0; i--) append_bit(bits[i]);
    frames_since_sync++;
    return start;
  endfunction

  function automatic void add_event(event_kind_e kind, logic [7:0] field, logic [15:0] data,
                                    longint last_frame);
    cmd_event_t entry;
    entry.kind = kind;
    entry.field = field;
    entry.data = data;
    entry.when = last_frame;
    entry.lock = stream_lock_losses;
    stream_events.push_back(entry);
  endfunction

  function automatic void add_sync();
    void'(append_frame(SyncFrame));
    frames_since_sync = 0;
  endfunction

  function automatic void add_noop();
    void'(append_frame({symbols[SymNoop], symbols[SymNoop]}));
  endfunction

  function automatic void add_trigger();
    int unsigned pattern = $urandom_range(1, 15);
    logic [4:0] base = 5'($urandom_range(0, 15));
    longint start = append_frame({symbols[SymT1+pattern-1], data_symbol(base)});
    add_event(EvTrigger, {4'(pattern), 4'(base)}, '0, start);
  endfunction

  function automatic void add_read();
    bit high = coin();
    logic [4:0] low = 5'($urandom_range(0, 31));
    longint start = append_frame({symbols[high ? SymReadH : SymReadL], data_symbol(low)});
    add_event(EvRead, {2'b00, high, low}, '0, start);
  endfunction

  function automatic void add_bcr();
    longint start = append_frame({symbols[SymBcr], symbols[SymBcr]});
    add_event(EvBcr, '0, '0, start);
  endfunction

  function automatic void add_cal();
    logic [4:0] mode = 5'($urandom_range(1, 3));
    longint start = append_frame({symbols[SymCal], data_symbol(mode)});
    add_event(EvCal, 8'(mode), '0, start);
  endfunction

  // Trigger frames between the frames of a multi-frame command
  function automatic void add_interleaved_triggers();
    int unsigned count = $urandom_range(0, 3) == 0 ? $urandom_range(1, 2) : 0;
    repeat (count) add_trigger();
  endfunction

  function automatic void add_reg_write();
    logic [7:0] addr = 8'($urandom);
    logic [15:0] data = 16'($urandom);
    longint start;
    void'(append_frame({symbols[SymWrreg], data_symbol(addr[7:3])}));
    add_interleaved_triggers();
    void'(append_frame({data_symbol({addr[2:0], data[15:14]}), data_symbol(data[13:9])}));
    add_interleaved_triggers();
    start = append_frame({data_symbol(data[8:4]), data_symbol({data[3:0], 1'b0})});
    add_event(EvRegWrite, addr, data, start);
  endfunction

  function automatic void add_reg_read();
    logic [7:0] addr = 8'($urandom);
    longint start;
    void'(append_frame({symbols[SymRdreg], data_symbol(addr[7:3])}));
    add_interleaved_triggers();
    start = append_frame({data_symbol({addr[2:0], 2'b00}), data_symbol(5'd0)});
    add_event(EvRegRead, addr, '0, start);
  endfunction

  // Pick one command of the random mix, with a sync often enough
  function automatic void add_random_command();
    int unsigned pick = $urandom_range(0, 99);
    if (frames_since_sync + 8 > MaxFramesBetweenSyncs) add_sync();
    if (pick < 30) add_trigger();
    else if (pick < 45) add_read();
    else if (pick < 60) add_reg_write();
    else if (pick < 70) add_reg_read();
    else if (pick < 78) add_cal();
    else if (pick < 85) add_bcr();
    else if (pick < 94) add_noop();
    else add_sync();
  endfunction

  function automatic void add_preamble();
    for (int i = 3; i >= 0; i--) append_bit(Preamble[i]);
  endfunction

  // Add eight sync frames and return the bit that ends the fourth
  function automatic longint add_lock_syncs();
    longint fourth_end = 0;
    for (int unsigned i = 0; i < SyncFramesSent; i++) begin
      add_sync();
      if (i == SyncFramesToLock - 1) fourth_end = longint'(stream_bits.size());
    end
    return fourth_end;
  endfunction

  // Late first sample at bit 12 of syncs 0 and 2 and at bit 4 of syncs 1 and 3, syncs 4 to 7 clean
  function automatic longint add_lock_syncs_skewed();
    longint fourth_end = 0;
    for (int unsigned i = 0; i < SyncFramesSent; i++) begin
      for (int bit_index = 0; bit_index < FrameBits; bit_index++) begin
        int force_late = 0;
        if (i < 4 && bit_index == (i % 2 == 0 ? 12 : 4)) force_late = 1;
        append_bit(SyncFrame[FrameBits-1-bit_index], force_late);
      end
      frames_since_sync = 0;
      if (i == SyncFramesToLock - 1) fourth_end = longint'(stream_bits.size());
    end
    return fourth_end;
  endfunction

  function automatic void add_tail();
    repeat (TailFrames) add_sync();
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard

  cmd_event_t expected[$];
  bit lock_reads_old[int unsigned];
  int unsigned bad_frames_due;
  int unsigned bad_frames_seen;
  int unsigned lock_losses_due;
  int unsigned lock_losses_seen;
  int unsigned lock_falls_seen;
  int unsigned commands_seen;
  int unsigned edge_reads_new;
  int unsigned edge_reads_old;
  longint unlocked_until = Never;
  longint relock_until = Never;
  logic locked_before = 1'b0;
  bit environment_reported = 1'b0;

  string scenario_name = "start";
  int unsigned scenario_errors;
  int unsigned scenarios_passed;
  int unsigned scenarios_failed;
  longint bits_sent;
  int unsigned resets_applied;

  function automatic void error(string text);
    scenario_errors++;
    if (scenario_errors <= MessagesMax)
      $display("[tb_jr_cmd_phase] %s: cycle %0d: %s", scenario_name, cycle, text);
  endfunction

  function automatic string describe(cmd_event_t entry);
    case (entry.kind)
      EvTrigger: return $sformatf("trigger pattern %04b base %0d", entry.field[7:4], entry.field[3:0]);
      EvRead: return $sformatf("read tag %0d", entry.field[5:0]);
      EvBcr: return "BC reset";
      EvRegWrite: return $sformatf("register write 0x%02h <= 0x%04h", entry.field, entry.data);
      EvRegRead: return $sformatf("register read 0x%02h", entry.field);
      default: return $sformatf("calibration mode %0d", entry.field[1:0]);
    endcase
  endfunction

  function automatic longint earliest_cycle(cmd_event_t due);
    return due.new_allowed ? due.when : due.when_old;
  endfunction

  // Take the reading of boundary edges that the lock has shown, if any
  function automatic longint latest_cycle(cmd_event_t due);
    if (due.when == due.when_old || !due.old_allowed) return due.when;
    if (!due.new_allowed) return due.when_old;
    if (lock_reads_old.exists(due.lock) && !lock_reads_old[due.lock]) return due.when;
    return due.when_old;
  endfunction

  function automatic string due_text(cmd_event_t due);
    if (due.when == due.when_old || !due.old_allowed) return $sformatf("%0d", due.when);
    if (!due.new_allowed) return $sformatf("%0d", due.when_old);
    return $sformatf("%0d or %0d", due.when, due.when_old);
  endfunction

  function automatic bit same_command(cmd_event_t seen, cmd_event_t due);
    if (seen.kind != due.kind || seen.field != due.field) return 1'b0;
    return seen.kind != EvRegWrite || seen.data == due.data;
  endfunction

  // Gather the commands released in this cycle
  function automatic void collect_commands(ref cmd_event_t seen[$]);
    cmd_event_t entry;
    entry = '0;
    if (trigger.valid) begin
      entry.kind = EvTrigger;
      entry.field = {trigger.pattern, trigger.tag_base};
      seen.push_back(entry);
    end
    if (read_valid) begin
      entry = '0;
      entry.kind = EvRead;
      entry.field = 8'(read_tag);
      seen.push_back(entry);
    end
    if (bcr) begin
      entry = '0;
      entry.kind = EvBcr;
      seen.push_back(entry);
    end
    if (reg_req.write) begin
      entry = '0;
      entry.kind = EvRegWrite;
      entry.field = reg_req.addr;
      entry.data = reg_req.data;
      seen.push_back(entry);
    end
    if (reg_req.read) begin
      entry = '0;
      entry.kind = EvRegRead;
      entry.field = reg_req.addr;
      seen.push_back(entry);
    end
    if (cal_valid) begin
      entry = '0;
      entry.kind = EvCal;
      entry.field = 8'(cal_mode);
      seen.push_back(entry);
    end
  endfunction

  function automatic void check_command(cmd_event_t seen);
    commands_seen++;
    if (!locked) error($sformatf("%s released while not locked", describe(seen)));
    if (expected.size() == 0) begin
      error($sformatf("%s released, none due", describe(seen)));
      return;
    end
    if (!same_command(seen, expected[0])) begin
      error($sformatf("%s released, next due is %s in cycle %0d", describe(seen),
                      describe(expected[0]), expected[0].when));
      return;
    end
    check_release(seen, expected[0]);
    void'(expected.pop_front());
  endfunction

  // Check the release cycle, and hold one reading of boundary edges for the whole lock
  function automatic void check_release(cmd_event_t seen, cmd_event_t due);
    bit reads_old;
    if (!(due.new_allowed && cycle == due.when) && !(due.old_allowed && cycle == due.when_old)) begin
      error($sformatf("%s released in cycle %0d (phase %0d), due in cycle %s", describe(seen),
                      cycle, cycle % BcCycles, due_text(due)));
      return;
    end
    if (due.when == due.when_old) return;

    reads_old = cycle == due.when_old;
    if (reads_old) edge_reads_old++;
    else edge_reads_new++;
    if (!lock_reads_old.exists(due.lock)) begin
      lock_reads_old[due.lock] = reads_old;
    end else if (lock_reads_old[due.lock] != reads_old) begin
      error($sformatf("%s released in cycle %0d, one BC %s than the frames before it in this lock",
                      describe(seen), cycle, reads_old ? "later" : "earlier"));
    end
  endfunction

  // Sample the outputs of the cycle that began at the last rising edge
  always @(negedge clk_480) begin
    cmd_event_t seen[$];
    logic [8:0] flags;
    seen.delete();

    // Check the phase count against the clock
    if (bx_valid === 1'b1 && bx_phase != 4'(cycle % BcCycles) && !environment_reported) begin
      environment_reported = 1'b1;
      error($sformatf("bunch-crossing timer gives phase %0d in phase %0d", bx_phase,
                      cycle % BcCycles));
    end

    flags = {trigger.valid, read_valid, bcr, reg_req.write, reg_req.read, cal_valid, locked,
             bad_frame, lock_loss};
    if (rst_n !== 1'b1) begin
      if (flags !== '0) error($sformatf("outputs %09b in reset", flags));
      locked_before = 1'b0;
    end else if ($isunknown(flags)) begin
      error($sformatf("unknown outputs %09b", flags));
    end else begin

      // Flag commands that were due and not released
      while (expected.size() > 0 && latest_cycle(expected[0]) < cycle) begin
        error($sformatf("%s due in cycle %s was not released%s", describe(expected[0]),
                        due_text(expected[0]), locked ? "" : ", not locked"));
        void'(expected.pop_front());
      end

      // Match released commands in order
      collect_commands(seen);
      if (seen.size() > 1) error($sformatf("%0d commands released in one cycle", seen.size()));
      foreach (seen[i]) check_command(seen[i]);

      // Count bad frames and lock losses against those sent
      if (bad_frame) begin
        bad_frames_seen++;
        if (bad_frames_seen > bad_frames_due)
          error($sformatf("bad frame counted, %0d sent", bad_frames_due));
      end
      if (lock_loss) begin
        lock_losses_seen++;
        if (lock_losses_seen > lock_losses_due)
          error($sformatf("lock loss counted, %0d due", lock_losses_due));
        unlocked_until = relock_until;
      end
      if (locked_before && !locked) lock_falls_seen++;
      if (locked && cycle < unlocked_until && !locked_before)
        error($sformatf("locked before cycle %0d, the end of the fourth sync frame",
                        unlocked_until));
      locked_before = locked;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus

  // Assert the reset between clk_480 edges and drop every command not yet due
  task automatic reset_unit(int unsigned hold_cycles);
    @(posedge clk_480);
    #0.5;
    rst_n = 1'b0;
    resets_applied++;
    while (expected.size() > 0 && latest_cycle(expected[$]) >= cycle) void'(expected.pop_back());
    unlocked_until = Never;
    relock_until = Never;
    repeat (hold_cycles) begin
      @(posedge clk_480);
      #0.5;
      cmd = 1'($urandom);
    end
    rst_n = 1'b1;
  endtask

  // Release cycle of a frame whose first bit is first sampled at the given clk_480 edge
  function automatic longint release_cycle(longint first_sample_edge);
    longint change_phase = (first_sample_edge - 1) % BcCycles;
    longint bc = (first_sample_edge - 1) / BcCycles + FrameBcs;
    if (change_phase > LastInPhaseChange) bc++;
    return bc * BcCycles + ReleasePhase;
  endfunction

  // Send the built stream with its first bit at a clk_480 edge of the given phase,
  // after at least gap cycles of idle line; stop before bit abort_bit
  task automatic send_stream(int unsigned phase, int unsigned gap, longint abort_bit = Never);
    int unsigned waited = 0;
    longint start_edge;
    longint abort_edge = Never;
    bit previous = 1'b0;
    bit seen_new[$];
    bit seen_old[$];
    bit any_new = 1'b0;
    bit any_old = 1'b0;

    @(negedge clk_480);
    while (waited < gap || (cycle + 1) % BcCycles != longint'(phase)) begin
      cmd = 1'b0;
      waited++;
      @(negedge clk_480);
    end
    start_edge = cycle + 1;
    if (abort_bit != Never) abort_edge = start_edge + SamplesPerBit * abort_bit;

    // Note which readings of a boundary edge the changed bits have shown up to each bit
    foreach (stream_bits[i]) begin
      if (stream_bits[i] != previous) begin
        if (stream_late[i]) any_old = 1'b1;
        else any_new = 1'b1;
      end
      previous = stream_bits[i];
      seen_new.push_back(any_new);
      seen_old.push_back(any_old);
    end
    previous = 1'b0;

    // Schedule the commands and the lock window
    foreach (stream_events[i]) begin
      cmd_event_t entry = stream_events[i];
      longint boundary = start_edge + SamplesPerBit * entry.when;
      longint last_bit = entry.when + longint'(FrameBits) - 1;
      entry.when = release_cycle(boundary);
      entry.when_old = release_cycle(boundary + 1);
      entry.new_allowed = seen_new[last_bit] || !seen_old[last_bit];
      entry.old_allowed = seen_old[last_bit];
      if (entry.when == entry.when_old) {entry.new_allowed, entry.old_allowed} = 2'b11;
      entry.lock += locks_started;
      if (earliest_cycle(entry) < abort_edge) expected.push_back(entry);
    end
    locks_started += stream_lock_losses + 1;
    bad_frames_due += stream_bad_frames;
    lock_losses_due += stream_lock_losses;
    unlocked_until = start_edge + SamplesPerBit * stream_lock_bit - 1;
    if (stream_relock_bit != Never)
      relock_until = start_edge + SamplesPerBit * stream_relock_bit - 1;

    // Drive three samples per bit, the first one late where chosen
    foreach (stream_bits[i]) begin
      if (longint'(i) == abort_bit) return;
      cmd = stream_late[i] ? previous : stream_bits[i];
      @(negedge clk_480);
      cmd = stream_bits[i];
      @(negedge clk_480);
      @(negedge clk_480);
      previous = stream_bits[i];
      bits_sent++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios

  function automatic void begin_scenario(string name);
    scenario_name = name;
    scenario_errors = 0;
    bad_frames_due = 0;
    bad_frames_seen = 0;
    lock_losses_due = 0;
    lock_losses_seen = 0;
    lock_falls_seen = 0;
    commands_seen = 0;
    edge_reads_new = 0;
    edge_reads_old = 0;
    $display("[tb_jr_cmd_phase] %s", name);
  endfunction

  // Check the counts once the stream and its tail are through
  function automatic void end_scenario();
    foreach (expected[i])
      error($sformatf("%s due in cycle %s still pending", describe(expected[i]), due_text(expected[i])));
    expected.delete();
    if (bad_frames_seen != bad_frames_due)
      error($sformatf("%0d bad frames counted, %0d due", bad_frames_seen, bad_frames_due));
    if (lock_losses_seen != lock_losses_due)
      error($sformatf("%0d lock losses counted, %0d due", lock_losses_seen, lock_losses_due));
    if (lock_falls_seen != lock_losses_seen)
      error($sformatf("lock fell %0d times with %0d lock losses", lock_falls_seen,
                      lock_losses_seen));
    if (scenario_errors == 0) begin
      scenarios_passed++;
      $display("=== %s: PASS, %0d commands%s", scenario_name, commands_seen, edge_text());
    end else begin
      scenarios_failed++;
      $display("=== %s: FAIL, %0d errors, %0d commands, %0d of %0d bad frames, %0d of %0d lock losses%s",
               scenario_name, scenario_errors, commands_seen, bad_frames_seen, bad_frames_due,
               lock_losses_seen, lock_losses_due, edge_text());
    end
  endfunction

  function automatic string edge_text();
    if (edge_reads_new + edge_reads_old == 0) return "";
    return $sformatf(", %0d taken as phase 4 and %0d as phase 5 at edge 12 f + 5", edge_reads_new,
                     edge_reads_old);
  endfunction

  // Reset, preamble, eight syncs and a random command stream under one late mode
  task automatic run_lock_and_commands(string name, int unsigned phase, syncs_e syncs,
                                       late_mode_e command_mode, int unsigned commands,
                                       int unsigned window = 8);
    begin_scenario(name);
    reset_unit($urandom_range(2, 20));
    clear_stream();
    case (syncs)
      SyncsLate: set_late(LateAll);
      SyncsRandom: set_late(LateRandom, 50);
      default: set_late(LateNone);
    endcase
    add_preamble();
    stream_lock_bit = syncs == SyncsSkewed ? add_lock_syncs_skewed() : add_lock_syncs();
    set_late(command_mode, 50, window);
    repeat (commands) add_random_command();
    set_late(LateNone);
    add_tail();
    send_stream(phase, $urandom_range(0, 24));
    end_scenario();
  endtask

  // Single bad frames between good commands, then four in a row and a fresh lock
  task automatic run_bad_frames(string name, int unsigned phase, late_mode_e command_mode);
    begin_scenario(name);
    reset_unit($urandom_range(2, 20));
    clear_stream();
    set_late(LateNone);
    add_preamble();
    stream_lock_bit = add_lock_syncs();
    set_late(command_mode);
    add_reg_write();

    // Invalid first symbol
    void'(append_frame({symbols[SymFirstInvalid+$urandom_range(0, 13)], data_symbol(3)}));
    stream_bad_frames++;
    add_trigger();

    // Invalid second symbol
    void'(append_frame({symbols[SymT1+6], symbols[SymFirstInvalid+$urandom_range(0, 13)]}));
    stream_bad_frames++;
    add_read();

    // Trigger with a tag base of 16 or more
    void'(append_frame({symbols[SymT1+8], data_symbol(5'($urandom_range(16, 31)))}));
    stream_bad_frames++;
    add_cal();

    // Continuation frame with no command open
    void'(append_frame({data_symbol(5), data_symbol(9)}));
    stream_bad_frames++;
    add_bcr();

    // Second symbol that does not fit a BC reset
    void'(append_frame({symbols[SymBcr], symbols[SymNoop]}));
    stream_bad_frames++;
    add_reg_read();

    // Register write cut by a no-op
    void'(append_frame({symbols[SymWrreg], data_symbol(17)}));
    add_noop();
    stream_bad_frames++;
    add_trigger();

    // Register read cut by a read request, which still acts
    void'(append_frame({symbols[SymRdreg], data_symbol(2)}));
    add_read();
    stream_bad_frames++;
    add_sync();

    // Register write cut by a sync frame
    void'(append_frame({symbols[SymWrreg], data_symbol(30)}));
    add_sync();
    stream_bad_frames++;
    add_reg_write();

    // Lose lock on four invalid frames, and send two more that must not count
    for (int i = 0; i < BadFramesToLoseLock + 2; i++)
      void'(append_frame({symbols[SymFirstInvalid+$urandom_range(0, 13)], data_symbol(1)}));
    stream_bad_frames += BadFramesToLoseLock;
    stream_lock_losses++;

    // Lock again and go on
    set_late(LateNone);
    add_preamble();
    stream_relock_bit = add_lock_syncs();
    set_late(command_mode);
    repeat (20) add_random_command();
    set_late(LateNone);
    add_tail();
    send_stream(phase, $urandom_range(0, 24));
    end_scenario();
  endtask

  // Several resets, some in mid-stream, each followed by a new lock and random traffic
  task automatic run_random(string name, int unsigned segments);
    longint abort_bit = Never;
    int unsigned phase;
    begin_scenario(name);
    for (int unsigned segment = 0; segment < segments; segment++) begin
      late_mode_e mode = late_mode_e'($urandom_range(0, 3));
      int unsigned window = coin() ? $urandom_range(1, 8) : $urandom_range(9, 200);
      int unsigned percent = $urandom_range(0, 100);
      abort_bit = Never;

      reset_unit($urandom_range(1, 40));
      clear_stream();

      // Line noise ahead of the preamble, whole BCs of it
      if ($urandom_range(0, 2) == 0) begin
        set_late(LateRandom, 50);
        repeat (4 * $urandom_range(1, 6)) append_bit(1'($urandom));
      end

      set_late(coin() ? mode : LateNone, percent, window);
      add_preamble();
      stream_lock_bit = $urandom_range(0, 3) == 0 ? add_lock_syncs_skewed() : add_lock_syncs();
      set_late(mode, percent, window);
      repeat ($urandom_range(20, 150)) add_random_command();
      set_late(LateNone);
      add_tail();

      // Cut one stream in three with the next reset
      if ($urandom_range(0, 2) == 0) abort_bit = longint'($urandom_range(0, stream_bits.size() - 1));
      phase = $urandom_range(0, PhasesPerBc - 1);
      $display("[tb_jr_cmd_phase] %s: segment %0d at phase %0d, %s, %0d bits%s", name, segment,
               phase, mode.name(),
               stream_bits.size(), abort_bit == Never ? "" : $sformatf(", cut at bit %0d", abort_bit));
      send_stream(phase, coin() ? 0 : $urandom_range(0, 60), abort_bit);
    end

    // Drop what a cut stream left due
    if (abort_bit != Never) reset_unit(2);
    end_scenario();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    int seed;

    // Take the seed from +seed=N, or else keep the one the simulator was started with
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end else begin
      seed = -1;
    end
    $display("[tb_jr_cmd_phase] seed %0d", seed);
    build_symbols();
    repeat (5) @(posedge clk_480);

    // Clean phases and fixed late choices at every phase of the frame start
    for (int unsigned phase = 0; phase < PhasesPerBc; phase++) begin
      run_lock_and_commands($sformatf("clean_s%0d", phase), phase, SyncsClean, LateNone, 40);
      run_lock_and_commands($sformatf("late_s%0d", phase), phase, SyncsLate, LateAll, 40);
      run_lock_and_commands($sformatf("late_commands_s%0d", phase), phase, SyncsClean, LateAll, 40);
      run_lock_and_commands($sformatf("random_late_s%0d", phase), phase, SyncsRandom, LateRandom,
                            40);
    end

    // Skewed syncs after reset, at every phase of the frame start
    for (int unsigned phase = 0; phase < PhasesPerBc; phase++)
      run_lock_and_commands($sformatf("skewed_syncs_s%0d", phase), phase, SyncsSkewed, LateNone,
                            30);
    for (int unsigned phase = 0; phase < 3; phase++) begin
      run_lock_and_commands($sformatf("skewed_syncs_late_s%0d", phase), phase, SyncsSkewed,
                            LateAll, 30);
      run_lock_and_commands($sformatf("skewed_syncs_random_s%0d", phase), phase, SyncsSkewed,
                            LateRandom, 60);
    end

    // Pick moving forward and back under traffic
    foreach (PickWindows[i])
      run_lock_and_commands($sformatf("pick_moves_w%0d", PickWindows[i]), i % 6, SyncsSkewed,
                            LateWindows, 120, PickWindows[i]);

    // Bad frames and lock loss
    run_bad_frames("bad_frames_clean", 1, LateNone);
    run_bad_frames("bad_frames_random", 3, LateRandom);
    run_bad_frames("bad_frames_windows", 6, LateWindows);

    // Random streams with resets
    for (int i = 0; i < 20; i++) run_random($sformatf("random_%0d", i), 4);

    reset_unit(4);
    $display("[tb_jr_cmd_phase] %0d bits sent, %0d resets", bits_sent, resets_applied);
    $display("tb_jr_cmd_phase: %0d passed, %0d failed", scenarios_passed, scenarios_failed);
    if (scenarios_failed != 0) $fatal(1, "tb_jr_cmd_phase failed");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    wait (cycle >= WatchdogCycles);
    $display("tb_jr_cmd_phase: watchdog expired after %0d cycles in %s", WatchdogCycles,
             scenario_name);
    $display("tb_jr_cmd_phase: %0d passed, %0d failed", scenarios_passed, scenarios_failed + 1);
    $fatal(1, "tb_jr_cmd_phase: hang");
  end

endmodule
