// Reset from unknown state

`timescale 1ns / 1ps

module tb_jr_top_reset;
  import jr_pkg::*;

  localparam int unsigned NumPixCols = 2 * CorePixelCols;
  localparam int unsigned NumPixRows = 8 * RegionPixelRows;
  localparam int unsigned ResetBcs = 8;
  localparam int unsigned SettleBcs = 24;
  localparam int unsigned CheckBcs = 64;
  localparam int unsigned WatchdogBcs = 400;

  logic                                                           clk_bx;
  logic                                                           clk_480;
  logic                                                           rst_bx_n;
  logic                                                           rst_480_n;
  logic        [   NumPixCols-1:0][NumPixRows-1:0]                pix_disc;
  logic        [   NumPixCols-1:0][NumPixRows-1:0][TrimWidth-1:0] pix_trim;
  logic        [   NumPixCols-1:0][NumPixRows-1:0]                pix_inj_en;
  logic                                                           cal_strobe;
  logic        [              9:0]                                cal_amp;
  logic                                                           cmd;
  logic        [     NumLanes-1:0][ LaneWidth-1:0]                lane_data;
  logic        [NumHitOrLines-1:0]                                hit_or;
  logic                                                           busy;

  int unsigned                                                    edge_count;
  int unsigned                                                    errors;

  jr_top u_dut (
      .clk_bx_i    (clk_bx),
      .clk_480_i   (clk_480),
      .rst_bx_ni   (rst_bx_n),
      .rst_480_ni  (rst_480_n),
      .pix_disc_i  (pix_disc),
      .pix_trim_o  (pix_trim),
      .pix_inj_en_o(pix_inj_en),
      .cal_strobe_o(cal_strobe),
      .cal_amp_o   (cal_amp),
      .cmd_i       (cmd),
      .lane_data_o (lane_data),
      .hit_or_o    (hit_or),
      .busy_o      (busy)
  );

  // Drive both clocks, every twelfth clk_480 edge with a clk_bx edge
  initial begin
    clk_480 = 1'b0;
    clk_bx = 1'b0;
    edge_count = 0;
    forever begin
      #1.042ns;
      clk_480 = 1'b1;
      if (edge_count % PhasesPerBc == 0) clk_bx = 1'b1;
      if (edge_count % PhasesPerBc == PhasesPerBc / 2) clk_bx = 1'b0;
      #1.042ns;
      clk_480 = 1'b0;
      edge_count++;
    end
  end

  task automatic wait_bcs(input int unsigned count);
    repeat (count * PhasesPerBc) @(negedge clk_480);
  endtask

  // Report every output port that holds an X or Z bit
  task automatic check_known(input string when);
    if ($isunknown(pix_trim)) begin
      $error("%s: pix_trim_o has unknown bits", when);
      errors++;
    end
    if ($isunknown(pix_inj_en)) begin
      $error("%s: pix_inj_en_o has unknown bits", when);
      errors++;
    end
    if ($isunknown(cal_strobe)) begin
      $error("%s: cal_strobe_o is unknown", when);
      errors++;
    end
    if ($isunknown(cal_amp)) begin
      $error("%s: cal_amp_o is %b", when, cal_amp);
      errors++;
    end
    if ($isunknown(lane_data)) begin
      $error("%s: lane_data_o is %b", when, lane_data);
      errors++;
    end
    if ($isunknown(hit_or)) begin
      $error("%s: hit_or_o is %b", when, hit_or);
      errors++;
    end
    if ($isunknown(busy)) begin
      $error("%s: busy_o is unknown", when);
      errors++;
    end
  endtask

  // Stop a run that hangs
  initial begin
    wait_bcs(WatchdogBcs);
    $fatal(1, "watchdog: no result after %0d BCs", WatchdogBcs);
  end

  initial begin
    int unsigned bad_cycles;
    errors = 0;
    $timeformat(-9, 1, " ns", 0);

    // Leave resets and clocks unknown for a while, as at power-up
    rst_bx_n = 1'bx;
    rst_480_n = 1'bx;
    pix_disc = '0;
    cmd = 1'b0;
    wait_bcs(2);
    $display("[reset] %0t: asserting both resets from an unknown state", $realtime);

    // Check that the run did start from an unknown state
    if (!$isunknown(lane_data)) begin
      $error("before reset: lane_data_o is %h, so the flops did not start unknown", lane_data);
      errors++;
    end

    // Assert both resets with the clocks running
    rst_bx_n  = 1'b0;
    rst_480_n = 1'b0;
    wait_bcs(ResetBcs);

    // Check the lanes and busy in reset
    bad_cycles = 0;
    repeat (PhasesPerBc * 2) begin
      @(negedge clk_480);
      if (lane_data !== '0 || busy !== 1'b0) bad_cycles++;
    end
    if (bad_cycles != 0) begin
      $error("in reset: lanes not zero or busy not low in %0d of %0d cycles (lanes %h, busy %b)",
             bad_cycles, PhasesPerBc * 2, lane_data, busy);
      errors++;
    end else begin
      $display("[reset] %0t: lanes send zeros and busy is low in reset", $realtime);
    end

    // Release both resets between clock edges
    #0.5ns;
    rst_bx_n  = 1'b1;
    rst_480_n = 1'b1;
    $display("[reset] %0t: resets released, waiting %0d BCs for the synchronizers", $realtime,
             SettleBcs);
    wait_bcs(SettleBcs);

    // Check every output port in each cycle after reset
    check_known("after reset");
    bad_cycles = 0;
    repeat (CheckBcs * PhasesPerBc) begin
      @(negedge clk_480);
      if ($isunknown(
              {pix_trim, pix_inj_en, cal_strobe, cal_amp, lane_data, hit_or, busy}
          ) || busy !== 1'b0) begin
        bad_cycles++;
      end
    end
    check_known("end of run");
    if (bad_cycles != 0) begin
      $error("after reset: %0d of %0d cycles had an unknown output or busy high", bad_cycles,
             CheckBcs * PhasesPerBc);
      errors++;
    end else begin
      $display("[reset] %0t: every output known and busy low for %0d BCs", $realtime, CheckBcs);
    end

    if (errors == 0) begin
      $display("[reset] PASS");
      $display("1 passed, 0 failed");
      $finish;
    end
    $display("0 passed, 1 failed");
    $fatal(1, "[reset] FAIL: %0d errors", errors);
  end

endmodule
