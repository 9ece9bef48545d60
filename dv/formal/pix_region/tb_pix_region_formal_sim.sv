// Region formal harness in simulation

module tb_pix_region_formal_sim;
  import jr_pkg::*;
  import jr_pix_region_pkg::*;

  localparam int unsigned NumBcs = 40_000;
  localparam int unsigned ReportBcs = 10_000;
  localparam int unsigned ShortLatencyMax = 24;

  // Aim fewer triggers at waiting rows at long latency, so that some still expire
  localparam int unsigned AimShortPermille = 700;
  localparam int unsigned AimLongPermille = 10;
  localparam int unsigned RepeatPercent = 20;

  logic                            clk;
  logic         [     TsWidth-1:0] ts_start;
  logic         [LatencyWidth-1:0] latency;
  logic                            periph_rst;
  region_trig_t                    trig;
  logic         [RegionPixels-1:0] edges;
  logic         [RegionPixels-1:0] measuring;
  tot_mode_e                       tot_mode;
  logic         [    TotWidth-1:0] tot_knee;
  logic                            toa_enable;
  logic                            read_valid;
  logic         [    TagWidth-1:0] read_tag;
  logic                            grant_wanted;
  logic                            grant;
  int unsigned                     aim_permille;

  int unsigned                     row_matches;
  int unsigned                     entry_matches;
  int unsigned                     expiries;
  int unsigned                     drains;
  int unsigned                     refusals;
  int unsigned                     full_drops;

  tb_pix_region_formal u_harness (
      .clk_i       (clk),
      .ts_start_i  (ts_start),
      .latency_i   (latency),
      .periph_rst_i(periph_rst),
      .trig_i      (trig),
      .edge_i      (edges),
      .measuring_i (measuring),
      .tot_mode_i  (tot_mode),
      .tot_knee_i  (tot_knee),
      .toa_enable_i(toa_enable),
      .read_valid_i(read_valid),
      .read_tag_i  (read_tag),
      .grant_i     (grant)
  );

  // Grant only a ready region, as the harness assumes
  assign grant = grant_wanted && read_valid && u_harness.lbuf_ready;

  initial begin
    clk = 1'b0;
    forever #12.5 clk = ~clk;
  end

  // Draw the inputs of one BC after the rising edge
  task automatic draw_inputs();
    logic [TsWidth-1:0] back;
    periph_rst = ($urandom_range(0, 999) < 2);
    trig = '0;
    if ($urandom_range(0, 99) < 30) begin
      back = TsWidth'($urandom_range(0, 32'(u_harness.window) + 3));
      trig.valid = 1'b1;
      trig.label = u_harness.ts_q - back;

      // Aim triggers at a row or entry that still waits, to reach matches at long latency
      if ($urandom_range(0, 999) < aim_permille) begin
        for (int unsigned item = 0; item < $bits(u_harness.item_open); item++) begin
          if (u_harness.item_open[item] && ($urandom_range(0, 1) == 0)) begin
            trig.label = u_harness.item_label[item];
          end
        end

        // Name a triggered entry again, which must keep its first tag
      end else if ($urandom_range(0, 99) < RepeatPercent) begin
        for (int unsigned entry = 0; entry < $bits(u_harness.shadow_triggered_q); entry++) begin
          if (u_harness.shadow_triggered_q[entry] && ($urandom_range(0, 1) == 0)) begin
            trig.label = u_harness.shadow_label_q[entry];
          end
        end
      end
      trig.tag = TagWidth'($urandom());
      trig.discard = ($urandom_range(0, 99) < 10);
    end
    edges = '0;
    if ($urandom_range(0, 99) < 40) edges = RegionPixels'($urandom()) & RegionPixels'($urandom());
    measuring = RegionPixels'($urandom()) & RegionPixels'($urandom()) & RegionPixels'($urandom());
    tot_mode = tot_mode_e'($urandom_range(0, 3));
    tot_knee = TotWidth'($urandom());
    toa_enable = ($urandom_range(0, 1) == 0);
    read_valid = ($urandom_range(0, 99) < 60);
    read_tag = TagWidth'($urandom());
    grant_wanted = ($urandom_range(0, 99) < 70);
  endtask

  // Count what the run reached
  always @(posedge clk) begin
    if (u_harness.rst_ni && !periph_rst) begin
      row_matches <= row_matches + $countones(u_harness.u_staging.row_match);
      entry_matches <= entry_matches + $countones(u_harness.u_lbuf.entry_match);
      expiries <= expiries + $countones(
          u_harness.u_lbuf.entry_freed
          & ~u_harness.u_lbuf.entry_refused & ~u_harness.u_lbuf.entry_drained
      );
      drains <= drains + $countones(u_harness.u_lbuf.entry_drained);
      refusals <= refusals + $countones(u_harness.u_lbuf.entry_refused);
      full_drops <= full_drops + 32'(u_harness.lbuf_lost_buffer != '0);
    end
  end

  initial begin
    row_matches = 0;
    entry_matches = 0;
    expiries = 0;
    drains = 0;
    refusals = 0;
    full_drops = 0;
    ts_start = TsWidth'($urandom());
    if ($urandom_range(0, 1) == 0) begin
      latency = LatencyWidth'($urandom_range(0, ShortLatencyMax));
    end else begin
      latency = LatencyWidth'($urandom_range(16, (1 << LatencyWidth) - 1));
    end
    aim_permille = (32'(latency) <= ShortLatencyMax) ? AimShortPermille : AimLongPermille;
    draw_inputs();
    $display("[tb_pix_region_formal_sim] latency %0d, timestamp from %0d, %0d BCs", latency,
             ts_start, NumBcs);

    for (int unsigned bc = 1; bc <= NumBcs; bc++) begin
      @(posedge clk);
      #1;
      draw_inputs();
      if (bc % ReportBcs == 0) begin
        $display(
            "[tb_pix_region_formal_sim] BC %0d: %0d row and %0d entry matches, %0d expiries, %0d drains, %0d refusals, %0d full drops",
            bc, row_matches, entry_matches, expiries, drains, refusals, full_drops);
      end
    end

    // Fail a run that never reached the cases the properties speak of
    if (row_matches == 0 || entry_matches == 0 || expiries == 0 || drains == 0) begin
      $error(
          "[tb_pix_region_formal_sim] run did not reach a row match, entry match, expiry and drain");
    end
    $display("[tb_pix_region_formal_sim] done");
    $finish;
  end

endmodule
