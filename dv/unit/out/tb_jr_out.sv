// Output unit testbench

module tb_jr_out;
  import jr_pkg::*;

  localparam time ClockPeriod = 2ns;
  localparam int unsigned WatchdogCycles = 600_000;
  localparam int unsigned MessagesMax = 20;
  localparam int unsigned QueueDepth = 128;
  localparam int unsigned SlotToFifoCycles = 4;
  localparam int unsigned LockBlocks = 32;
  localparam int unsigned ScramblerTapNear = 39;
  localparam int unsigned ScramblerTapFar = 58;
  localparam int unsigned StallLimit = 2000;
  localparam bit [7:0] RatioSteps[5] = '{8'd2, 8'd5, 8'd3, 8'd16, 8'd1};

  typedef bit [BlockBits-1:0] line_block_t;

  // Inputs seen by the unit in one cycle
  typedef struct {
    bit        enc_valid;
    block_t    enc_block;
    bit        cfg_valid;
    svc_word_t cfg_word;
    bit        mon_valid;
    svc_word_t mon_word;
    int        lanes;
    int        ratio;
    int        align_period;
    int        busy_high;
    int        busy_low;
  } cycle_inputs_t;

  // Outputs expected in one cycle
  typedef struct {
    bit                                 enc_ready;
    bit                                 busy;
    bit                                 cfg_ready;
    bit                                 mon_ready;
    logic [NumLanes-1:0][LaneWidth-1:0] lane_data;
  } cycle_outputs_t;

  typedef struct {
    longint      arrival;
    line_block_t bits;
  } lane_entry_t;

  // One block as the receiver decoded it
  typedef struct {
    block_t block;
    longint arrival;
  } rx_block_t;

  // ---------------------------------------------------------------------------
  // Block helpers

  function automatic block_t make_idle();
    block_t block;
    block.ctrl = 1'b1;
    block.payload = 64'(BlkTypeIdle);
    return block;
  endfunction

  function automatic block_t make_align(bit [1:0] lane, bit [1:0] lanes, bit [15:0] seq);
    block_t block;
    block.ctrl = 1'b1;
    block.payload = '0;
    block.payload[7:0] = BlkTypeAlign;
    block.payload[9:8] = lane;
    block.payload[11:10] = lanes;
    block.payload[31:16] = seq;
    return block;
  endfunction

  function automatic block_t make_service(svc_word_t word);
    block_t block;
    block.ctrl = 1'b1;
    block.payload = {word.value, word.index, 8'(word.kind), BlkTypeService};
    return block;
  endfunction

  function automatic bit is_generated(block_t block);
    return block.ctrl && (block.payload[7:0] == BlkTypeIdle || block.payload[7:0] == BlkTypeAlign
        || block.payload[7:0] == BlkTypeService);
  endfunction

  function automatic bit is_align(block_t block);
    return block.ctrl && block.payload[7:0] == BlkTypeAlign;
  endfunction

  function automatic int lanes_active(int lanes);
    return (lanes == 0) ? 1 : (lanes == 1) ? 2 : 4;
  endfunction

  function automatic string block_text(block_t block);
    return $sformatf("%s %016h", block.ctrl ? "ctrl" : "data", block.payload);
  endfunction

  // Classes of the bench live in its own file
  /* verilator lint_off DECLFILENAME */

  // ---------------------------------------------------------------------------
  // Transmit reference: block queue, busy, slots, scramblers and gearboxes

  class out_reference;
    block_t                                           queue         [       $];
    bit                                               active;
    bit                                               busy;
    int                                               cursor;
    int                                               credits;
    bit                                               restart;
    int                                               lanes_applied;
    int                                               align_count;
    int                                               seq;
    int                                               service_count;
    bit                                               stripe_align;
    bit          [                1:0]                stripe_lanes;
    int                                               stripe_count;
    bit          [               15:0]                stripe_seq;
    lane_entry_t                                      fifo          [NumLanes] [$];
    bit          [ScramblerTapFar-1:0]                scrambler     [NumLanes];
    bit                                               line_bits     [NumLanes] [$];
    bit                                               started;
    logic        [       NumLanes-1:0][LaneWidth-1:0] lane_data;
    longint                                           now;
    block_t                                           slots         [       $];
    int                                               takes;

    function new();
      reset();
    endfunction

    function void reset();
      queue.delete();
      active = 0;
      busy = 0;
      cursor = 0;
      credits = 2;
      restart = 1;
      lanes_applied = 0;
      align_count = 0;
      seq = 0;
      service_count = 0;
      started = 0;
      lane_data = '0;
      now = 0;
      takes = 0;
      slots.delete();
      for (int lane = 0; lane < NumLanes; lane++) begin
        fifo[lane].delete();
        line_bits[lane].delete();
        scrambler[lane] = '1;
      end
    endfunction

    // Scramble serially, one payload bit after the other
    function line_block_t scramble(int lane, block_t block);
      line_block_t bits;
      if (lane < 0 || lane >= NumLanes) $fatal(1, "reference: no lane %0d", lane);
      bits[0] = block.ctrl;
      bits[1] = !block.ctrl;
      for (int index = 0; index < PayloadBits; index++) begin
        bit scrambled;
        scrambled = block.payload[index] ^ scrambler[lane][ScramblerTapNear-1]
            ^ scrambler[lane][ScramblerTapFar-1];
        scrambler[lane] = {scrambler[lane][ScramblerTapFar-2:0], scrambled};
        bits[2+index] = scrambled;
      end
      return bits;
    endfunction

    function bit head_ready(int lane);
      if (lane < 0 || lane >= NumLanes) $fatal(1, "reference: no lane %0d", lane);
      return fifo[lane].size() > 0 && fifo[lane][0].arrival <= now;
    endfunction

    function void step(cycle_inputs_t in, output cycle_outputs_t out);
      int level;
      bit start;
      bit decide;
      bit take;
      bit all_ready;

      level = queue.size();
      out.enc_ready = active && level < QueueDepth;
      out.busy = busy;
      out.cfg_ready = 0;
      out.mon_ready = 0;
      out.lane_data = lane_data;

      // Stripe start
      start = active && cursor == 0 && credits > 0;
      decide = start || cursor != 0;
      if (start) begin
        bit restarting;
        int base;
        int last;
        restarting = restart || (in.lanes != lanes_applied);
        base = restarting ? 0 : align_count;
        last = (in.align_period < 2) ? 1 : in.align_period - 1;
        stripe_align = base == 0;
        align_count = (base >= last) ? 0 : base + 1;
        stripe_lanes = 2'(in.lanes);
        stripe_count = lanes_active(in.lanes);
        stripe_seq = 16'(seq);
        if (stripe_align) seq = (seq + 1) % 65536;
        if (restarting) service_count = 0;
        restart = 0;
        lanes_applied = in.lanes;
      end

      // Slot of this cycle
      if (decide) begin
        line_block_t bits;
        if (cursor >= stripe_count) begin
          bits = '0;
        end else begin
          block_t block;
          int last;
          bit reserved;
          bit pending;
          // Reserve the slot after R - 1 slots since the last reserved one, R taken now
          last = (in.ratio < 2) ? 1 : in.ratio - 1;
          reserved = service_count >= last;
          service_count = reserved ? 0 : service_count + 1;
          pending = in.cfg_valid || in.mon_valid;
          if (stripe_align) begin
            block = make_align(2'(cursor), stripe_lanes, stripe_seq);
          end else if ((reserved && pending) || (level == 0 && pending)) begin
            if (in.cfg_valid) begin
              block = make_service(in.cfg_word);
              out.cfg_ready = 1;
            end else begin
              block = make_service(in.mon_word);
              out.mon_ready = 1;
            end
          end else if (level > 0) begin
            block = queue.pop_front();
          end else begin
            block = make_idle();
          end
          slots.push_back(block);
          bits = scramble(cursor, block);
        end
        fifo[cursor].push_back('{now + longint'(SlotToFifoCycles), bits});
        cursor = (cursor + 1) % NumLanes;
      end

      // Gearboxes
      all_ready = 1;
      for (int lane = 0; lane < NumLanes; lane++) begin
        all_ready &= head_ready(lane);
      end
      take = started && line_bits[0].size() < LaneWidth;
      if (take) begin
        takes++;
        for (int lane = 0; lane < NumLanes; lane++) begin
          lane_entry_t entry;
          if (!head_ready(lane)) begin
            $fatal(1, "reference: lane %0d has no block at a take", lane);
          end
          entry = fifo[lane].pop_front();
          for (int index = 0; index < BlockBits; index++) begin
            line_bits[lane].push_back(entry.bits[index]);
          end
        end
      end
      if (started) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          for (int index = 0; index < LaneWidth; index++) begin
            lane_data[lane][index] = line_bits[lane].pop_front();
          end
        end
      end
      started = started || all_ready;
      credits = credits - int'(start) + int'(take);

      // Queue and busy
      if (in.enc_valid && out.enc_ready) begin
        queue.push_back(in.enc_block);
      end
      if (level >= in.busy_high) begin
        busy = 1;
      end else if (level <= in.busy_low) begin
        busy = 0;
      end
      active = 1;
      now++;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Receiver: block lock, descrambling and deskew by alignment blocks

  class out_receiver;
    rx_block_t lane_blocks         [NumLanes] [$];
    block_t    stream              [       $];
    block_t    deskew              [NumLanes] [$];
    int        capacity;
    bit        aligned;
    int        stripe_lanes;
    int        stripe_count;
    int        dropped;
    int        overflows;
    int        mismatches;
    int        align_stripes;
    int        stripes_since_align;
    int        period_errors;
    int        seq_errors;
    int        expected_period;
    int        last_seq;
    int        first_seq;

    function void clear();
      stream.delete();
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_blocks[lane].delete();
        deskew[lane].delete();
      end
      aligned = 0;
      dropped = 0;
      overflows = 0;
      mismatches = 0;
      align_stripes = 0;
      stripes_since_align = 0;
      period_errors = 0;
      seq_errors = 0;
      last_seq = -1;
      first_seq = -1;
    endfunction

    // Find block lock from sync headers, then descramble every locked block
    function void decode_lane(int lane, ref bit bits[$], input int delay_bits);
      bit [ScramblerTapFar-1:0] history;
      int position;
      int total;
      bit locked;
      int last_bit;
      if (lane < 0 || lane >= NumLanes) $fatal(1, "receiver: no lane %0d", lane);
      history = '1;
      position = 0;
      total = bits.size() + delay_bits;
      locked = 0;
      while (position + BlockBits <= total) begin
        if (!locked) begin
          for (
              int candidate = position; candidate + BlockBits * LockBlocks <= total; candidate++
          ) begin
            bit good;
            good = 1;
            for (int block = 0; block < LockBlocks && good; block++) begin
              int header;
              header = candidate + block * BlockBits;
              good   = line_bit(bits, header, delay_bits) != line_bit(bits, header + 1, delay_bits);
            end
            if (good) begin
              position = candidate;
              locked   = 1;
              break;
            end
          end
          if (!locked) break;
        end
        if (line_bit(bits, position, delay_bits) == line_bit(bits, position + 1, delay_bits)) begin
          locked = 0;
          continue;
        end
        begin
          rx_block_t received;
          received.block.ctrl = line_bit(bits, position, delay_bits);
          for (int index = 0; index < PayloadBits; index++) begin
            bit scrambled;
            scrambled = line_bit(bits, position + 2 + index, delay_bits);
            received.block.payload[index] = scrambled ^ history[ScramblerTapNear-1]
                ^ history[ScramblerTapFar-1];
            history = {history[ScramblerTapFar-2:0], scrambled};
          end
          last_bit = position + int'(BlockBits) - 1;
          received.arrival = longint'(last_bit) / longint'(LaneWidth);
          lane_blocks[lane].push_back(received);
        end
        position += BlockBits;
      end
    endfunction

    function bit line_bit(ref bit bits[$], input int position, input int delay_bits);
      if (position < delay_bits) return 0;
      return bits[position-delay_bits];
    endfunction

    // Align all lanes on one alignment sequence number
    function bit try_align();
      forever begin
        int seq;
        int count;
        bit retry;
        while (deskew[0].size() > 0 && !is_align(
            deskew[0][0]
        )) begin
          void'(deskew[0].pop_front());
          dropped++;
        end
        if (deskew[0].size() == 0) return 0;
        seq   = int'(deskew[0][0].payload[31:16]);
        count = lanes_active(int'(deskew[0][0].payload[11:10]));
        retry = 0;
        for (int lane = 1; lane < count && !retry; lane++) begin
          while (deskew[lane].size() > 0 && !(is_align(
              deskew[lane][0]
          ) && int'(deskew[lane][0].payload[31:16]) == seq)) begin
            if (is_align(
                    deskew[lane][0]
                ) && 16'(int'(deskew[lane][0].payload[31:16]) - seq) < 16'h8000) begin
              void'(deskew[0].pop_front());
              dropped++;
              retry = 1;
              break;
            end
            void'(deskew[lane].pop_front());
            dropped++;
          end
          if (!retry && deskew[lane].size() == 0) return 0;
        end
        if (!retry) begin
          aligned = 1;
          stripe_count = count;
          stripe_lanes = int'(deskew[0][0].payload[11:10]);
          return 1;
        end
      end
    endfunction

    // Take whole stripes while every lane has one
    function void drain();
      forever begin
        block_t stripe[NumLanes];
        if (!aligned && !try_align()) return;
        if (deskew[0].size() == 0) return;
        if (is_align(deskew[0][0]) && int'(deskew[0][0].payload[11:10]) != stripe_lanes) begin
          aligned = 0;
          continue;
        end
        for (int lane = 1; lane < stripe_count; lane++) begin
          if (deskew[lane].size() == 0) return;
        end
        for (int lane = 0; lane < stripe_count; lane++) begin
          stripe[lane] = deskew[lane].pop_front();
        end
        if (is_align(stripe[0])) begin
          for (int lane = 0; lane < stripe_count; lane++) begin
            if (!is_align(
                    stripe[lane]
                ) || stripe[lane].payload[31:16] != stripe[0].payload[31:16] ||
                    int'(stripe[lane].payload[9:8]) != lane ||
                    stripe[lane].payload[11:10] != stripe[0].payload[11:10]) begin
              mismatches++;
            end
          end
          if (last_seq >= 0 && int'(stripe[0].payload[31:16]) != (last_seq + 1) % 65536) begin
            seq_errors++;
          end
          if (expected_period > 0 && align_stripes > 0 && stripes_since_align != expected_period)
          begin
            period_errors++;
          end
          last_seq = int'(stripe[0].payload[31:16]);
          if (first_seq < 0) first_seq = last_seq;
          align_stripes++;
          stripes_since_align = 0;
        end else begin
          for (int lane = 1; lane < stripe_count; lane++) begin
            if (is_align(stripe[lane])) mismatches++;
          end
        end
        stripes_since_align++;
        for (int lane = 0; lane < stripe_count; lane++) begin
          stream.push_back(stripe[lane]);
        end
      end
    endfunction

    // Decode every lane, then deskew in order of arrival
    function void run(ref bit bits[NumLanes][$], input int delay_lane, input int delay_blocks,
                      input int deskew_capacity, input int period);
      int next[NumLanes];
      clear();
      capacity = deskew_capacity;
      // A negative period skips the check; periods below 2 act as 2
      expected_period = (period < 0) ? 0 : (period < 2) ? 2 : period;
      for (int lane = 0; lane < NumLanes; lane++) begin
        decode_lane(lane, bits[lane], (lane == delay_lane) ? delay_blocks * BlockBits : 0);
        next[lane] = 0;
      end
      forever begin
        int pick;
        pick = -1;
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (next[lane] < lane_blocks[lane].size() && (pick < 0
              || lane_blocks[lane][next[lane]].arrival < lane_blocks[pick][next[pick]].arrival))
          begin
            pick = lane;
          end
        end
        if (pick < 0) break;
        deskew[pick].push_back(lane_blocks[pick][next[pick]].block);
        next[pick]++;
        if (capacity > 0 && deskew[pick].size() > capacity) begin
          overflows++;
          void'(deskew[pick].pop_front());
        end
        drain();
      end
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

  // ---------------------------------------------------------------------------
  // Bench

  logic                                       clk;
  // The checkers read the reset in disable iff as well as the flops
  /* verilator lint_off SYNCASYNCNET */
  logic                                       rst_n;
  /* verilator lint_on SYNCASYNCNET */
  periph_cfg_t                                cfg;
  logic                                       enc_valid;
  block_t                                     enc_block;
  logic                                       enc_ready;
  logic                                       evb_busy;
  logic                                       cfg_busy;
  logic                                       busy;
  logic                                       cfg_svc_valid;
  svc_word_t                                  cfg_svc;
  logic                                       cfg_svc_ready;
  logic                                       mon_svc_valid;
  svc_word_t                                  mon_svc;
  logic                                       mon_svc_ready;
  logic         [NumLanes-1:0][LaneWidth-1:0] lane_data;

  out_reference                               reference;
  out_receiver                                receiver;
  bit                                         line_bits       [NumLanes] [$];
  block_t                                     pushed          [       $];
  svc_word_t                                  services        [       $];

  longint                                     cycle;
  int                                         errors;
  int                                         phase_errors;
  int                                         checks;
  int                                         phases_passed;
  int                                         phases_failed;
  int                                         busy_rises;
  int                                         full_cycles;
  int                                         stall_cycles;
  int                                         enc_rate;
  int                                         cfg_rate;
  int                                         mon_rate;
  int                                         burst_length;
  int                                         burst_gap;
  int                                         monitor_index;
  bit                                         expect_progress;
  bit                                         release_request;
  bit                                         enc_taken;
  bit                                         cfg_taken;
  bit                                         mon_taken;

  bit                                         bench_ready;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  jr_out dut (
      .clk_480_i          (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .enc_out_valid_i    (enc_valid),
      .enc_out_block_i    (enc_block),
      .out_enc_ready_o    (enc_ready),
      .out_evb_busy_o     (evb_busy),
      .out_cfg_busy_o     (cfg_busy),
      .busy_o             (busy),
      .cfg_out_svc_valid_i(cfg_svc_valid),
      .cfg_out_svc_i      (cfg_svc),
      .out_cfg_svc_ready_o(cfg_svc_ready),
      .mon_out_svc_valid_i(mon_svc_valid),
      .mon_out_svc_i      (mon_svc),
      .out_mon_svc_ready_o(mon_svc_ready),
      .lane_data_o        (lane_data)
  );

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("tb_jr_out: watchdog expired after %0d cycles", WatchdogCycles);
    $display("FAIL: %0d passed, %0d failed", phases_passed, phases_failed + 1);
    $fatal(1, "tb_jr_out: hang");
  end

  function automatic void fail(string message);
    errors++;
    phase_errors++;
    if (errors <= MessagesMax) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic block_t random_block();
    block_t block;
    block.payload = {$urandom(), $urandom()};
    block.ctrl = ($urandom_range(0, 3) == 0);
    if (block.ctrl) begin
      block.payload[7:0] = ($urandom_range(0, 1) == 0) ? BlkTypeEventStart : BlkTypeEventEnd;
    end
    return block;
  endfunction

  function automatic svc_word_t random_register_read();
    svc_word_t word;
    word.kind  = SVC_REG_READ;
    word.index = 16'($urandom_range(0, 255));
    word.value = 32'($urandom_range(0, 65535));
    return word;
  endfunction

  function automatic svc_word_t next_monitor_word();
    svc_word_t word;
    word.kind = SVC_MONITOR;
    word.index = 16'(monitor_index);
    word.value = $urandom();
    monitor_index = (monitor_index + 1) % 64;
    return word;
  endfunction

  function automatic cycle_inputs_t sample_inputs();
    cycle_inputs_t in;
    in.enc_valid = enc_valid;
    in.enc_block = enc_block;
    in.cfg_valid = cfg_svc_valid;
    in.cfg_word = cfg_svc;
    in.mon_valid = mon_svc_valid;
    in.mon_word = mon_svc;
    in.lanes = int'(cfg.lanes);
    in.ratio = int'(cfg.service_ratio);
    in.align_period = int'(cfg.align_period);
    in.busy_high = int'(cfg.busy_high);
    in.busy_low = int'(cfg.busy_low);
    return in;
  endfunction

  // Release reset at a falling edge, before that edge's checks
  function automatic void release_unit();
    rst_n = 1'b1;
    reference.reset();
    for (int lane = 0; lane < NumLanes; lane++) line_bits[lane].delete();
    pushed.delete();
    services.delete();
    monitor_index = 0;
  endfunction

  // Check the outputs of this cycle and advance the reference
  function automatic void check_cycle();
    cycle_inputs_t  in;
    cycle_outputs_t expected;
    cycle++;
    if (release_request) begin
      release_request = 0;
      release_unit();
    end
    if (!rst_n) begin
      checks++;
      if (lane_data !== '0 || enc_ready !== 1'b0 || cfg_svc_ready !== 1'b0
          || mon_svc_ready !== 1'b0) begin
        fail("outputs active in reset");
      end
      reference.reset();
    end else begin
      in = sample_inputs();
      reference.step(in, expected);
      checks++;
      if (enc_ready !== expected.enc_ready) begin
        fail($sformatf("enc ready %b, expected %b", enc_ready, expected.enc_ready));
      end
      if (busy !== expected.busy || evb_busy !== expected.busy || cfg_busy !== expected.busy) begin
        fail($sformatf("busy %b, expected %b", busy, expected.busy));
      end
      if (cfg_svc_ready !== expected.cfg_ready || mon_svc_ready !== expected.mon_ready) begin
        fail($sformatf(
             "service ready cfg %b mon %b, expected %b %b",
             cfg_svc_ready,
             mon_svc_ready,
             expected.cfg_ready,
             expected.mon_ready
             ));
      end
      if (lane_data !== expected.lane_data) begin
        fail($sformatf("lane data %h, expected %h", lane_data, expected.lane_data));
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        for (int index = 0; index < LaneWidth; index++) begin
          line_bits[lane].push_back(lane_data[lane][index]);
        end
      end
      if (busy && !reference.busy) busy_rises++;
      if (!enc_ready) full_cycles++;
    end

    // Transfers happen at the next rising edge
    enc_taken = rst_n && enc_valid && enc_ready;
    cfg_taken = rst_n && cfg_svc_valid && cfg_svc_ready;
    mon_taken = rst_n && mon_svc_valid && mon_svc_ready;
  endfunction

  // Move the sources after the rising edge that makes the transfers
  function automatic void move_sources();
    if (enc_taken) begin
      pushed.push_back(enc_block);
      enc_valid = 1'b0;
      stall_cycles = 0;
    end else if (enc_valid) begin
      stall_cycles++;
      if (expect_progress && stall_cycles > StallLimit) begin
        fail("encoder blocked too long");
        stall_cycles = 0;
      end
    end
    if (cfg_taken) begin
      services.push_back(cfg_svc);
      cfg_svc_valid = 1'b0;
    end
    if (mon_taken) begin
      services.push_back(mon_svc);
      mon_svc_valid = 1'b0;
    end
    if (!enc_valid) begin
      bit offer;
      if (burst_length > 0) begin
        longint burst_period;
        burst_period = longint'(burst_length) + longint'(burst_gap);
        offer = (cycle % burst_period) < longint'(burst_length);
      end else begin
        offer = $urandom_range(0, 99) < enc_rate;
      end
      if (offer) begin
        enc_valid = 1'b1;
        enc_block = random_block();
      end
    end
    if (!cfg_svc_valid && $urandom_range(0, 999) < cfg_rate) begin
      cfg_svc_valid = 1'b1;
      cfg_svc = random_register_read();
    end
    if (!mon_svc_valid && $urandom_range(0, 99) < mon_rate) begin
      mon_svc_valid = 1'b1;
      mon_svc = next_monitor_word();
    end
  endfunction

  // Start checking once the bench is set up, since the clock may show an edge at time 0
  always @(negedge clk) begin
    if (bench_ready) check_cycle();
  end

  always @(posedge clk) begin
    if (bench_ready) begin
      #(ClockPeriod / 4);
      move_sources();
    end
  end

  // Let one cycle pass; the bench then acts after the sources have moved
  task automatic tick();
    @(posedge clk);
    #(ClockPeriod * 3 / 8);
  endtask

  // Reset the unit and the references, then release it at a falling edge
  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    release_request = 1;
  endtask

  // Compare the stream seen by the receiver with the sources and the reference
  task automatic check_epoch(string name, int period, int tail_allowance);
    int queue_seen;
    int service_seen;
    int missing;
    receiver.run(line_bits, -1, 0, 0, period);
    if (receiver.stream.size() > reference.slots.size()) begin
      fail($sformatf(
           "%s: receiver has %0d blocks, reference %0d",
           name,
           receiver.stream.size(),
           reference.slots.size()
           ));
    end
    missing = reference.slots.size() - receiver.stream.size();
    if (missing > tail_allowance) begin
      fail($sformatf("%s: %0d slots missing at the receiver", name, missing));
      for (int lane = 0; lane < NumLanes; lane++) begin
        $display("  lane %0d: %0d blocks decoded, %0d waiting in deskew", lane,
                 receiver.lane_blocks[lane].size(), receiver.deskew[lane].size());
      end
    end
    queue_seen   = 0;
    service_seen = 0;
    for (int index = 0; index < receiver.stream.size(); index++) begin
      block_t block;
      block = receiver.stream[index];
      if (index < reference.slots.size() && block != reference.slots[index]) begin
        fail($sformatf(
             "%s: slot %0d is %s, expected %s",
             name,
             index,
             block_text(
                 block
             ),
             block_text(
                 reference.slots[index]
             )
             ));
      end
      if (!is_generated(block)) begin
        if (queue_seen >= pushed.size() || block != pushed[queue_seen]) begin
          fail($sformatf("%s: queued block %0d out of order", name, queue_seen));
        end
        queue_seen++;
      end else if (block.payload[7:0] == BlkTypeService) begin
        if (service_seen >= services.size() || block != make_service(services[service_seen])) begin
          fail($sformatf("%s: service block %0d does not match", name, service_seen));
        end
        service_seen++;
      end
    end
    if (receiver.stream.size() > 0 && receiver.first_seq != 0) begin
      fail($sformatf("%s: first alignment sequence number %0d", name, receiver.first_seq));
    end
    if (receiver.dropped != 0 || receiver.mismatches != 0 || receiver.seq_errors != 0
        || receiver.period_errors != 0) begin
      fail($sformatf(
           "%s: receiver dropped %0d, mismatched %0d, seq errors %0d, period errors %0d",
           name,
           receiver.dropped,
           receiver.mismatches,
           receiver.seq_errors,
           receiver.period_errors
           ));
    end
    checks += receiver.stream.size();
    $display(
        "[tb_jr_out] %s: %0d slots received, %0d queued blocks, %0d service words, %0d alignment stripes",
        name, receiver.stream.size(), queue_seen, service_seen, receiver.align_stripes);
  endtask

  task automatic configure(bit [1:0] lanes, bit [7:0] ratio, bit [7:0] period, bit [7:0] high,
                           bit [7:0] low);
    cfg.lanes = lanes;
    cfg.service_ratio = ratio;
    cfg.align_period = period;
    cfg.busy_high = high;
    cfg.busy_low = low;
  endtask

  task automatic traffic(int enc, int cfg_permille, int mon);
    enc_rate = enc;
    cfg_rate = cfg_permille;
    mon_rate = mon;
    burst_length = 0;
    burst_gap = 0;
  endtask

  task automatic begin_phase(string name);
    phase_errors = 0;
    expect_progress = 1;
    stall_cycles = 0;
    busy_rises = 0;
    full_cycles = 0;
    $display("[tb_jr_out] phase %s", name);
  endtask

  task automatic end_phase(string name);
    if (phase_errors == 0) begin
      phases_passed++;
      $display("[tb_jr_out] phase %s passed", name);
    end else begin
      phases_failed++;
      $display("[tb_jr_out] phase %s FAILED with %0d errors", name, phase_errors);
    end
  endtask

  // One configuration run from reset
  task automatic run_basic(string name, bit [1:0] lanes, bit [7:0] ratio, bit [7:0] period,
                           bit [7:0] high, bit [7:0] low, int enc, int cfg_permille, int mon,
                           int cycles);
    begin_phase(name);
    configure(lanes, ratio, period, high, low);
    traffic(enc, cfg_permille, mon);
    reset_unit($urandom_range(2, 6));
    repeat (cycles) tick();
    check_epoch(name, int'(period), 24);
    end_phase(name);
  endtask

  // Deskew with one lane late by 1 to ALIGN_PERIOD / 2 - 1 blocks
  task automatic run_skew(bit [1:0] lanes, bit [7:0] period, int cycles);
    string name;
    block_t reference_stream[$];
    int capacity;
    capacity = int'(period) / 2;
    name = $sformatf("skew lanes=%0d period=%0d", lanes_active(int'(lanes)), period);
    begin_phase(name);
    configure(lanes, 8, period, 200, 100);
    traffic(70, 20, 0);
    reset_unit(3);
    repeat (cycles) tick();
    check_epoch(name, int'(period), 24);
    receiver.run(line_bits, -1, 0, capacity, int'(period));
    reference_stream = receiver.stream;
    for (int delay = 1; delay < capacity; delay++) begin
      int late_lane;
      int compare;
      late_lane = $urandom_range(0, lanes_active(int'(lanes)) - 1);
      receiver.run(line_bits, late_lane, delay, capacity, int'(period));
      compare = receiver.stream.size();
      if (compare + lanes_active(int'(lanes)) * (delay + 1) < reference_stream.size()) begin
        fail($sformatf(
             "%s: delay %0d on lane %0d lost blocks (%0d of %0d)",
             name,
             delay,
             late_lane,
             compare,
             reference_stream.size()
             ));
      end
      for (int index = 0; index < compare && index < reference_stream.size(); index++) begin
        if (receiver.stream[index] != reference_stream[index]) begin
          fail($sformatf(
               "%s: delay %0d on lane %0d, block %0d out of order", name, delay, late_lane, index));
          break;
        end
      end
      if (receiver.overflows != 0 || receiver.dropped != 0) begin
        fail($sformatf(
             "%s: delay %0d on lane %0d overflowed the deskew buffer", name, delay, late_lane));
      end
      checks++;
    end
    $display("[tb_jr_out] %s: recovered the block order for delays 1 to %0d", name, capacity - 1);
    end_phase(name);
  endtask

  initial begin
    int seed;
    // Take the seed from +seed=N, or else keep the one the simulator was started with
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end else begin
      seed = -1;
    end
    $display("[tb_jr_out] seed %0d", seed);
    // Give the asynchronous reset an edge before the first clock edge
    rst_n = 1'b1;
    #(ClockPeriod / 8);
    rst_n = 1'b0;
    reference = new();
    receiver = new();
    cfg = '0;
    enc_valid = 1'b0;
    enc_block = '0;
    cfg_svc_valid = 1'b0;
    cfg_svc = '0;
    mon_svc_valid = 1'b0;
    mon_svc = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    phases_passed = 0;
    phases_failed = 0;
    stall_cycles = 0;
    monitor_index = 0;
    release_request = 0;
    enc_taken = 0;
    cfg_taken = 0;
    mon_taken = 0;

    bench_ready = 1'b1;

    // Lane counts and service ratios
    run_basic("one lane", 0, 16, 64, 48, 16, 30, 10, 0, 3000);
    run_basic("two lanes", 1, 4, 8, 48, 16, 50, 20, 100, 3000);
    run_basic("four lanes", 2, 2, 16, 48, 16, 90, 50, 30, 4000);
    run_basic("four lanes as 3, ratio 0", 3, 0, 5, 48, 16, 60, 100, 50, 3000);
    run_basic("two lanes, ratio 1, period 1", 1, 1, 1, 48, 16, 60, 20, 20, 1500);
    run_basic("four lanes, ratio 255, period 0", 2, 255, 0, 48, 16, 60, 20, 20, 1500);
    run_basic("one lane, ratio 3, period 2", 0, 3, 2, 100, 20, 100, 30, 100, 4000);

    // Full queue and watermarks under bursts
    begin_phase("busy watermarks");
    configure(0, 5, 32, 60, 20);
    traffic(0, 10, 50);
    burst_length = 300;
    burst_gap = 900;
    reset_unit(4);
    repeat (2500) tick();
    cfg.busy_high = 8'd128;
    cfg.busy_low  = 8'd127;
    repeat (1500) tick();
    cfg.busy_high = 8'd0;
    cfg.busy_low  = 8'd0;
    repeat (300) tick();
    cfg.busy_high = 8'd30;
    cfg.busy_low  = 8'd90;
    repeat (2000) tick();
    if (busy_rises < 3 || full_cycles == 0) begin
      fail($sformatf(
           "busy rose %0d times and the queue was full for %0d cycles", busy_rises, full_cycles));
    end
    check_epoch("busy watermarks", 32, 24);
    end_phase("busy watermarks");

    // LANES and other writes during traffic
    begin_phase("register writes during traffic");
    configure(0, 6, 12, 48, 16);
    traffic(60, 30, 40);
    reset_unit(3);
    for (int change = 0; change < 12; change++) begin
      repeat ($urandom_range(300, 700)) tick();
      cfg.lanes = 2'($urandom_range(0, 3));
      if ($urandom_range(0, 2) == 0) cfg.service_ratio = 8'($urandom_range(0, 9));
      if ($urandom_range(0, 3) == 0) cfg.busy_high = 8'($urandom_range(10, 120));
      if ($urandom_range(0, 3) == 0) cfg.busy_low = 8'($urandom_range(0, 60));
      enc_rate = $urandom_range(10, 100);
    end
    repeat (800) tick();
    check_epoch("register writes during traffic", -1, 24);
    end_phase("register writes during traffic");

    // SERVICE_RATIO alone changed under a full queue, so that every service word waits for a
    // reserved slot
    begin_phase("service ratio changes");
    configure(1, 16, 64, 100, 20);
    traffic(100, 300, 100);
    reset_unit(3);
    foreach (RatioSteps[step]) begin
      repeat ($urandom_range(200, 400)) tick();
      cfg.service_ratio = RatioSteps[step];
    end
    repeat (600) tick();
    check_epoch("service ratio changes", 64, 24);
    end_phase("service ratio changes");

    // Resets in mid-traffic, with an offer in the first cycle after each
    begin_phase("reset during traffic");
    configure(2, 4, 16, 40, 10);
    traffic(80, 40, 50);
    reset_unit(3);
    for (int round = 0; round < 6; round++) begin
      repeat ($urandom_range(450, 900)) tick();
      check_epoch($sformatf("reset round %0d", round), 16, 40);
      cfg.lanes = 2'($urandom_range(0, 3));
      repeat ($urandom_range(1, 1000)) #1ps;
      rst_n = 1'b0;
      repeat ($urandom_range(1, 5)) tick();
      enc_valid = 1'b1;
      enc_block = random_block();
      release_request = 1;
    end
    repeat (600) tick();
    check_epoch("reset round 6", 16, 40);
    end_phase("reset during traffic");

    // Lane skew
    run_skew(1, 16, 3000);
    run_skew(2, 8, 2000);
    run_skew(2, 64, 6000);

    if (errors == 0 && phases_failed == 0) begin
      $display("[tb_jr_out] %0d checks, %0d cycles", checks, cycle);
      $display("PASS: %0d passed, %0d failed", phases_passed, phases_failed);
    end else begin
      $display("[tb_jr_out] %0d errors in %0d checks, %0d cycles", errors, checks, cycle);
      $display("FAIL: %0d passed, %0d failed", phases_passed, phases_failed);
      $fatal(1, "tb_jr_out failed");
    end
    $finish;
  end

endmodule
