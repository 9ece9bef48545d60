// Wrapper library testbench

module tb_jr_lib;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned MessagesMax = 10;

  // Reference queue of one FIFO
  class fifo_model;
    int unsigned depth;
    logic [31:0] words[$];
    bit active;
    int unsigned pushes;
    int unsigned pops;
    int unsigned flushes;
    int unsigned resets;
    int unsigned full_cycles;

    function new(int unsigned depth_value);
      depth = depth_value;
    endfunction

    function void reset();
      words.delete();
      active = 1'b0;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_jr_lib: watchdog expired after %0d cycles", WatchdogCycles);
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= MessagesMax) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Pick a point inside a clock phase, away from both edges
  function automatic int unsigned phase_offset();
    return $urandom_range(1, 4);
  endfunction

  // ---------------------------------------------------------------------------
  // Synchronizers

  logic [3:0] sync_wide_in;
  logic [3:0] sync_wide_out;
  logic       sync_long_in;
  logic       sync_long_out;
  logic       reset_sync_out;

  jr_sync #(
      .Width (4),
      .Stages(2)
  ) u_sync_wide (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(sync_wide_in),
      .data_o(sync_wide_out)
  );

  jr_sync #(
      .Width (1),
      .Stages(3)
  ) u_sync_long (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(sync_long_in),
      .data_o(sync_long_out)
  );

  jr_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(reset_sync_out)
  );

  task automatic test_reset_sync();
    // Assert in the middle of a high phase, with no edge
    @(posedge clk);
    #(phase_offset() * 1ns);
    rst_n = 1'b0;
    #1ns;
    if (reset_sync_out !== 1'b0) fail("reset_sync: output not asserted at once");

    // Release after a few edges, then count edges to the output release
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1ns;
    if (reset_sync_out !== 1'b0) fail("reset_sync: released after one edge");
    @(posedge clk);
    #1ns;
    if (reset_sync_out !== 1'b1) fail("reset_sync: not released after two edges");
    repeat (4) @(posedge clk);
    #1ns;
    if (reset_sync_out !== 1'b1) fail("reset_sync: output dropped without reset");
    $display("[tb_jr_lib] reset_sync done");
  endtask

  task automatic test_sync(int unsigned cycles);
    logic [3:0] wide_history[$];
    logic long_history[$];
    logic [3:0] wide_expected;
    logic long_expected;

    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);

      // Reset in mid-traffic now and then
      if ($urandom_range(0, 99) < 3) begin
        rst_n = 1'b0;
        wide_history.delete();
        long_history.delete();
        #1ns;
        if (sync_wide_out !== '0 || sync_long_out !== 1'b0) fail("sync: reset did not clear");
        #2ns;
        rst_n = 1'b1;
      end

      // Compare with the inputs taken Stages edges ago
      wide_expected = (wide_history.size() >= 2) ? wide_history[wide_history.size()-2] : '0;
      long_expected = (long_history.size() >= 3) ? long_history[long_history.size()-3] : 1'b0;
      if (sync_wide_out !== wide_expected) begin
        fail($sformatf("sync wide: got %h, expected %h", sync_wide_out, wide_expected));
      end
      if (sync_long_out !== long_expected) begin
        fail($sformatf("sync long: got %b, expected %b", sync_long_out, long_expected));
      end

      sync_wide_in = 4'($urandom());
      sync_long_in = 1'($urandom());
      wide_history.push_back(sync_wide_in);
      long_history.push_back(sync_long_in);
    end
    $display("[tb_jr_lib] sync done, %0d cycles", cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Clock gate

  logic gate_enable;
  logic gate_test_enable;
  logic gated_clk;
  logic gate_run;
  int unsigned gated_rises;
  int unsigned expected_rises;
  realtime gated_rise_time;

  jr_clock_gate u_clock_gate (
      .clk_i        (clk),
      .enable_i     (gate_enable),
      .test_enable_i(gate_test_enable),
      .clk_o        (gated_clk)
  );

  // Expect a full pulse exactly when the enable was set before the edge
  always @(posedge clk) begin
    if (gate_run) begin
      automatic logic expected = gate_enable | gate_test_enable;
      if (expected) expected_rises++;
      #1ns;
      if (gated_clk !== expected) begin
        fail($sformatf("clock_gate: output %b after edge, expected %b", gated_clk, expected));
      end
    end
  end

  always @(posedge gated_clk) begin
    if (gate_run) begin
      gated_rises++;
      gated_rise_time = $realtime;
    end
  end

  always @(negedge gated_clk) begin
    if (gate_run && ($realtime - gated_rise_time != ClockPeriod / 2)) begin
      fail($sformatf("clock_gate: pulse of %0t, not half a period", $realtime - gated_rise_time));
    end
  end

  task automatic test_clock_gate(int unsigned cycles);
    gated_rises = 0;
    expected_rises = 0;
    @(negedge clk);
    gate_run = 1'b1;
    for (int unsigned step = 0; step < cycles; step++) begin
      // Change the enables inside the high phase, which must not reach the output
      @(posedge clk);
      #(phase_offset() * 1ns);
      gate_enable = 1'($urandom());
      gate_test_enable = ($urandom_range(0, 9) == 0);

      // Change them again inside the low phase
      @(negedge clk);
      #(phase_offset() * 1ns);
      gate_enable = 1'($urandom());
      gate_test_enable = ($urandom_range(0, 9) == 0);
    end
    @(negedge clk);
    gate_run = 1'b0;
    if (gated_rises != expected_rises) begin
      fail($sformatf("clock_gate: %0d rising edges, expected %0d", gated_rises, expected_rises));
    end
    $display("[tb_jr_lib] clock_gate done, %0d of %0d edges passed", gated_rises, cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Register files

  localparam int unsigned RamWidth = 12;
  localparam int unsigned RamDepth = 10;
  localparam int unsigned RamAddressWidth = $clog2(RamDepth);
  localparam int unsigned SyncRamWidth = 9;
  localparam int unsigned SyncRamDepth = 6;
  localparam int unsigned SyncRamAddressWidth = $clog2(SyncRamDepth);

  logic                           ram_write_enable;
  logic [    RamAddressWidth-1:0] ram_write_address;
  logic [           RamWidth-1:0] ram_write_data;
  logic [    RamAddressWidth-1:0] ram_read_address;
  logic [           RamWidth-1:0] ram_read_data;
  logic                           sync_ram_write_enable;
  logic [SyncRamAddressWidth-1:0] sync_ram_write_address;
  logic [       SyncRamWidth-1:0] sync_ram_write_data;
  logic                           sync_ram_read_enable;
  logic [SyncRamAddressWidth-1:0] sync_ram_read_address;
  logic [       SyncRamWidth-1:0] sync_ram_read_data;

  jr_ram_1r1w #(
      .Width(RamWidth),
      .Depth(RamDepth)
  ) u_ram (
      .clk_i          (clk),
      .write_enable_i (ram_write_enable),
      .write_address_i(ram_write_address),
      .write_data_i   (ram_write_data),
      .read_address_i (ram_read_address),
      .read_data_o    (ram_read_data)
  );

  jr_ram_1r1w_sync #(
      .Width(SyncRamWidth),
      .Depth(SyncRamDepth)
  ) u_sync_ram (
      .clk_i          (clk),
      .write_enable_i (sync_ram_write_enable),
      .write_address_i(sync_ram_write_address),
      .write_data_i   (sync_ram_write_data),
      .read_enable_i  (sync_ram_read_enable),
      .read_address_i (sync_ram_read_address),
      .read_data_o    (sync_ram_read_data)
  );

  task automatic test_ram(int unsigned cycles);
    logic [RamWidth-1:0] shadow[RamDepth];
    bit written[RamDepth];
    int unsigned checked = 0;

    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);
      ram_write_enable = ($urandom_range(0, 99) < 60);
      ram_write_address = RamAddressWidth'($urandom_range(0, RamDepth - 1));
      ram_write_data = RamWidth'($urandom());

      // Often read the word being written, which must show the old value
      if ($urandom_range(0, 3) == 0) begin
        ram_read_address = ram_write_address;
      end else begin
        ram_read_address = RamAddressWidth'($urandom_range(0, RamDepth - 1));
      end
      #1ns;
      if (written[ram_read_address]) begin
        checked++;
        if (ram_read_data !== shadow[ram_read_address]) begin
          fail($sformatf(
               "ram: word %0d read %h, expected %h",
               ram_read_address,
               ram_read_data,
               shadow[ram_read_address]
               ));
        end
      end

      // Write lands on the edge and shows at once
      @(posedge clk);
      if (ram_write_enable) begin
        shadow[ram_write_address]  = ram_write_data;
        written[ram_write_address] = 1'b1;
      end
      #1ns;
      if (written[ram_read_address] && ram_read_data !== shadow[ram_read_address]) begin
        fail($sformatf(
             "ram: word %0d after write read %h, expected %h",
             ram_read_address,
             ram_read_data,
             shadow[ram_read_address]
             ));
      end
    end
    @(negedge clk);
    ram_write_enable = 1'b0;
    $display("[tb_jr_lib] ram_1r1w done, %0d reads checked", checked);
  endtask

  task automatic test_sync_ram(int unsigned cycles);
    logic [SyncRamWidth-1:0] shadow[SyncRamDepth];
    bit written[SyncRamDepth];
    logic [SyncRamWidth-1:0] expected;
    bit expected_known = 1'b0;
    int unsigned checked = 0;

    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);
      sync_ram_write_enable = ($urandom_range(0, 99) < 60);
      sync_ram_write_address = SyncRamAddressWidth'($urandom_range(0, SyncRamDepth - 1));
      sync_ram_write_data = SyncRamWidth'($urandom());
      sync_ram_read_enable = ($urandom_range(0, 99) < 70);
      if ($urandom_range(0, 3) == 0) begin
        sync_ram_read_address = sync_ram_write_address;
      end else begin
        sync_ram_read_address = SyncRamAddressWidth'($urandom_range(0, SyncRamDepth - 1));
      end

      // A read takes the word from before this edge, an idle cycle holds the output
      @(posedge clk);
      if (sync_ram_read_enable) begin
        expected = shadow[sync_ram_read_address];
        expected_known = written[sync_ram_read_address];
      end
      if (sync_ram_write_enable) begin
        shadow[sync_ram_write_address]  = sync_ram_write_data;
        written[sync_ram_write_address] = 1'b1;
      end
      #1ns;
      if (expected_known) begin
        checked++;
        if (sync_ram_read_data !== expected) begin
          fail($sformatf("sync_ram: read %h, expected %h", sync_ram_read_data, expected));
        end
      end
    end
    @(negedge clk);
    sync_ram_write_enable = 1'b0;
    sync_ram_read_enable  = 1'b0;
    $display("[tb_jr_lib] ram_1r1w_sync done, %0d reads checked", checked);
  endtask

  // ---------------------------------------------------------------------------
  // FIFOs

  localparam int unsigned FifoCount = 3;
  localparam int unsigned FifoDepth[FifoCount] = '{1, 5, 8};
  localparam int unsigned FifoWidth[FifoCount] = '{8, 16, 7};

  fifo_model fifo_models[FifoCount];
  logic fifo_run;
  logic fifo_drain;
  int unsigned fifo_push_percent;
  int unsigned fifo_pop_percent;
  bit fifo_empty[FifoCount];

  for (genvar index = 0; index < FifoCount; index++) begin : g_fifo
    localparam int unsigned Depth = FifoDepth[index];
    localparam int unsigned Width = FifoWidth[index];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic                  rst_n_fifo;
    logic                  flush;
    logic                  push_valid;
    logic                  push_ready;
    logic [     Width-1:0] push_data;
    logic                  pop_valid;
    logic                  pop_ready;
    logic [     Width-1:0] pop_data;
    logic [CountWidth-1:0] count;

    jr_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i       (clk),
        .rst_ni      (rst_n_fifo),
        .flush_i     (flush),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );

    // Start with a falling reset edge, as at power-up
    initial begin
      rst_n_fifo = 1'b1;
      flush = 1'b0;
      push_valid = 1'b0;
      push_data = '0;
      pop_ready = 1'b0;
      #1ns;
      rst_n_fifo = 1'b0;
    end

    // Drive on the falling edge, then check and predict the next rising edge
    always @(negedge clk) begin
      if (fifo_run) begin
        automatic fifo_model model = fifo_models[index];
        automatic logic expected_push_ready;
        automatic logic expected_pop_valid;

        if (fifo_drain) begin
          rst_n_fifo = 1'b1;
          flush = 1'b0;
          push_valid = 1'b0;
          pop_ready = 1'b1;
        end else begin
          rst_n_fifo = ($urandom_range(0, 999) >= 5);
          flush = ($urandom_range(0, 99) < 2);
          push_valid = ($urandom_range(0, 99) < fifo_push_percent);
          pop_ready = ($urandom_range(0, 99) < fifo_pop_percent);
        end
        push_data = Width'($urandom());
        if (!rst_n_fifo) begin
          model.reset();
          model.resets++;
        end
        #1ns;

        expected_push_ready = model.active && (model.words.size() < Depth) && !flush;
        expected_pop_valid  = (model.words.size() > 0) && !flush;
        if (push_ready !== expected_push_ready) begin
          fail($sformatf(
               "fifo %0d: push_ready %b, expected %b", Depth, push_ready, expected_push_ready));
        end
        if (pop_valid !== expected_pop_valid) begin
          fail($sformatf("fifo %0d: pop_valid %b, expected %b", Depth, pop_valid, expected_pop_valid
               ));
        end
        if (count !== CountWidth'(model.words.size())) begin
          fail($sformatf("fifo %0d: count %0d, expected %0d", Depth, count, model.words.size()));
        end
        if (expected_pop_valid && pop_data !== Width'(model.words[0])) begin
          fail($sformatf("fifo %0d: pop_data %h, expected %h", Depth, pop_data, model.words[0]));
        end
        if (model.words.size() == Depth) model.full_cycles++;

        // Apply what the next edge will do
        if (rst_n_fifo) begin
          if (flush) begin
            model.words.delete();
            model.flushes++;
          end else begin
            if (pop_valid && pop_ready) begin
              void'(model.words.pop_front());
              model.pops++;
            end
            if (push_valid && push_ready) begin
              model.words.push_back(32'(push_data));
              model.pushes++;
            end
          end
          model.active = 1'b1;
        end
        fifo_empty[index] = (model.words.size() == 0);
      end
    end
  end

  task automatic test_fifo(int unsigned cycles_per_phase);
    int unsigned push_percents[4] = '{90, 10, 50, 100};
    int unsigned pop_percents [4] = '{10, 90, 50, 100};

    for (int unsigned index = 0; index < FifoCount; index++) begin
      fifo_models[index] = new(FifoDepth[index]);
    end
    @(negedge clk);
    fifo_run = 1'b1;
    foreach (push_percents[phase]) begin
      fifo_push_percent = push_percents[phase];
      fifo_pop_percent  = pop_percents[phase];
      repeat (cycles_per_phase) @(posedge clk);
      $display("[tb_jr_lib] fifo phase push %0d%% pop %0d%% done", fifo_push_percent,
               fifo_pop_percent);
    end

    // Drain every FIFO, which the watchdog ends if a count never falls
    fifo_drain = 1'b1;
    do begin
      @(posedge clk);
    end while (!(fifo_empty[0] && fifo_empty[1] && fifo_empty[2]));
    @(posedge clk);
    fifo_run = 1'b0;

    for (int unsigned index = 0; index < FifoCount; index++) begin
      fifo_model model = fifo_models[index];
      $display(
          "[tb_jr_lib] fifo depth %0d: %0d pushes, %0d pops, %0d flushes, %0d resets, %0d full",
          FifoDepth[index], model.pushes, model.pops, model.flushes, model.resets,
          model.full_cycles);
      if (model.full_cycles == 0 || model.flushes == 0 || model.resets == 0) begin
        fail($sformatf("fifo %0d: stimulus missed full, flush or reset", FifoDepth[index]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    rst_n = 1'b1;
    sync_wide_in = '0;
    sync_long_in = 1'b0;
    gate_enable = 1'b0;
    gate_test_enable = 1'b0;
    gate_run = 1'b0;
    ram_write_enable = 1'b0;
    ram_write_address = '0;
    ram_write_data = '0;
    ram_read_address = '0;
    sync_ram_write_enable = 1'b0;
    sync_ram_write_address = '0;
    sync_ram_write_data = '0;
    sync_ram_read_enable = 1'b0;
    sync_ram_read_address = '0;
    fifo_run = 1'b0;
    fifo_drain = 1'b0;
    fifo_push_percent = 0;
    fifo_pop_percent = 0;
    #1ns;
    rst_n = 1'b0;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    test_reset_sync();
    test_sync(500);
    test_clock_gate(500);
    test_ram(1000);
    test_sync_ram(1000);
    test_fifo(2000);

    if (errors != 0) begin
      $fatal(1, "tb_jr_lib: %0d errors", errors);
    end
    $display("tb_jr_lib: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
