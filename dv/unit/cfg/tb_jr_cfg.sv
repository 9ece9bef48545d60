// Register unit testbench

module tb_jr_cfg;

  import jr_pkg::*;
  import jr_regs_pkg::*;
  import jr_trig_pkg::*;

  `include "tb_cmd_stream.svh"

  localparam int unsigned NumCols = 3;
  localparam int unsigned PixelRows = 8;
  localparam int unsigned ChainBits = PixelRows * PixCfgBits;
  localparam int unsigned WatchdogBcs = 60_000;
  localparam int unsigned MessagesMax = 30;
  localparam int unsigned SvcDepth = 4;
  localparam int unsigned CounterMax = 16'hFFFF;

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_NONE
  } access_e;

  // ---------------------------------------------------------------------------
  // Design

  logic                              rst_n;
  logic                              rst_bx_n;
  logic                              joint_rst_n;
  logic                              periph_running;
  logic                              bx_valid;
  logic          [   PhaseWidth-1:0] bx_phase;
  logic                              bx_start;
  logic          [      TsWidth-1:0] bx_ts;
  reg_req_t                          request;
  logic                              locked;
  logic                              bad_frame;
  logic                              lock_loss;
  logic          [              2:0] accepted;
  logic          [              2:0] refused;
  logic          [              2:0] ignored;
  logic                              streaming;
  logic          [ LatencyWidth-1:0] latency_force;
  stream_write_t                     stream_write;
  logic                              timeout;
  logic                              read_unknown;
  logic                              read_dropped;
  logic          [       TagWidth:0] tags_pending;
  logic                              event_sent;
  logic                              out_busy;
  logic                              matrix_in_reset;
  periph_cfg_t                       periph;
  matrix_cfg_t                       matrix;
  pixcfg_ctrl_t                      pixcfg          [NumCols];
  logic          [CorePixelCols-1:0] tails           [NumCols];
  logic                              svc_valid;
  svc_word_t                         svc;
  logic                              svc_ready;
  logic          [ CoreColWidth-1:0] mon_column;
  logic          [              2:0] mon_counter;
  logic          [             31:0] mon_value;
  logic                              mon_clear;

  jr_bx_timer u_bx_timer (
      .clk_bx_i  (clk_bx),
      .clk_480_i (clk_480),
      .rst_480_ni(rst_n),
      .bx_valid_o(bx_valid),
      .bx_phase_o(bx_phase),
      .bx_start_o(bx_start),
      .bx_ts_o   (bx_ts)
  );

  // Show the periphery state on clk_bx as the top level does, cleared only when both domains are
  // in reset
  assign joint_rst_n = rst_bx_n || rst_n;

  jr_sync #(
      .Width (1),
      .Stages(2)
  ) u_periph_state_sync (
      .clk_i (clk_bx),
      .rst_ni(joint_rst_n),
      .data_i(bx_valid),
      .data_o(periph_running)
  );

  jr_cfg #(
      .NUM_CORE_COLS(NumCols)
  ) u_dut (
      .clk_480_i              (clk_480),
      .rst_480_ni             (rst_n),
      .rst_periph_bx_ni       (periph_running),
      .bx_valid_i             (bx_valid),
      .bx_phase_i             (bx_phase),
      .cmd_cfg_reg_i          (request),
      .cmd_cfg_locked_i       (locked),
      .cmd_cfg_bad_frame_i    (bad_frame),
      .cmd_cfg_lock_loss_i    (lock_loss),
      .trig_cfg_accepted_i    (accepted),
      .trig_cfg_refused_i     (refused),
      .trig_cfg_ignored_i     (ignored),
      .trig_cfg_timeout_i     (timeout),
      .trig_cfg_read_unknown_i(read_unknown),
      .trig_cfg_read_dropped_i(read_dropped),
      .trig_cfg_tags_pending_i(tags_pending),
      .trig_cfg_streaming_i   (streaming),
      .trig_cfg_latency_i     (latency_force),
      .cfg_trig_stream_write_o(stream_write),
      .evb_cfg_event_sent_i   (event_sent),
      .out_cfg_busy_i         (out_busy),
      .matrix_in_reset_i      (matrix_in_reset),
      .cfg_periph_o           (periph),
      .cfg_col_matrix_cfg_o   (matrix),
      .cfg_col_pixcfg_o       (pixcfg),
      .col_cfg_tail_i         (tails),
      .cfg_out_svc_valid_o    (svc_valid),
      .cfg_out_svc_o          (svc),
      .out_cfg_svc_ready_i    (svc_ready),
      .cfg_mon_sel_column_o   (mon_column),
      .cfg_mon_sel_counter_o  (mon_counter),
      .mon_cfg_value_i        (mon_value),
      .cfg_mon_clear_o        (mon_clear)
  );

  // Stand-in for the latency in force of the trigger unit: it takes the value of a write that
  // the register unit passes on, unless streaming is in effect
  always_ff @(posedge clk_480 or negedge rst_n) begin
    if (!rst_n) begin
      latency_force <= LatencyWidth'(500);
    end else if ((stream_write.latency_write || stream_write.entry_write) && !streaming) begin
      latency_force <= stream_write.latency;
    end
  end

  // ---------------------------------------------------------------------------
  // Register map model

  int unsigned errors = 0;
  int unsigned checks = 0;
  access_e access_of[256];
  logic [15:0] writable[256];
  logic [15:0] reset_of[256];
  logic [15:0] stored[256];
  logic [15:0] expected_reads[$];
  logic [7:0] expected_addresses[$];
  int unsigned counts[string];
  int unsigned mon_high;
  int unsigned clear_pulses;
  int unsigned svc_received;
  logic [15:0] latency_edges[5] = '{16'd15, 16'd16, 16'd17, 16'd1023, 16'd0};
  logic [7:0] status_addresses[12] = '{
      RegCmdBadFramesAddr,
      RegCmdLockLossAddr,
      RegTrigAcceptedAddr,
      RegTrigRefusedAddr,
      RegTagTimeoutsAddr,
      RegReadUnknownAddr,
      RegReadDroppedAddr,
      RegEventsSentAddr,
      RegTagsPendingAddr,
      RegRdregDroppedAddr,
      RegTrigIgnoredAddr,
      RegStatusAddr
  };

  function automatic void fail(input string message);
    errors++;
    if (errors <= MessagesMax) begin
      $display("ERROR at BC %0d phase %0d: %s", bc_now(), phase_now(), message);
    end
  endfunction

  function automatic logic [15:0] field_mask(input int unsigned lsb, input int unsigned width);
    return 16'(((1 << width) - 1) << lsb);
  endfunction

  function automatic void define(input logic [7:0] address, input access_e access,
                                 input logic [15:0] mask, input logic [15:0] reset_value);
    access_of[address] = access;
    writable[address]  = mask;
    reset_of[address]  = reset_value;
  endfunction

  // Registers as the map states them
  function automatic void build_map();
    for (int unsigned address = 0; address < 256; address++) begin
      define(8'(address), ACCESS_NONE, '0, '0);
    end
    define(RegChipIdAddr, ACCESS_RO, '0, 16'h4A52);
    define(RegLatencyAddr, ACCESS_RW, 16'h03FF, 16'd500);
    define(RegTotCtrlAddr, ACCESS_RW, 16'h01F3, 16'h0080);
    define(RegWindowPhaseAddr, ACCESS_RW, 16'h000F, 16'h0000);
    define(RegLanesAddr, ACCESS_RW, 16'h0003, 16'h0002);
    define(RegSizeCapAddr, ACCESS_RW, 16'h0FFF, 16'd256);
    define(RegBusyHighAddr, ACCESS_RW, 16'h00FF, 16'd48);
    define(RegBusyLowAddr, ACCESS_RW, 16'h00FF, 16'd16);
    define(RegServiceRatioAddr, ACCESS_RW, 16'h00FF, 16'd16);
    define(RegTagTimeoutAddr, ACCESS_RW, 16'hFFFF, 16'd4000);
    define(RegEncCtrlAddr, ACCESS_RW, 16'h0003, 16'h0000);
    define(RegMonCtrlAddr, ACCESS_RW, 16'h0001, 16'h0000);
    define(RegAlignPeriodAddr, ACCESS_RW, 16'h00FF, 16'd64);
    define(RegHitorMaskAddr, ACCESS_RW, 16'h000F, 16'h000F);
    define(RegStreamCtrlAddr, ACCESS_RW, 16'h0001, 16'h0000);
    define(RegFrameLengthAddr, ACCESS_RW, 16'h0003, 16'h0001);
    define(RegCalDelayAddr, ACCESS_RW, 16'h03FF, 16'h0000);
    define(RegCalPhaseAddr, ACCESS_RW, 16'h000F, 16'h0000);
    define(RegCalWidthAddr, ACCESS_RW, 16'h00FF, 16'd4);
    define(RegCalAmpAddr, ACCESS_RW, 16'h03FF, 16'h0000);
    define(RegPixcfgColAddr, ACCESS_RW, 16'h803F, 16'h0000);
    define(RegPixcfgCtrlAddr, ACCESS_RW, 16'h0001, 16'h0000);
    define(RegPixcfgDataAddr, ACCESS_WO, '0, '0);
    define(RegPixcfgRdataAddr, ACCESS_RO, '0, '0);
    define(RegPixcfgStatusAddr, ACCESS_RO, '0, '0);
    define(RegStatusAddr, ACCESS_RO, '0, '0);
    define(RegCmdBadFramesAddr, ACCESS_RO, '0, '0);
    define(RegCmdLockLossAddr, ACCESS_RO, '0, '0);
    define(RegTrigAcceptedAddr, ACCESS_RO, '0, '0);
    define(RegTrigRefusedAddr, ACCESS_RO, '0, '0);
    define(RegTagTimeoutsAddr, ACCESS_RO, '0, '0);
    define(RegReadUnknownAddr, ACCESS_RO, '0, '0);
    define(RegReadDroppedAddr, ACCESS_RO, '0, '0);
    define(RegEventsSentAddr, ACCESS_RO, '0, '0);
    define(RegTagsPendingAddr, ACCESS_RO, '0, '0);
    define(RegRdregDroppedAddr, ACCESS_RO, '0, '0);
    define(RegTrigIgnoredAddr, ACCESS_RO, '0, '0);
    define(RegMonSelAddr, ACCESS_RW, 16'h073F, 16'h0000);
    define(RegMonDataLoAddr, ACCESS_RO, '0, '0);
    define(RegMonDataHiAddr, ACCESS_RO, '0, '0);
    define(RegMonClearAddr, ACCESS_WO, '0, '0);
  endfunction

  // The map's own reset values agree with the table above
  function automatic void check_map_resets();
    logic [15:0] generated[int unsigned];
    generated[RegChipIdAddr] = RegChipIdReset;
    generated[RegLatencyAddr] = RegLatencyReset;
    generated[RegTotCtrlAddr] = RegTotCtrlReset;
    generated[RegLanesAddr] = RegLanesReset;
    generated[RegSizeCapAddr] = RegSizeCapReset;
    generated[RegTagTimeoutAddr] = RegTagTimeoutReset;
    generated[RegHitorMaskAddr] = RegHitorMaskReset;
    generated[RegCalWidthAddr] = RegCalWidthReset;
    generated[RegStreamCtrlAddr] = RegStreamCtrlReset;
    generated[RegFrameLengthAddr] = RegFrameLengthReset;
    foreach (generated[address]) begin
      if (generated[address] != reset_of[address]) begin
        fail($sformatf(
             "register 0x%02h resets to %04h in the package, %04h in the map",
             address,
             generated[address],
             reset_of[address]
             ));
      end
    end
  endfunction

  function automatic void model_reset();
    for (int unsigned address = 0; address < 256; address++) stored[address] = reset_of[address];
    foreach (counts[name]) counts[name] = 0;
    counts["bad_frames"] = 0;
    counts["lock_loss"] = 0;
    counts["accepted"] = 0;
    counts["refused"] = 0;
    counts["timeouts"] = 0;
    counts["unknown"] = 0;
    counts["dropped"] = 0;
    counts["events"] = 0;
    counts["rdreg_dropped"] = 0;
    counts["ignored"] = 0;
    mon_high = 0;
    expected_reads.delete();
    expected_addresses.delete();
  endfunction

  function automatic int unsigned saturate(input int unsigned value);
    return (value > CounterMax) ? CounterMax : value;
  endfunction

  // Value a read returns, from the model
  function automatic logic [15:0] model_read(input logic [7:0] address);
    case (address)
      RegChipIdAddr: return 16'h4A52;
      RegPixcfgRdataAddr: return pixcfg_read_expect;
      RegPixcfgStatusAddr: return 16'(pixcfg_steps_left != 0);
      RegStatusAddr: return {12'b0, streaming, matrix_in_reset, out_busy, locked};
      RegCmdBadFramesAddr: return 16'(saturate(counts["bad_frames"]));
      RegCmdLockLossAddr: return 16'(saturate(counts["lock_loss"]));
      RegTrigAcceptedAddr: return 16'(counts["accepted"]);
      RegTrigRefusedAddr: return 16'(saturate(counts["refused"]));
      RegTagTimeoutsAddr: return 16'(saturate(counts["timeouts"]));
      RegReadUnknownAddr: return 16'(saturate(counts["unknown"]));
      RegReadDroppedAddr: return 16'(saturate(counts["dropped"]));
      RegEventsSentAddr: return 16'(counts["events"]);
      RegTagsPendingAddr: return 16'(tags_pending);
      RegRdregDroppedAddr: return 16'(saturate(counts["rdreg_dropped"]));
      RegTrigIgnoredAddr: return 16'(saturate(counts["ignored"]));
      RegMonDataLoAddr: return mon_value[15:0];
      RegMonDataHiAddr: return 16'(mon_high);
      default: begin
        if (access_of[address] == ACCESS_RW) return stored[address];
        return '0;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Pixel configuration chains of every column, as the column holds them

  bit chain[NumCols][CorePixelCols][ChainBits];
  int unsigned pixcfg_steps_left = 0;
  logic [15:0] pixcfg_read_expect = '0;
  int unsigned shift_bcs[NumCols];

  always_comb begin
    for (int unsigned column = 0; column < NumCols; column++) begin
      for (int unsigned k = 0; k < CorePixelCols; k++) begin
        tails[column][k] = chain[column][k][ChainBits-1];
      end
    end
  end

  // Shift at each clk_bx edge after a BC with a step on the column's control, taking the drivers
  // as they were before the edge. The matrix is never reset after the start, so the chains also
  // shift while the periphery is in reset.
  always @(posedge clk_bx) begin
    bit head;
    if (rst_bx_n) begin
      for (int unsigned column = 0; column < NumCols; column++) begin
        if (pixcfg[column].shift) begin
          shift_bcs[column]++;
          for (int unsigned k = 0; k < CorePixelCols; k++) begin
            head = pixcfg[column].recirculate ? chain[column][k][ChainBits-1]
                : pixcfg[column].data[k];
            for (int position = ChainBits - 1; position > 0; position--) begin
              chain[column][k][position] = chain[column][k][position-1];
            end
            chain[column][k][0] = head;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Matrix configuration as the matrix sees it. A write takes effect at the end of its cycle, and
  // the matrix copy takes the register value in the last cycle of each BC, so a write in phase 0
  // to 10 of BC b reaches the matrix for the whole of BC b + 1 and one in phase 11 for BC b + 2.
  // A periphery reset that falls in BC n stops the loads, and the copy holds its values up to
  // BC n + 1 and the reset values from BC n + 2.

  typedef struct {
    int unsigned bc;
    bit          reset;
    logic [7:0]  address;
    logic [15:0] value;
  } matrix_write_t;

  matrix_write_t matrix_writes[$];
  logic [15:0] matrix_latency;
  logic [15:0] matrix_tot_ctrl;
  logic [15:0] matrix_window_phase;
  int unsigned matrix_checks = 0;
  int unsigned matrix_changes = 0;
  int unsigned matrix_change_bc = 0;
  int unsigned matrix_change_phase = 0;
  matrix_cfg_t matrix_last;

  function automatic bit is_matrix_address(input logic [7:0] address);
    return (address == RegLatencyAddr) || (address == RegTotCtrlAddr)
        || (address == RegWindowPhaseAddr);
  endfunction

  function automatic void matrix_reset();
    matrix_writes.delete();
    matrix_reset_values();
  endfunction

  function automatic void matrix_reset_values();
    matrix_latency = reset_of[RegLatencyAddr];
    matrix_tot_ctrl = reset_of[RegTotCtrlAddr];
    matrix_window_phase = reset_of[RegWindowPhaseAddr];
  endfunction

  // Queue a stored write for the BC in which the matrix sees it
  function automatic void matrix_queue(input logic [7:0] address, input logic [15:0] value,
                                       input int unsigned write_bc, input int unsigned write_phase);
    matrix_write_t entry;
    if (!is_matrix_address(address)) return;
    entry.bc = write_bc + ((write_phase < EdgesPerBc - 1) ? 1 : 2);
    entry.reset = 1'b0;
    entry.address = address;
    entry.value = value;
    matrix_writes.push_back(entry);
  endfunction

  // Drop the loads a periphery reset stops and queue the clear of the copy
  function automatic void matrix_periph_reset();
    matrix_write_t entry;
    matrix_writes.delete();
    entry.bc = bc_now() + 2;
    entry.reset = 1'b1;
    entry.address = '0;
    entry.value = '0;
    matrix_writes.push_back(entry);
  endfunction

  always @(negedge rst_n) matrix_periph_reset();

  function automatic matrix_cfg_t matrix_expected_reset();
    matrix_cfg_t expected;
    expected.latency = reset_of[RegLatencyAddr][9:0];
    expected.tot_mode = reset_of[RegTotCtrlAddr][1] ? TOT_BINARY
        : tot_mode_e'(reset_of[RegTotCtrlAddr][1:0]);
    expected.tot_knee = reset_of[RegTotCtrlAddr][7:4];
    expected.toa_enable = reset_of[RegTotCtrlAddr][8];
    expected.window_phase = reset_of[RegWindowPhaseAddr][3:0];
    return expected;
  endfunction

  function automatic matrix_cfg_t matrix_expected();
    matrix_cfg_t expected;
    expected.latency = matrix_latency[9:0];
    expected.tot_mode = matrix_tot_ctrl[1] ? TOT_BINARY : tot_mode_e'(matrix_tot_ctrl[1:0]);
    expected.tot_knee = matrix_tot_ctrl[7:4];
    expected.toa_enable = matrix_tot_ctrl[8];
    expected.window_phase = matrix_window_phase[3:0];
    return expected;
  endfunction

  // Compare the matrix copy in every cycle, and note when it changes
  always @(negedge clk_480) begin
    if (rst_bx_n) begin
      while ((matrix_writes.size() != 0) && (matrix_writes[0].bc <= bc_now())) begin
        if (matrix_writes[0].reset) begin
          matrix_reset_values();
        end else begin
          case (matrix_writes[0].address)
            RegLatencyAddr: matrix_latency = matrix_writes[0].value;
            RegTotCtrlAddr: matrix_tot_ctrl = matrix_writes[0].value;
            default: matrix_window_phase = matrix_writes[0].value;
          endcase
        end
        void'(matrix_writes.pop_front());
      end
      matrix_checks++;
      if (matrix != matrix_expected()) begin
        fail($sformatf(
             "matrix copy holds latency %0d mode %0d knee %0d toa %0d phase %0d, expected %p",
             matrix.latency,
             matrix.tot_mode,
             matrix.tot_knee,
             matrix.toa_enable,
             matrix.window_phase,
             matrix_expected()
             ));
      end
      if (matrix != matrix_last) begin
        matrix_changes++;
        matrix_change_bc = bc_now();
        matrix_change_phase = phase_now();
      end
    end
    matrix_last = matrix;
  end

  // ---------------------------------------------------------------------------
  // Matrix-facing registers change only in the time step of a clk_bx edge, also in a periphery
  // reset. Only a reset of both domains may clear them at another time.

  logic [NumCols*$bits(pixcfg_ctrl_t)-1:0] pixcfg_flat;
  time bx_edge_time = 0;
  int unsigned drive_changes = 0;
  int unsigned drive_errors = 0;

  always_comb begin
    for (int unsigned column = 0; column < NumCols; column++) begin
      pixcfg_flat[column*$bits(pixcfg_ctrl_t)+:$bits(pixcfg_ctrl_t)] = pixcfg[column];
    end
  end

  always @(posedge clk_bx) bx_edge_time = $time;

  always @(pixcfg_flat or matrix) begin
    if (rst_bx_n) begin
      drive_changes++;
      if ($time != bx_edge_time) begin
        drive_errors++;
        fail($sformatf("matrix-facing registers changed between clk_bx edges, reset %0b", !rst_n));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Service words and pulses

  always @(negedge clk_480) begin
    logic [15:0] want;
    logic [ 7:0] address;
    if (rst_n && svc_valid && svc_ready) begin
      svc_received++;
      checks++;
      if (expected_reads.size() == 0) begin
        fail($sformatf("unexpected service word, index %0h", svc.index));
      end else begin
        want = expected_reads.pop_front();
        address = expected_addresses.pop_front();
        if ((svc.kind != SVC_REG_READ) || (svc.index != 16'(address))
            || (svc.value != 32'(want))) begin
          fail($sformatf(
               "read of 0x%02h gave kind %0h index %0h value %0h, expected %04h",
               address,
               svc.kind,
               svc.index,
               svc.value,
               want
               ));
        end
      end
    end
    if (mon_clear) clear_pulses++;
  end

  // ---------------------------------------------------------------------------
  // Requests, one per BC at the decoder's release phase

  task automatic request_slot();
    wait_phase(9);
    @(negedge clk_480);
  endtask

  task automatic reg_write(input logic [7:0] address, input logic [15:0] data);
    request_slot();
    reg_write_now(address, data);
  endtask

  // Write in the current cycle, taken at the next rising edge
  task automatic reg_write_now(input logic [7:0] address, input logic [15:0] data);
    logic [15:0] value;
    int unsigned write_bc = bc_now();
    int unsigned write_phase = phase_now();
    bit enable_before = stored[RegStreamCtrlAddr][0];
    bit latency_write;
    bit entry_write;
    request.write = 1'b1;
    request.read = 1'b0;
    request.addr = address;
    request.data = data;
    value = data & writable[address];
    if ((address == RegLatencyAddr) && (value < LatencyMin)) value = LatencyMin;
    if ((address == RegWindowPhaseAddr) && (value > 11)) value = 11;
    if ((address == RegCalPhaseAddr) && (value > 11)) value = 11;

    // A LATENCY write passes on only with STREAM_CTRL.enable clear, and a write that sets the
    // enable passes on the stored LATENCY and FRAME_LENGTH
    latency_write = (address == RegLatencyAddr) && !enable_before;
    entry_write   = (address == RegStreamCtrlAddr) && data[0] && !enable_before;
    #(HalfPeriod / 2);
    checks++;
    if ((stream_write.latency_write != latency_write) || (stream_write.entry_write != entry_write)
        || ((latency_write || entry_write) && (stream_write.latency != (latency_write ? value[9:0]
        : stored[RegLatencyAddr][9:0]))) || (entry_write && (stream_write.frame_code
        != stored[RegFrameLengthAddr][1:0]))) begin
      fail($sformatf(
           "write of 0x%02h: stream write %p, expected latency %0b entry %0b",
           address,
           stream_write,
           latency_write,
           entry_write
           ));
    end
    @(negedge clk_480);
    request = '0;
    if (access_of[address] == ACCESS_RW) begin
      stored[address] = value;
      if (address == RegLatencyAddr) begin
        if (latency_write && !streaming) matrix_queue(address, value, write_bc, write_phase);
      end else if (address == RegStreamCtrlAddr) begin
        if (entry_write && !streaming) begin
          matrix_queue(RegLatencyAddr, stored[RegLatencyAddr], write_bc, write_phase);
        end
      end else begin
        matrix_queue(address, value, write_bc, write_phase);
      end
    end
    if (address == RegPixcfgDataAddr) pixcfg_steps_left = 2;
  endtask

  task automatic reg_read(input logic [7:0] address, input bit expect_kept = 1'b1);
    request_slot();
    request.write = 1'b0;
    request.read  = 1'b1;
    request.addr  = address;
    request.data  = '0;
    @(negedge clk_480);
    request = '0;
    if (expect_kept) begin
      expected_reads.push_back(model_read(address));
      expected_addresses.push_back(address);
    end
    if (address == RegMonDataLoAddr) mon_high = mon_value[31:16];
  endtask

  task automatic settle_reads(input string step);
    int unsigned waited = 0;
    while ((expected_reads.size() != 0) && (waited < 400)) begin
      @(negedge clk_480);
      waited++;
    end
    if (expected_reads.size() != 0) begin
      fail($sformatf("%s: %0d reads never answered", step, expected_reads.size()));
      expected_reads.delete();
      expected_addresses.delete();
    end
    if (step != "") $display("[tb_jr_cfg] %s: %0d checks, %0d errors", step, checks, errors);
  endtask

  // Configuration seen by the other units equals the stored fields
  task automatic check_outputs(input string step);
    tot_mode_e mode;
    checks++;
    mode = stored[RegTotCtrlAddr][1] ? TOT_BINARY : tot_mode_e'(stored[RegTotCtrlAddr][1:0]);
    if ((periph.latency != stored[RegLatencyAddr][9:0]) || (periph.tot_mode != mode)
        || (periph.tot_knee != stored[RegTotCtrlAddr][7:4])
        || (periph.toa_enable != stored[RegTotCtrlAddr][8])
        || (periph.window_phase != stored[RegWindowPhaseAddr][3:0])
        || (periph.lanes != stored[RegLanesAddr][1:0])
        || (periph.size_cap != stored[RegSizeCapAddr][11:0])
        || (periph.busy_high != stored[RegBusyHighAddr][7:0])
        || (periph.busy_low != stored[RegBusyLowAddr][7:0])
        || (periph.service_ratio != stored[RegServiceRatioAddr][7:0])
        || (periph.tag_timeout != stored[RegTagTimeoutAddr])
        || (periph.tot_suppress != stored[RegEncCtrlAddr][0])
        || (periph.cluster != stored[RegEncCtrlAddr][1])
        || (periph.mon_enable != stored[RegMonCtrlAddr][0])
        || (periph.align_period != stored[RegAlignPeriodAddr][7:0])
        || (periph.hitor_mask != stored[RegHitorMaskAddr][3:0])
        || (periph.cal_delay != stored[RegCalDelayAddr][9:0])
        || (periph.cal_phase != stored[RegCalPhaseAddr][3:0])
        || (periph.cal_width != stored[RegCalWidthAddr][7:0])
        || (periph.cal_amp != stored[RegCalAmpAddr][9:0])
        || (periph.stream_enable != stored[RegStreamCtrlAddr][0])
        || (periph.frame_code != stored[RegFrameLengthAddr][1:0])) begin
      fail($sformatf("%s: configuration outputs differ from the registers", step));
    end
    if ((mon_column != stored[RegMonSelAddr][5:0]) || (mon_counter != stored[RegMonSelAddr][10:8])) begin
      fail($sformatf("%s: monitor selection differs", step));
    end
  endtask

  task automatic reset_design();
    rst_n   = 1'b0;
    request = '0;
    wait_bcs(2);
    model_reset();
    for (int unsigned column = 0; column < NumCols; column++) begin
      shift_bcs[column] = 0;
    end
    pixcfg_steps_left = 0;
    @(negedge clk_480);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // Every address after reset, then in the first cycle after a reset
  task automatic test_reset_values();
    reset_design();
    wait_bcs(6);
    for (int unsigned address = 0; address < 256; address++) begin
      reg_read(8'(address));
      if (address % 3 == 2) settle_reads("");
    end
    settle_reads("reset values of every address");
    check_outputs("after reset");

    // Access right as the reset ends
    rst_n = 1'b0;
    wait_bcs(1);
    model_reset();
    @(negedge clk_480);
    rst_n = 1'b1;
    request.write = 1'b1;
    request.addr = RegSizeCapAddr;
    request.data = 16'h0ABC;
    @(negedge clk_480);
    request = '0;
    stored[RegSizeCapAddr] = 16'h0ABC;
    request.read = 1'b1;
    request.addr = RegSizeCapAddr;
    @(negedge clk_480);
    request = '0;
    expected_reads.push_back(16'h0ABC);
    expected_addresses.push_back(RegSizeCapAddr);
    settle_reads("access in the first cycle after reset");
  endtask

  // Write every address with random data and read it back, clamps included
  task automatic test_write_read();
    // Wait for the BC phase and for the matrix copy to load again. The command decoder needs lock
    // before its first command, which takes longer.
    wait (bx_valid);
    wait (periph_running);
    wait_bcs(1);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned address = 0; address < 256; address++) begin
        logic [15:0] data = 16'($urandom);
        if ((address == RegPixcfgDataAddr) || (address == RegMonClearAddr)) continue;
        if (round == 1) data = '1;
        if (round == 2) data = '0;
        reg_write(8'(address), data);
        reg_read(8'(address));
      end
      settle_reads($sformatf("write and read round %0d", round));
      check_outputs("after writes");
    end
    // Clamp edges
    foreach (latency_edges[index]) begin
      reg_write(RegLatencyAddr, latency_edges[index]);
      reg_read(RegLatencyAddr);
    end
    for (int unsigned value = 0; value < 16; value++) begin
      reg_write(RegWindowPhaseAddr, 16'(value));
      reg_read(RegWindowPhaseAddr);
      reg_write(RegCalPhaseAddr, 16'(value));
      reg_read(RegCalPhaseAddr);
      reg_write(RegTotCtrlAddr, 16'(value * 17));
      check_outputs("clamps");
    end
    settle_reads("clamped fields");
  endtask

  // Counters count, saturate or wrap, and ignore writes
  task automatic pulse_counters(input int unsigned cycles);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk_480);
      bad_frame = ($urandom_range(0, 3) == 0);
      lock_loss = ($urandom_range(0, 7) == 0);
      accepted = 3'($urandom_range(0, 4));
      refused = 3'($urandom_range(0, 4));
      ignored = 3'($urandom_range(0, 4));
      timeout = $urandom_range(0, 1);
      read_unknown = $urandom_range(0, 1);
      read_dropped = ($urandom_range(0, 2) == 0);
      event_sent = $urandom_range(0, 1);
      counts["bad_frames"] += bad_frame;
      counts["lock_loss"] += lock_loss;
      counts["accepted"] = (counts["accepted"] + accepted) % 65536;
      counts["refused"] += refused;
      counts["ignored"] += ignored;
      counts["timeouts"] += timeout;
      counts["unknown"] += read_unknown;
      counts["dropped"] += read_dropped;
      counts["events"] = (counts["events"] + event_sent) % 65536;
    end
    @(negedge clk_480);
    {bad_frame, lock_loss, timeout, read_unknown, read_dropped, event_sent} = '0;
    accepted = '0;
    refused = '0;
    ignored = '0;
  endtask

  task automatic read_counters(input string step);
    foreach (status_addresses[index]) reg_read(status_addresses[index]);
    settle_reads(step);
  endtask

  task automatic test_counters();
    reset_design();
    wait_bcs(4);
    tags_pending = 7'd37;
    locked = 1'b1;
    out_busy = 1'b1;
    matrix_in_reset = 1'b0;
    pulse_counters(300);
    read_counters("counters after random pulses");
    for (int unsigned address = 8'h21; address <= 8'h2B; address++) begin
      reg_write(8'(address), 16'h1234);
    end
    read_counters("counters ignore writes");
    pulse_counters(140_000);
    read_counters("counters saturate and wrap");
    locked = 1'b0;
    out_busy = 1'b0;
    matrix_in_reset = 1'b1;
    tags_pending = 7'd64;
    read_counters("status bits");
    matrix_in_reset = 1'b0;
  endtask

  // Monitor selection, the latched upper half and the clear pulse
  task automatic test_monitor();
    reg_write(RegMonSelAddr, 16'h052A);
    check_outputs("monitor selection");
    mon_value = 32'hDEAD_BEEF;
    reg_read(RegMonDataLoAddr);
    wait_bcs(1);
    mon_value = 32'h1234_5678;
    reg_read(RegMonDataHiAddr);
    reg_read(RegMonDataLoAddr);
    reg_read(RegMonDataHiAddr);
    settle_reads("monitor data halves");
    clear_pulses = 0;
    reg_write(RegMonClearAddr, 16'h0001);
    reg_write(RegMonClearAddr, 16'h0000);
    reg_write(RegMonClearAddr, 16'hFFFF);
    wait_bcs(1);
    if (clear_pulses != 2) fail($sformatf("%0d monitor clear pulses, expected 2", clear_pulses));
  endtask

  // Reads beyond the four waiting service words are dropped and counted
  task automatic test_service_queue();
    svc_ready = 1'b0;
    for (int unsigned count = 0; count < SvcDepth + 3; count++) begin
      reg_read(RegLatencyAddr, count < SvcDepth);
      if (count >= SvcDepth) counts["rdreg_dropped"]++;
    end
    wait_bcs(2);
    for (int unsigned cycle = 0; cycle < 200; cycle++) begin
      @(negedge clk_480);
      svc_ready = $urandom_range(0, 1);
    end
    svc_ready = 1'b1;
    reg_read(RegRdregDroppedAddr);
    settle_reads("service queue full");
  endtask

  // A forced upset in one copy is voted out and corrected at the next edge
  task automatic test_upset();
    periph_cfg_t outputs_before;
    logic [$bits(u_dut.u_global.u_copy_b.value_q)-1:0] good;
    reg_write(RegLatencyAddr, 16'd321);
    reg_write(RegCalAmpAddr, 16'h2AA);
    wait_bcs(1);
    for (int unsigned trial = 0; trial < 3; trial++) begin
      @(negedge clk_480);
      outputs_before = periph;
      good = u_dut.u_global.u_copy_b.value_q;
      case (trial)
        0: force u_dut.u_global.u_copy_a.value_q = ~good;
        1: force u_dut.u_global.u_copy_b.value_q = ~good;
        default: force u_dut.u_global.u_copy_c.value_q = good ^ 1;
      endcase
      #(HalfPeriod / 2);
      checks++;
      if ((u_dut.u_global.u_copy_a.value_q == u_dut.u_global.u_copy_b.value_q)
          && (u_dut.u_global.u_copy_b.value_q == u_dut.u_global.u_copy_c.value_q)) begin
        fail($sformatf("upset in copy %0d did not take", trial));
      end
      if (periph != outputs_before)
        fail($sformatf("upset in copy %0d visible at the outputs", trial));
      case (trial)
        0: release u_dut.u_global.u_copy_a.value_q;
        1: release u_dut.u_global.u_copy_b.value_q;
        default: release u_dut.u_global.u_copy_c.value_q;
      endcase
      @(negedge clk_480);
      checks++;
      if ((u_dut.u_global.u_copy_a.value_q != good) || (u_dut.u_global.u_copy_b.value_q != good)
          || (u_dut.u_global.u_copy_c.value_q != good)) begin
        fail($sformatf("upset in copy %0d not corrected after one cycle", trial));
      end
      if (periph != outputs_before) fail($sformatf("upset in copy %0d changed the outputs", trial));
    end
    reg_read(RegLatencyAddr);
    settle_reads("forced upsets");

    // The matrix copy votes and corrects like the registers
    for (int unsigned trial = 0; trial < 3; trial++) begin
      matrix_cfg_t matrix_before;
      matrix_cfg_t matrix_good;
      @(negedge clk_480);
      matrix_before = matrix;
      matrix_good   = u_dut.u_matrix.u_copy_b.value_q;
      case (trial)
        0: force u_dut.u_matrix.u_copy_a.value_q = ~matrix_good;
        1: force u_dut.u_matrix.u_copy_b.value_q = ~matrix_good;
        default: force u_dut.u_matrix.u_copy_c.value_q = matrix_good ^ 1;
      endcase
      #(HalfPeriod / 2);
      checks++;
      if (matrix != matrix_before) fail($sformatf("matrix upset in copy %0d visible", trial));
      case (trial)
        0: release u_dut.u_matrix.u_copy_a.value_q;
        1: release u_dut.u_matrix.u_copy_b.value_q;
        default: release u_dut.u_matrix.u_copy_c.value_q;
      endcase
      @(negedge clk_480);
      checks++;
      if ((u_dut.u_matrix.u_copy_a.value_q != matrix_good)
          || (u_dut.u_matrix.u_copy_b.value_q != matrix_good)
          || (u_dut.u_matrix.u_copy_c.value_q != matrix_good)) begin
        fail($sformatf("matrix upset in copy %0d not corrected after one cycle", trial));
      end
    end
    $display("[tb_jr_cfg] matrix copy upsets: %0d checks, %0d errors", checks, errors);
  endtask

  // Write one matrix register in a given phase and check the BC in which the copy changes
  task automatic matrix_write_directed(input logic [7:0] address, input logic [15:0] value,
                                       input int unsigned phase);
    int unsigned changes;
    int unsigned write_bc;
    matrix_cfg_t matrix_at_write;
    wait_bcs(1);
    wait_phase(phase);
    changes = matrix_changes;
    write_bc = bc_now();
    matrix_at_write = matrix;
    reg_write_now(address, value);
    checks++;
    if (matrix != matrix_at_write)
      fail($sformatf("matrix copy changed in the cycle after a phase %0d write", phase));
    wait_bcs(3);
    checks++;
    if ((matrix_changes != changes + 1)
        || (matrix_change_bc != write_bc + ((phase < EdgesPerBc - 1) ? 1 : 2))
        || (matrix_change_phase != 0)) begin
      fail($sformatf(
           "write in BC %0d phase %0d: %0d changes, last in BC %0d phase %0d",
           write_bc,
           phase,
           matrix_changes - changes,
           matrix_change_bc,
           matrix_change_phase
           ));
    end
  endtask

  // Matrix writes land at the start of the next BC, never within one
  task automatic test_matrix_timing();
    logic [7:0] addresses[3] = '{RegLatencyAddr, RegTotCtrlAddr, RegWindowPhaseAddr};
    int unsigned start_checks = matrix_checks;

    // Release phase, then the phases either side of the load
    matrix_write_directed(RegLatencyAddr, (stored[RegLatencyAddr] == 16'd700) ? 16'd701 : 16'd700,
                          10);
    checks++;
    if (periph.latency != stored[RegLatencyAddr][9:0]) fail("periphery latency not updated");
    matrix_write_directed(RegWindowPhaseAddr, 16'((stored[RegWindowPhaseAddr] + 5) % 12), 11);
    matrix_write_directed(RegTotCtrlAddr, stored[RegTotCtrlAddr] ^ 16'h00F1, 0);
    matrix_write_directed(RegLatencyAddr, 16'd16, 9);
    $display("[tb_jr_cfg] matrix copy directed writes: %0d checks, %0d errors", checks, errors);

    // Random phases, values and gaps
    for (int unsigned write = 0; write < 400; write++) begin
      wait_phase($urandom_range(0, EdgesPerBc - 1));
      if ($urandom_range(0, 7) == 0) wait_bcs($urandom_range(1, 3));
      reg_write_now(addresses[$urandom_range(0, 2)], 16'($urandom));
    end
    wait_bcs(3);
    checks++;
    if (matrix_writes.size() != 0) fail("matrix writes left over");
    check_outputs("after matrix writes");
    $display("[tb_jr_cfg] matrix copy random writes: %0d cycle checks, %0d changes, %0d errors",
             matrix_checks - start_checks, matrix_changes, errors);
  endtask

  // Read STATUS with the streaming flag changing in the mode decision of the read's BC, phase 11
  task automatic status_read_at_decision(input bit streaming_next);
    request_slot();
    request.write = 1'b0;
    request.read  = 1'b1;
    request.addr  = RegStatusAddr;
    @(negedge clk_480);
    request   = '0;
    streaming = streaming_next;
    expected_reads.push_back(model_read(RegStatusAddr));
    expected_addresses.push_back(RegStatusAddr);
  endtask

  // Writes passed on to the trigger unit, held LATENCY writes, the new registers and STATUS
  task automatic test_stream();
    reset_design();
    wait (bx_valid);
    wait_bcs(2);
    streaming = 1'b0;

    // Triggered mode: LATENCY acts at once, FRAME_LENGTH waits for an entry write
    reg_write(RegFrameLengthAddr, 16'h0003);
    reg_write(RegLatencyAddr, 16'd40);
    reg_read(RegFrameLengthAddr);
    reg_read(RegStreamCtrlAddr);
    check_outputs("frame length written");

    // Entry write, then a held LATENCY write and a second enable write that is no entry
    reg_write(RegStreamCtrlAddr, 16'hFFFF);
    reg_write(RegLatencyAddr, 16'd60);
    reg_write(RegStreamCtrlAddr, 16'h0001);
    reg_write(RegFrameLengthAddr, 16'h0000);
    reg_read(RegLatencyAddr);
    reg_read(RegStreamCtrlAddr);
    settle_reads("entry write and held LATENCY write");
    wait_bcs(2);
    checks++;
    if ((latency_force != 10'd40) || (matrix.latency != 10'd40)) begin
      fail($sformatf(
           "held write changed the latency in force to %0d, matrix %0d",
           latency_force,
           matrix.latency
           ));
    end

    // Streaming in effect: clearing the enable passes nothing on, and LATENCY stays held
    streaming = 1'b1;
    reg_write(RegStreamCtrlAddr, 16'h0000);
    reg_write(RegLatencyAddr, 16'd70);
    reg_read(RegStatusAddr);
    settle_reads("writes while streaming");
    wait_bcs(2);
    checks++;
    if ((latency_force != 10'd40) || (matrix.latency != 10'd40)) begin
      fail("a write while streaming changed the latency in force");
    end

    // The next entry takes the held value
    streaming = 1'b0;
    reg_write(RegStreamCtrlAddr, 16'h0001);
    wait_bcs(2);
    checks++;
    if ((latency_force != 10'd70) || (matrix.latency != 10'd70)) begin
      fail($sformatf(
           "entry write latched %0d, matrix %0d, expected 70", latency_force, matrix.latency));
    end
    reg_write(RegStreamCtrlAddr, 16'h0000);
    reg_write(RegLatencyAddr, 16'd33);
    wait_bcs(2);
    checks++;
    if (matrix.latency != 10'd33) fail("LATENCY write in triggered mode did not act at once");
    check_outputs("stream registers");

    // STATUS.streaming follows the mode decision of the read's own BC
    status_read_at_decision(1'b1);
    status_read_at_decision(1'b1);
    status_read_at_decision(1'b0);
    status_read_at_decision(1'b0);
    settle_reads("STATUS.streaming at the mode decision");
    streaming = 1'b0;
  endtask

  // Expected chain contents after loading words, the first bit ending at the top pixel's bit 7
  function automatic bit loaded_bit(input logic [15:0] words[], input int unsigned k,
                                    input int unsigned position);
    int unsigned step = ChainBits - 1 - position;
    return words[step/2][8*(step%2)+k];
  endfunction

  task automatic load_words(input logic [15:0] words[]);
    foreach (words[index]) begin
      reg_write(RegPixcfgDataAddr, words[index]);
      wait_bcs(3);
      if (pixcfg_steps_left != 0) pixcfg_steps_left = 0;
    end
  endtask

  task automatic check_chains(input int unsigned column, input logic [15:0] words[],
                              input string step);
    for (int unsigned k = 0; k < CorePixelCols; k++) begin
      for (int unsigned position = 0; position < ChainBits; position++) begin
        checks++;
        if (chain[column][k][position] != loaded_bit(words, k, position)) begin
          fail($sformatf("%s: column %0d chain %0d bit %0d wrong", step, column, k, position));
          return;
        end
      end
    end
  endtask

  // Load a column, read it back with recirculation, load every column at once
  task automatic test_pixcfg();
    logic [15:0] words[] = new[ChainBits / 2];
    logic [15:0] others[] = new[ChainBits / 2];
    int unsigned shifted[NumCols];
    foreach (words[index]) words[index] = 16'($urandom);
    foreach (others[index]) others[index] = 16'($urandom);
    reg_write(RegPixcfgColAddr, 16'h0001);
    reg_write(RegPixcfgCtrlAddr, 16'h0000);
    reg_read(RegPixcfgStatusAddr);
    foreach (shifted[column]) shifted[column] = shift_bcs[column];
    load_words(words);
    check_chains(1, words, "load of column 1");
    if ((shift_bcs[0] != shifted[0]) || (shift_bcs[2] != shifted[2])
        || (shift_bcs[1] - shifted[1] != ChainBits)) begin
      fail("steps reached the wrong columns");
    end

    // Read back without changing the chains
    reg_write(RegPixcfgCtrlAddr, 16'h0001);
    foreach (words[index]) begin
      reg_write(RegPixcfgDataAddr, 16'($urandom));
      request_slot();
      request.write = 1'b0;
      request.read  = 1'b1;
      request.addr  = RegPixcfgStatusAddr;
      @(negedge clk_480);
      request = '0;
      expected_reads.push_back(16'h0001);
      expected_addresses.push_back(RegPixcfgStatusAddr);
      wait_bcs(3);
      pixcfg_read_expect = words[index];
      pixcfg_steps_left  = 0;
      reg_read(RegPixcfgRdataAddr);
      reg_read(RegPixcfgStatusAddr);
    end
    settle_reads("readback with recirculation");
    check_chains(1, words, "column 1 after readback");

    // Every column at once, read back from column 2
    reg_write(RegPixcfgCtrlAddr, 16'h0000);
    reg_write(RegPixcfgColAddr, 16'h8002);
    load_words(others);
    for (int unsigned column = 0; column < NumCols; column++) begin
      check_chains(column, others, $sformatf("load of every column, column %0d", column));
    end
    reg_write(RegPixcfgCtrlAddr, 16'h0001);
    reg_write(RegPixcfgColAddr, 16'h0002);
    foreach (others[index]) begin
      reg_write(RegPixcfgDataAddr, 16'h0000);
      wait_bcs(3);
      pixcfg_read_expect = others[index];
      pixcfg_steps_left  = 0;
      reg_read(RegPixcfgRdataAddr);
    end
    settle_reads("load of every column and readback of one");
    check_chains(0, others, "column 0 untouched by a single-column readback");
  endtask

  // A periphery reset falling in any phase of the BC in which a shift step runs. The step completes
  // at the next clk_bx edge, no later step runs, and the matrix copy keeps its values until the
  // matrix sees the reset.
  task automatic pixcfg_reset_case(input int unsigned step, input int unsigned phase);
    logic [15:0] word;
    bit expected[NumCols][CorePixelCols][ChainBits];
    int unsigned shifted[NumCols];
    int unsigned write_bc;
    int unsigned fall_bc;
    logic [7:0] step_byte;
    matrix_cfg_t matrix_before;
    int unsigned errors_before = errors;

    // Matrix registers away from their reset values, every column selected
    reg_write(RegLatencyAddr, 16'(600 + 16 * step + phase));
    reg_write(RegTotCtrlAddr, 16'h0151);
    reg_write(RegWindowPhaseAddr, 16'(phase));
    reg_write(RegPixcfgColAddr, 16'h8000);
    reg_write(RegPixcfgCtrlAddr, 16'h0000);
    wait_bcs(2);
    matrix_before = matrix;
    checks++;
    if (matrix == matrix_expected_reset()) fail("matrix copy at its reset values before the fall");

    // Expected chains after the steps that run up to the BC of the fall
    word = 16'($urandom);
    expected = chain;
    for (int unsigned done = 0; done <= step; done++) begin
      step_byte = (done == 0) ? word[7:0] : word[15:8];
      for (int unsigned column = 0; column < NumCols; column++) begin
        for (int unsigned k = 0; k < CorePixelCols; k++) begin
          for (int position = ChainBits - 1; position > 0; position--) begin
            expected[column][k][position] = expected[column][k][position-1];
          end
          expected[column][k][0] = step_byte[k];
        end
      end
    end
    foreach (shifted[column]) shifted[column] = shift_bcs[column];

    // Write the word, whose steps run in BCs write_bc + 1 and + 2, and fall in the chosen one
    reg_write(RegPixcfgDataAddr, word);
    write_bc = bc_now();
    fall_bc  = write_bc + 1 + step;
    do @(negedge clk_480); while ((bc_now() != fall_bc) || (phase_now() != phase));
    #(HalfPeriod / 2);
    rst_n   = 1'b0;
    request = '0;

    // The copy holds through BC fall_bc + 1, then shows the reset values
    wait_phase(0);
    @(negedge clk_480);
    checks++;
    if (matrix != matrix_before) fail($sformatf("phase %0d fall: copy changed in BC f", phase));
    wait_bcs(1);
    checks++;
    if (matrix != matrix_expected_reset()) begin
      fail($sformatf("phase %0d fall: copy not at its reset values in BC f + 1", phase));
    end
    wait_bcs(2);

    // Whole steps only, and none after the BC of the fall
    for (int unsigned column = 0; column < NumCols; column++) begin
      checks++;
      if (shift_bcs[column] - shifted[column] != step + 1) begin
        fail($sformatf(
             "step %0d, phase %0d fall: column %0d shifted %0d times, expected %0d",
             step + 1,
             phase,
             column,
             shift_bcs[column] - shifted[column],
             step + 1
             ));
      end
      checks++;
      if (chain[column] != expected[column]) begin
        fail($sformatf("step %0d, phase %0d fall: column %0d chains", step + 1, phase, column));
      end
      checks++;
      if (pixcfg[column] != '0) fail($sformatf("phase %0d fall: drivers not cleared", phase));
    end

    // Leave the reset and wait until the copy loads again
    model_reset();
    pixcfg_steps_left = 0;
    @(negedge clk_480);
    rst_n = 1'b1;
    wait (periph_running);
    wait_bcs(1);
    if (errors != errors_before) begin
      $display("[tb_jr_cfg] periphery reset in phase %0d of step %0d: FAIL", phase, step + 1);
    end
  endtask

  task automatic test_pixcfg_reset();
    int unsigned changes_before = drive_changes;
    reset_design();
    wait (periph_running);
    wait_bcs(1);
    for (int unsigned step = 0; step < 2; step++) begin
      for (int unsigned phase = 0; phase < EdgesPerBc; phase++) begin
        pixcfg_reset_case(step, phase);
      end
      $display("[tb_jr_cfg] periphery reset in every phase of step %0d: %0d checks, %0d errors",
               step + 1, checks, errors);
    end
    $display("[tb_jr_cfg] matrix-facing register changes: %0d, %0d between clk_bx edges",
             drive_changes - changes_before, drive_errors);
  endtask

  // Stop a hung run
  initial begin
    wait_bcs(WatchdogBcs);
    $display("tb_jr_cfg: FAIL, watchdog expired after %0d BCs", WatchdogBcs);
    $fatal(1, "watchdog");
  end

  initial begin
    // Start high so the first reset is an edge. Both domains start in reset, and the matrix
    // leaves it first.
    rst_n = 1'b1;
    rst_bx_n = 1'b1;
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    rst_bx_n = 1'b0;
    request = '0;
    {locked, bad_frame, lock_loss, timeout, read_unknown, read_dropped, event_sent} = '0;
    accepted = '0;
    refused = '0;
    ignored = '0;
    streaming = 1'b0;
    tags_pending = '0;
    out_busy = 1'b0;
    matrix_in_reset = 1'b0;
    svc_ready = 1'b1;
    mon_value = 32'h0;
    svc_received = 0;
    build_map();
    check_map_resets();
    matrix_reset();
    wait_bcs(1);
    rst_bx_n = 1'b1;
    $display("[tb_jr_cfg] start");
    test_reset_values();
    test_write_read();
    test_counters();
    test_monitor();
    test_service_queue();
    test_upset();
    test_matrix_timing();
    test_pixcfg();
    test_stream();
    test_pixcfg_reset();
    if (errors == 0) begin
      $display("tb_jr_cfg: PASS, %0d checks, %0d matrix cycle checks, %0d service words", checks,
               matrix_checks, svc_received);
    end else begin
      $display("tb_jr_cfg: FAIL, %0d errors in %0d checks", errors, checks);
    end
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $fatal(1, "tb_jr_cfg failed");
    $finish;
  end

endmodule
