// Command decoder testbench

module tb_jr_cmd;

  import jr_pkg::*;

  `include "tb_cmd_stream.svh"

  localparam int unsigned WatchdogBcs = 200_000;
  localparam int unsigned MessagesMax = 20;
  localparam int unsigned DecodeBcs = 4;
  localparam int unsigned InPhaseLast = 3;
  localparam int unsigned LockFrames = 4;
  localparam int unsigned RunToLoseLock = 4;

  typedef enum int {
    EV_TRIGGER,
    EV_READ,
    EV_BCR,
    EV_WRITE,
    EV_RDREG,
    EV_CAL
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    int unsigned first;
    int unsigned second;
    int unsigned frame_edge;
    int unsigned bc;
  } cmd_event_t;

  // ---------------------------------------------------------------------------
  // Reference decoder, bit by bit from the stream

  class ref_decoder;
    bit          locked;
    int unsigned sync_count;
    longint      bit_count;
    longint      last_sync_bit;
    longint      frame_end_bit;
    logic [15:0] window;
    int unsigned edges[$];
    int unsigned open_kind;
    int unsigned address;
    int unsigned data;
    int unsigned bad_run;
    int unsigned bad_frames;
    int unsigned lock_losses;
    cmd_event_t  events[$];

    function new();
      reset();
    endfunction

    function void reset();
      locked = 1'b0;
      sync_count = 0;
      bit_count = 0;
      last_sync_bit = -100;
      frame_end_bit = 0;
      window = '0;
      edges.delete();
      open_kind = 0;
      bad_run = 0;
      bad_frames = 0;
      lock_losses = 0;
      events.delete();
    endfunction

    function void add(event_kind_e kind, int unsigned first, int unsigned second, int unsigned at_edge);
      cmd_event_t entry;
      entry.kind = kind;
      entry.first = first;
      entry.second = second;
      entry.frame_edge = at_edge;
      entry.bc = 0;
      events.push_back(entry);
    endfunction

    function void bad();
      bad_frames++;
      open_kind = 0;
      bad_run++;
      if (bad_run == RunToLoseLock) begin
        lock_losses++;
        locked = 1'b0;
        sync_count = 0;
        bad_run = 0;
      end
    endfunction

    function void frame(logic [15:0] bits, int unsigned at_edge);
      int first_index = symbol_index(bits[15:8]);
      int second_index = symbol_index(bits[7:0]);
      int unsigned first_value = (first_index >= 0) ? first_index : 0;
      int unsigned second_value = (second_index >= 0) ? second_index : 0;
      bit second_data = (second_index >= 0) && (second_index < 32);
      bit good;
      if (bits[15:8] == 8'hF0) begin
        good = (bits[7:0] == 8'h0F);
      end else if ((first_index >= 0) && (first_index < 32)) begin
        good = second_data && (open_kind != 0);
      end else if ((first_index >= int'(IndexTriggerFirst)) && (first_index < int'(IndexNoop))) begin
        good = second_data && (second_value < 16);
      end else if (first_index == IndexBcr) begin
        good = (second_index == IndexBcr);
      end else if (first_index == IndexNoop) begin
        good = (second_index == IndexNoop);
      end else if ((first_index >= int'(IndexReadL)) && (first_index <= int'(IndexCal))) begin
        good = second_data;
      end else begin
        good = 1'b0;
      end
      if (!good) begin
        bad();
        return;
      end
      bad_run = 0;
      if ((first_index >= int'(IndexTriggerFirst)) && (first_index < int'(IndexNoop))) begin
        add(EV_TRIGGER, first_value - IndexTriggerFirst + 1, second_value, at_edge);
      end else if ((first_index >= 0) && (first_index < 32)) begin
        case (open_kind)
          1: begin
            address = address | (first_value >> 2);
            data = ((first_value & 3) << 14) | (second_value << 9);
            open_kind = 2;
          end
          2: begin
            data = data | (first_value << 4) | (second_value >> 1);
            add(EV_WRITE, address, data, at_edge);
            open_kind = 0;
          end
          default: begin
            address = address | (first_value >> 2);
            add(EV_RDREG, address, 0, at_edge);
            open_kind = 0;
          end
        endcase
      end else begin
        if (open_kind != 0) begin
          bad_frames++;
          open_kind = 0;
        end
        if (first_index == IndexReadL) add(EV_READ, second_value, 0, at_edge);
        if (first_index == IndexReadH) add(EV_READ, 32 + second_value, 0, at_edge);
        if (first_index == IndexBcr) add(EV_BCR, 0, 0, at_edge);
        if (first_index == IndexCal) add(EV_CAL, second_value & 3, 0, at_edge);
        if (first_index == IndexWrreg) begin
          address = second_value << 3;
          open_kind = 1;
        end
        if (first_index == IndexRdreg) begin
          address = second_value << 3;
          open_kind = 3;
        end
      end
    endfunction

    function void push_bit(logic value, int unsigned at_edge);
      window = {window[14:0], value};
      edges.push_back(at_edge);
      if (edges.size() > FrameBits) void'(edges.pop_front());
      bit_count++;
      if (!locked) begin
        if (window == 16'hF00F) begin
          if ((sync_count != 0) && (bit_count - last_sync_bit == FrameBits)) begin
            sync_count++;
          end else begin
            sync_count = 1;
          end
          last_sync_bit = bit_count;
          if (sync_count == LockFrames) begin
            locked = 1'b1;
            frame_end_bit = bit_count;
            bad_run = 0;
            open_kind = 0;
          end
        end else if ((sync_count != 0) && (bit_count - last_sync_bit == FrameBits)) begin
          sync_count = 0;
        end
      end else if ((bit_count - frame_end_bit) % FrameBits == 0) begin
        frame(window, edges[0]);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Design

  logic                  rst_n;
  int unsigned           reset_release_edge = 0;

  `include "tb_cmd_front.svh"

  // ---------------------------------------------------------------------------
  // Checking

  ref_decoder  model = new();
  cmd_event_t  seen[$];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned seen_bad = 0;
  int unsigned seen_lock_loss = 0;
  int unsigned latest_on_time = 0;
  int          earliest_late = -1;
  int unsigned model_item = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MessagesMax) begin
      $display("ERROR at BC %0d phase %0d: %s", bc_now(), phase_now(), message);
    end
  endfunction

  // Feed the model every item the driver has started
  always @(negedge clk_480) begin
    sent_item_t item;
    while (model_item < sent_items.size()) begin
      item = sent_items[model_item];
      for (int unsigned index = 0; index < item.length; index++) begin
        model.push_bit(item.bits[item.length-1-index], item.start_edge + SamplesPerBit * index);
        track_bit(item.start_edge + SamplesPerBit * index, item.bits[item.length-1-index],
                  item.late[item.length-1-index], boundary_owner(item.late_mode));
      end
      model_item++;
    end
  end

  // Record design outputs
  always @(negedge clk_480) begin
    cmd_event_t entry;
    entry.bc = bc_now();
    entry.frame_edge = 0;
    entry.second = 0;
    if (trigger.valid) begin
      entry.kind = EV_TRIGGER;
      entry.first = trigger.pattern;
      entry.second = trigger.tag_base;
      seen.push_back(entry);
    end
    if (read_valid) begin
      entry.kind = EV_READ;
      entry.first = read_tag;
      seen.push_back(entry);
    end
    if (bcr) begin
      entry.kind = EV_BCR;
      entry.first = 0;
      seen.push_back(entry);
    end
    if (reg_request.write) begin
      entry.kind = EV_WRITE;
      entry.first = reg_request.addr;
      entry.second = reg_request.data;
      seen.push_back(entry);
    end
    if (reg_request.read) begin
      entry.kind = EV_RDREG;
      entry.first = reg_request.addr;
      seen.push_back(entry);
    end
    if (cal_valid) begin
      entry.kind = EV_CAL;
      entry.first = cal_mode;
      seen.push_back(entry);
    end
    if (bad_frame) seen_bad++;
    if (lock_loss) seen_lock_loss++;
  end

  // ---------------------------------------------------------------------------
  // Bit tracking: every bit of the stream must reach the framer exactly once
  //
  // A strobe is mapped to the bit on the line at the edge that took its sample, two edges before
  // the strobe. The first sample of a bit sits on the boundary when changes may come late, so it
  // counts for the bit that most boundary samples of the run read: the new bit when few changes
  // are late, the bit before when most are, and either when the share is random.

  typedef enum int {
    OWNER_THIS,
    OWNER_BEFORE,
    OWNER_EITHER
  } boundary_owner_e;

  localparam int unsigned StrobeSampleEdges = 2;
  localparam int unsigned LockCheckEdges = 2 * SamplesPerBit;

  int unsigned     bit_start[$];
  logic            bit_value[$];
  bit              bit_late[$];
  boundary_owner_e bit_owner[$];
  bit              tracking = 1'b0;
  int unsigned     track_origin = 0;
  bit              track_open = 1'b0;
  longint          track_low;
  longint          track_high;
  bit              resync_pending = 1'b0;
  longint          resync_bit;
  longint          bit_cursor = 0;
  int unsigned     strobes = 0;
  int unsigned     strobes_total = 0;
  int unsigned     track_errors = 0;
  int unsigned     moves_seen[3][3][2];
  bit              report_moves = 1'b0;

  function automatic boundary_owner_e boundary_owner(input late_mode_t mode);
    int unsigned late_of_four = $countones(mode.pattern);
    if (late_of_four == 4) return OWNER_BEFORE;
    if (mode.percent != 0) return OWNER_EITHER;
    if (late_of_four < 2) return OWNER_THIS;
    if (late_of_four > 2) return OWNER_BEFORE;
    return OWNER_EITHER;
  endfunction

  function automatic void track_reset();
    bit_start.delete();
    bit_value.delete();
    bit_late.delete();
    bit_owner.delete();
    track_open = 1'b0;
    resync_pending = 1'b0;
    bit_cursor = 0;
    strobes = 0;
  endfunction

  // Restart the check after a stretch of the line, which can give one bit a second strobe
  function automatic void track_bit(input int unsigned start, input logic value, input bit late,
                                    input boundary_owner_e owner);
    if ((bit_start.size() != 0) && (start != bit_start[$] + SamplesPerBit)) begin
      resync_pending = 1'b1;
      resync_bit = bit_start.size();
    end
    bit_start.push_back(start);
    bit_value.push_back(value);
    bit_late.push_back(late);
    bit_owner.push_back(owner);
  endfunction

  function automatic logic track_value(input longint index);
    return (index < 0) ? 1'b0 : bit_value[index];
  endfunction

  function automatic void track_fail(input string message);
    track_errors++;
    fail(message);
  endfunction

  // Map the sample edge to a bit; bits before the stream hold 0 and keep its timing
  function automatic void locate(input int unsigned sample_edge, output longint index,
                                 output bit first, output bit late,
                                 output boundary_owner_e owner);
    if ((bit_start.size() == 0) || (sample_edge <= bit_start[0])) begin
      longint offset = longint'(sample_edge) - 1 - longint'(track_origin);
      index = (offset >= 0) ? offset / SamplesPerBit : -((-offset + SamplesPerBit - 1) / SamplesPerBit);
      first = (offset - index * SamplesPerBit) == 0;
      late = 1'b0;
      owner = OWNER_EITHER;
      return;
    end
    if (bit_cursor >= bit_start.size()) bit_cursor = bit_start.size() - 1;
    while ((bit_cursor > 0) && (sample_edge <= bit_start[bit_cursor])) bit_cursor--;
    while ((bit_cursor + 1 < bit_start.size()) && (sample_edge > bit_start[bit_cursor+1])) begin
      bit_cursor++;
    end
    index = bit_cursor;
    first = (sample_edge == bit_start[bit_cursor] + 1);
    late = bit_late[bit_cursor];
    owner = bit_owner[bit_cursor];
  endfunction

  function automatic void check_strobe(input int unsigned sample_edge, input logic value);
    longint          index;
    bit              first;
    bit              late;
    boundary_owner_e owner;
    logic            line;
    longint          low;
    longint          high;
    longint          next_low;
    longint          next_high;

    locate(sample_edge, index, first, late, owner);
    strobes++;
    strobes_total++;

    // Check the value against the line at the sample edge
    line = (first && late) ? track_value(index - 1) : track_value(index);
    if (value !== line) begin
      track_fail($sformatf("strobe of edge %0d read %b, the line held %b (bit %0d)", sample_edge,
                           value, line, index));
    end

    // Check that the strobe takes the bit after the one before
    low  = index;
    high = index;
    if (first && (owner != OWNER_THIS)) low = index - 1;
    if (first && (owner == OWNER_BEFORE)) high = index - 1;
    if (resync_pending && (index >= resync_bit)) begin
      resync_pending = 1'b0;
      track_open = 1'b0;
    end
    if (!track_open) begin
      track_open = 1'b1;
      track_low  = low;
      track_high = high;
      return;
    end
    next_low  = (track_low + 1 > low) ? track_low + 1 : low;
    next_high = (track_high + 1 < high) ? track_high + 1 : high;
    if (next_low > next_high) begin
      if (low > track_high + 1) begin
        track_fail($sformatf("bit %0d never reached the framer (strobe of edge %0d took bit %0d)",
                             track_high + 1, sample_edge, low));
      end else begin
        track_fail($sformatf("bit %0d reached the framer twice (strobe of edge %0d)", high,
                             sample_edge));
      end
      next_low  = low;
      next_high = high;
    end
    track_low  = next_low;
    track_high = next_high;
  endfunction

  always @(negedge clk_480) begin
    if (tracking && u_cmd.sampler_frame_bit_valid) begin
      check_strobe(edge_now - StrobeSampleEdges, u_cmd.sampler_frame_bit);
    end
  end

  // Count the moves of the pick, by old and new pick and by whether the gap between them had
  // transitions in the window
  always @(negedge clk_480) begin
    int unsigned old_pick;
    int unsigned new_pick;
    int unsigned gap;
    bit          crossed;
    if (rst_n && u_cmd.u_sampler.pick_enable) begin
      old_pick = u_cmd.u_sampler.state.pick;
      new_pick = u_cmd.u_sampler.best;
      gap = (new_pick == (old_pick + 1) % SamplesPerBit) ? new_pick : old_pick;
      crossed = (u_cmd.u_sampler.state.count[gap] != 0);
      moves_seen[old_pick][new_pick][crossed]++;
      if (report_moves) begin
        $display("[tb_jr_cmd] edge %0d BC %0d: pick %0d to %0d, changes before gaps 0 to 2: %0d %0d %0d",
                 edge_now, bc_now(), old_pick, new_pick, u_cmd.u_sampler.state.count[0],
                 u_cmd.u_sampler.state.count[1], u_cmd.u_sampler.state.count[2]);
      end
    end
  end

  // Lock must be in place when the framer takes the first bit of the frame after the last sync
  task automatic check_lock_at(input int frame_id, input string step);
    fork
      begin
        int unsigned due;
        bit found = 1'b0;
        while (!found) begin
          @(negedge clk_480);
          foreach (sent_items[index]) begin
            if (sent_items[index].id == frame_id) begin
              found = 1'b1;
              due = sent_items[index].start_edge + LockCheckEdges;
            end
          end
        end
        while (edge_now < due) @(negedge clk_480);
        if (!locked) track_fail($sformatf("%s: no lock after eight sync frames", step));
      end
    join_none
  endtask

  // Compare events in order, with the BC each frame is decoded in
  task automatic compare_events();
    while ((seen.size() != 0) && (model.events.size() != 0)) begin
      cmd_event_t got = seen.pop_front();
      cmd_event_t want = model.events.pop_front();
      int unsigned frame_bc = want.frame_edge / EdgesPerBc;
      int unsigned frame_phase = want.frame_edge % EdgesPerBc;
      checks++;
      if ((got.kind != want.kind) || (got.first != want.first) || (got.second != want.second)) begin
        fail($sformatf("event %s %0h %0h, expected %s %0h %0h (frame at BC %0d phase %0d)",
                       got.kind.name(), got.first, got.second, want.kind.name(), want.first,
                       want.second, frame_bc, frame_phase));
      end else if (got.bc == frame_bc + DecodeBcs) begin
        if (frame_phase > latest_on_time) latest_on_time = frame_phase;
      end else if ((got.bc == frame_bc + DecodeBcs + 1) && (frame_phase > InPhaseLast)) begin
        if ((earliest_late < 0) || (int'(frame_phase) < earliest_late)) earliest_late = frame_phase;
      end else begin
        fail($sformatf("%s of frame at BC %0d phase %0d decoded in BC %0d", want.kind.name(),
                       frame_bc, frame_phase, got.bc));
      end
    end
  endtask

  // Let everything queued be sent and decoded, then compare
  task automatic settle(input string step);
    stream_drain();
    wait_bcs(8);
    compare_events();
    if ((seen.size() != 0) || (model.events.size() != 0)) begin
      fail($sformatf("%s: %0d unexpected and %0d missing events", step, seen.size(),
                     model.events.size()));
      seen.delete();
      model.events.delete();
    end
    if (seen_bad != model.bad_frames) begin
      fail($sformatf("%s: %0d bad frames, expected %0d", step, seen_bad, model.bad_frames));
      seen_bad = model.bad_frames;
    end
    if (seen_lock_loss != model.lock_losses) begin
      fail($sformatf("%s: %0d lock losses, expected %0d", step, seen_lock_loss,
                     model.lock_losses));
      seen_lock_loss = model.lock_losses;
    end
    if (locked != model.locked) begin
      fail($sformatf("%s: locked %0b, expected %0b", step, locked, model.locked));
    end
    $display("[tb_jr_cmd] %s: %0d events checked, %0d bad frames, %0d lock losses, %0d bits tracked, %0d errors",
             step, checks, model.bad_frames, model.lock_losses, strobes, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus

  // A gap of 0 to 2 delays the start by up to two edges, so that changes fall before that gap
  task automatic reset_and_start(input int unsigned phase, input int unsigned delay_ps,
                                 input int gap = -1);
    int unsigned origin;
    stream_on = 1'b0;
    tracking = 1'b0;
    stream_items.delete();
    cmd_line = 1'b0;
    rst_n = 1'b0;
    wait_bcs(2);

    // Clear the line again, as a late change of the last stream may have landed after it
    cmd_line = 1'b0;
    rst_n = 1'b1;
    reset_release_edge = edge_now;
    wait_bcs(6);
    model.reset();
    seen.delete();
    seen_bad = 0;
    seen_lock_loss = 0;
    sent_items.delete();
    model_item = 0;
    track_reset();
    stream_late_mode = LateNone;
    stream_idle = frame_noop();
    origin = (bc_now() + 2) * EdgesPerBc + phase;
    if (gap >= 0) begin
      while ((origin + 2 - reset_release_edge) % SamplesPerBit != gap) origin++;
    end
    stream_start(origin, delay_ps);
    track_origin = stream_origin;
    tracking = 1'b1;
  endtask

  // Gap of the sampler before which changes that are not late fall
  function automatic int unsigned boundary_gap();
    return (track_origin + 2 - reset_release_edge) % SamplesPerBit;
  endfunction

  task automatic send_syncs(input int unsigned count);
    repeat (count) void'(send_frame(frame_sync()));
  endtask

  task automatic send_write(input logic [7:0] address, input logic [15:0] data);
    void'(send_frame({symbol_code(IndexWrreg), sym_data(address[7:3])}));
    void'(send_frame({sym_data({address[2:0], data[15:14]}), sym_data(data[13:9])}));
    void'(send_frame({sym_data(data[8:4]), sym_data({data[3:0], 1'b0})}));
  endtask

  task automatic send_rdreg(input logic [7:0] address);
    void'(send_frame({symbol_code(IndexRdreg), sym_data(address[7:3])}));
    void'(send_frame({sym_data({address[2:0], 2'b00}), sym_data(0)}));
  endtask

  // One of each command
  task automatic send_command_set();
    void'(send_frame(frame_trigger(4'b1000, 4'd0)));
    void'(send_frame(frame_trigger(4'b1111, 4'd15)));
    void'(send_frame(frame_read(6'd5)));
    void'(send_frame(frame_read(6'd45)));
    send_write(8'hA5, 16'h5AC3);
    send_rdreg(8'h3C);
    void'(send_frame(frame_cal(5'd3)));
    void'(send_frame(frame_bcr()));
    void'(send_frame(frame_noop()));
    void'(send_frame(frame_sync()));
  endtask

  task automatic test_phases();
    for (int unsigned phase = 0; phase < EdgesPerBc; phase++) begin
      for (int unsigned delay = 0; delay < 3; delay++) begin
        reset_and_start(phase, 300 + 700 * delay);
        send_syncs(8);
        send_command_set();
        settle($sformatf("start phase %0d delay %0d ps", phase, 300 + 700 * delay));
      end
    end
  endtask

  task automatic test_every_command();
    reset_and_start(0, 700);
    send_syncs(8);
    for (int unsigned pattern = 1; pattern < 16; pattern++) begin
      for (int unsigned base = 0; base < 16; base++) begin
        void'(send_frame(frame_trigger(4'(pattern), 4'(base))));
      end
    end
    for (int unsigned tag = 0; tag < NumTags; tag++) void'(send_frame(frame_read(6'(tag))));
    for (int unsigned mode = 0; mode < 32; mode++) void'(send_frame(frame_cal(5'(mode))));
    for (int unsigned count = 0; count < 24; count++) begin
      send_write(8'($urandom), 16'($urandom));
      send_rdreg(8'($urandom));
    end
    send_write(8'hFF, 16'hFFFF);
    send_write(8'h00, 16'h0000);
    send_rdreg(8'hFF);
    void'(send_frame(frame_bcr()));
    void'(send_frame(frame_noop()));
    settle("every command");
  endtask

  // Every byte as first and as second symbol, each bad frame followed by a good one
  task automatic test_every_symbol();
    reset_and_start(1, 1100);
    send_syncs(8);
    for (int unsigned code = 0; code < 256; code++) begin
      void'(send_frame({8'(code), sym_data(7)}));
      void'(send_frame(frame_noop()));
      void'(send_frame({symbol_code(IndexReadL), 8'(code)}));
      void'(send_frame(frame_noop()));
      void'(send_frame({symbol_code(IndexBcr), 8'(code)}));
      void'(send_frame(frame_noop()));
      void'(send_frame({symbol_code(IndexTriggerFirst), 8'(code)}));
      void'(send_frame(frame_noop()));
    end
    settle("every symbol");
  endtask

  // Continuations, drops and trigger frames inside register commands
  task automatic test_multi_frame();
    reset_and_start(2, 500);
    send_syncs(8);
    void'(send_frame({sym_data(3), sym_data(4)}));
    void'(send_frame(frame_noop()));
    void'(send_frame({symbol_code(IndexWrreg), sym_data(5'h14)}));
    void'(send_frame(frame_trigger(4'b0101, 4'd9)));
    void'(send_frame(frame_trigger(4'b0011, 4'd2)));
    void'(send_frame({sym_data({3'b101, 2'b11}), sym_data(5'h0A)}));
    void'(send_frame(frame_trigger(4'b1000, 4'd7)));
    void'(send_frame({sym_data(5'h15), sym_data({4'hC, 1'b0})}));
    void'(send_frame({symbol_code(IndexRdreg), sym_data(5'h06)}));
    void'(send_frame(frame_trigger(4'b1111, 4'd1)));
    void'(send_frame({sym_data({3'b010, 2'b00}), sym_data(0)}));
    void'(send_frame({symbol_code(IndexWrreg), sym_data(5'h01)}));
    void'(send_frame(frame_read(6'd33)));
    void'(send_frame({sym_data(1), sym_data(2)}));
    void'(send_frame({symbol_code(IndexRdreg), sym_data(5'h02)}));
    void'(send_frame(frame_sync()));
    void'(send_frame({symbol_code(IndexWrreg), sym_data(5'h03)}));
    void'(send_frame({sym_data(1), sym_data(2)}));
    void'(send_frame(16'hC3C3));
    void'(send_frame({sym_data(1), sym_data(2)}));
    void'(send_frame({symbol_code(IndexRdreg), sym_data(5'h04)}));
    void'(send_frame(frame_cal(5'd1)));
    void'(send_frame(frame_trigger(4'b0001, 4'd0)));
    settle("multi-frame commands");
  endtask

  // Lock needs exactly four aligned sync frames, and loss exactly four bad frames in a row
  task automatic send_commands_without_sync();
    void'(send_frame(frame_trigger(4'b0110, 4'd3)));
    void'(send_frame(frame_read(6'd12)));
    send_write(8'h12, 16'hBEEF);
    void'(send_frame(frame_bcr()));
  endtask

  task automatic test_lock_rule();
    int unsigned checks_before;
    reset_and_start(0, 600);
    repeat (4) void'(send_frame(frame_noop()));
    send_syncs(3);
    send_commands_without_sync();
    send_syncs(2);
    send_bits(16'h0000, 5);
    send_syncs(2);
    send_commands_without_sync();
    send_syncs(3);
    void'(send_frame(frame_noop()));
    send_syncs(1);
    send_commands_without_sync();
    checks_before = checks;
    settle("three sync frames, or four broken by a shift or a frame, do not lock");
    if (checks != checks_before) fail("commands decoded without lock");
    send_syncs(4);
    send_commands_without_sync();
    repeat (3) begin
      repeat (3) void'(send_frame(16'hC3C3));
      void'(send_frame(frame_read(6'd17)));
    end
    settle("four sync frames lock, three bad frames in a row keep it");
    repeat (4) void'(send_frame(16'hE8E8));
    send_commands_without_sync();
    checks_before = checks;
    settle("four bad frames in a row lose lock");
    if (checks != checks_before) fail("commands decoded after loss of lock");
    send_syncs(4);
    send_commands_without_sync();
    settle("lock regained");
  endtask

  // Lose lock and regain it at every bit offset
  task automatic test_lock_offsets();
    for (int unsigned delay = 0; delay < 3; delay++) begin
      reset_and_start(delay, 200 + 750 * delay);
      send_syncs(8);
      send_command_set();
      for (int unsigned offset = 0; offset < FrameBits; offset++) begin
        if (offset != 0) send_bits(16'h0000, offset);
        repeat (RunToLoseLock) void'(send_frame(16'hC3C3));
        send_syncs(8);
        send_command_set();
        settle($sformatf("delay %0d ps, relock at offset %0d", 200 + 750 * delay, offset));
      end
    end
  endtask

  // Random frames of every kind
  task automatic test_random();
    reset_and_start(3, 900);
    send_syncs(8);
    for (int unsigned count = 0; count < 600; count++) begin
      int unsigned pick = $urandom_range(0, 99);
      if (pick < 25) begin
        void'(send_frame(frame_trigger(4'($urandom_range(1, 15)), 4'($urandom))));
      end else if (pick < 40) begin
        void'(send_frame(frame_read(6'($urandom))));
      end else if (pick < 50) begin
        send_write(8'($urandom), 16'($urandom));
      end else if (pick < 58) begin
        send_rdreg(8'($urandom));
      end else if (pick < 64) begin
        void'(send_frame(frame_cal(5'($urandom))));
      end else if (pick < 68) begin
        void'(send_frame(frame_bcr()));
      end else if (pick < 76) begin
        void'(send_frame({sym_data($urandom_range(0, 31)), sym_data($urandom_range(0, 31))}));
      end else if (pick < 84) begin
        void'(send_frame(16'($urandom)));
      end else if (pick < 88) begin
        void'(send_frame({8'($urandom), sym_data($urandom_range(0, 31))}));
      end else if (pick < 92) begin
        send_syncs(8);
      end else if (pick < 94) begin
        send_bits(16'($urandom), $urandom_range(1, 15));
        send_syncs(8);
      end else begin
        void'(send_frame(frame_noop()));
      end
    end
    send_syncs(8);
    settle("random frames");
  endtask

  // ---------------------------------------------------------------------------
  // Pick moves at a phase where bit boundaries meet clk_480 edges

  localparam int unsigned WindowEdges = 16 * SamplesPerBit;
  localparam logic [7:0] LatencyAddress = 8'h01;
  localparam late_mode_t LateFew = '{pattern: 4'b1000, percent: 0};
  localparam late_mode_t LateMost = '{pattern: 4'b0111, percent: 0};
  localparam late_mode_t LateHalf = '{pattern: 4'b0000, percent: 50};

  // Every bit changes, so that each window holds a clear share of late changes
  task automatic send_toggles(input int unsigned frames);
    repeat (frames) send_bits(16'hAAAA, FrameBits);
  endtask

  task automatic send_quiet(input int unsigned bits);
    while (bits != 0) begin
      int unsigned length = (bits > FrameBits) ? FrameBits : bits;
      send_bits(16'h0000, length);
      bits -= length;
    end
  endtask

  // Quiet bits so that the next item starts where a sampler window starts. The stream must be
  // idle on quiet frames, so that the next item starts at the next bit edge.
  task automatic send_quiet_to_window(input int unsigned edges_queued);
    int unsigned next_edge = edge_now + 1;
    int unsigned offset;
    while (((next_edge - stream_origin) % SamplesPerBit) != 0) next_edge++;
    next_edge += edges_queued;
    offset = (next_edge + 2 - reset_release_edge) % WindowEdges;
    send_quiet(FrameBits + ((WindowEdges - offset) % WindowEdges + SamplesPerBit - 1) / SamplesPerBit);
  endtask

  // Move the bit boundaries one cycle later while the line is quiet, so that the pick now sits on
  // the boundary, then send changes from the start of a window. The changes end in the middle of a
  // window, because a late last change at a window end would be counted alone in the next one.
  task automatic stretch_onto_boundary(input late_mode_t mode);
    stream_drain();
    send_quiet(FrameBits);
    send_stretch();
    stream_late_mode = mode;
    send_quiet_to_window(FrameBits * SamplesPerBit + 1);
    send_toggles(3);
    send_bits(16'h00AA, FrameBits / 2);
  endtask

  // Preamble, eight sync frames, then a BCR, a LATENCY write and two register reads
  task automatic send_power_up(input string step);
    int command_id;
    send_bits(16'h0005, 4);
    send_syncs(8);
    command_id = send_frame(frame_bcr());
    check_lock_at(command_id, step);
    send_write(LatencyAddress, 16'd160);
    send_rdreg(LatencyAddress);
    send_rdreg(8'h00);
  endtask

  function automatic void clear_moves();
    foreach (moves_seen[old_pick, new_pick, crossed]) moves_seen[old_pick][new_pick][crossed] = 0;
  endfunction

  function automatic void report_move_counts(input string step);
    for (int unsigned old_pick = 0; old_pick < SamplesPerBit; old_pick++) begin
      for (int unsigned new_pick = 0; new_pick < SamplesPerBit; new_pick++) begin
        if (new_pick == old_pick) continue;
        $display("[tb_jr_cmd] %s, pick %0d to %0d: %0d moves with a clean gap, %0d over changes",
                 step, old_pick, new_pick, moves_seen[old_pick][new_pick][0],
                 moves_seen[old_pick][new_pick][1]);
      end
    end
  endfunction

  task automatic test_pick_moves();
    clear_moves();
    report_moves = 1'b1;
    for (int gap = 0; gap < SamplesPerBit; gap++) begin
      string step = $sformatf("pick moves with changes before gap %0d", gap);
      reset_and_start(4, 700, gap);
      stream_idle = 16'h0000;

      // Clean moves between the picks for exact and for late first samples
      stream_late_mode = LateNone;
      send_toggles(3);
      stream_late_mode = LateAll;
      send_toggles(3);
      stream_late_mode = LateNone;
      send_toggles(3);

      // Moves off the boundary with changes in the gap, a step up and then a step down
      stretch_onto_boundary(LateFew);
      stretch_onto_boundary(LateMost);
      stream_late_mode = LateNone;
      send_toggles(3);

      stream_drain();
      stream_idle = frame_noop();
      stream_late_mode = LateHalf;
      send_power_up(step);
      settle(step);
    end

    report_moves = 1'b0;

    // Every move must have been made, with and without changes in the gap it steps over
    report_move_counts("pick moves");
    for (int unsigned old_pick = 0; old_pick < SamplesPerBit; old_pick++) begin
      for (int unsigned new_pick = 0; new_pick < SamplesPerBit; new_pick++) begin
        if (new_pick == old_pick) continue;
        for (int crossed = 0; crossed < 2; crossed++) begin
          if (moves_seen[old_pick][new_pick][crossed] == 0) begin
            fail($sformatf("no move of the pick from %0d to %0d %s", old_pick, new_pick,
                           crossed ? "over changes" : "with a clean gap"));
          end
        end
      end
    end
  endtask

  // Random phase, delay and share of late changes, from reset to the first commands
  task automatic test_late_sweep();
    clear_moves();
    for (int unsigned run = 0; run < 96; run++) begin
      int unsigned phase = $urandom_range(0, EdgesPerBc - 1);
      int unsigned delay = 100 * $urandom_range(2, 17);
      late_mode_t mode = LateHalf;
      string step;
      if (run % 4 == 3) mode.percent = $urandom_range(1, 100);
      reset_and_start(phase, delay);
      step = $sformatf("late sweep run %0d, start phase %0d, delay %0d ps, boundary gap %0d, %0d%% late",
                       run, phase, delay, boundary_gap(), mode.percent);
      stream_late_mode = mode;
      send_power_up(step);
      settle(step);
    end
    report_move_counts("late sweep");
  endtask

  // Stop a hung run
  initial begin
    wait_bcs(WatchdogBcs);
    $display("tb_jr_cmd: FAIL, watchdog expired after %0d BCs", WatchdogBcs);
    $fatal(1, "watchdog");
  end

  initial begin
    // Start high so the first reset is an edge
    rst_n = 1'b1;
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    $display("[tb_jr_cmd] start");
    test_phases();
    test_every_command();
    test_every_symbol();
    test_multi_frame();
    test_lock_rule();
    test_lock_offsets();
    test_random();
    test_pick_moves();
    test_late_sweep();
    $display("[tb_jr_cmd] frames in phase up to start phase %0d decode in BC f + 4; the first late phase is %0d",
             latest_on_time, earliest_late);
    if (latest_on_time < InPhaseLast) begin
      fail("a frame in phase was decoded late");
    end
    $display("[tb_jr_cmd] %0d strobes tracked, %0d bit errors", strobes_total, track_errors);
    if (errors == 0) begin
      $display("tb_jr_cmd: PASS, %0d events checked", checks);
    end else begin
      $display("tb_jr_cmd: FAIL, %0d errors in %0d events", errors, checks);
    end
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $fatal(1, "tb_jr_cmd failed");
    $finish;
  end

endmodule
