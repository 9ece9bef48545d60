// Cluster stage formal harness in simulation

module tb_enc_cluster_formal_sim;
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;

  localparam int unsigned Columns = 2;
  localparam int unsigned RegionRows = 6;
  localparam int unsigned NumCycles = 200_000;
  localparam int unsigned ReportCycles = 50_000;

  // A record of the event: core column, region, hitmap and the column's last mark
  typedef struct packed {
    logic [CoreColWidth-1:0]     column;
    logic [RegionIndexWidth-1:0] region;
    logic [RegionPixels-1:0]     hitmap;
    logic                        column_last;
  } record_t;

  logic                               clk;
  logic                               advance;
  logic                               item_valid;
  evb_item_kind_e                     kind;
  logic                               clustered;
  logic                               silent;
  logic                               tot_present;
  logic                               toa_present;
  record_t                            record;
  logic           [ CoreColWidth-1:0] watch_column;
  logic           [PixelRowWidth-1:0] watch_row;

  record_t                            records          [$];
  bit                                 in_event;
  int unsigned                        events;
  int unsigned                        clustered_events;
  int unsigned                        records_taken;
  int unsigned                        runs_ended;
  int unsigned                        full_runs;
  int unsigned                        other_runs;
  int unsigned                        watched_sent;

  tb_enc_cluster_formal #(
      .COLUMNS    (Columns),
      .REGION_ROWS(RegionRows)
  ) u_harness (
      .clk_i         (clk),
      .advance_i     (advance),
      .item_valid_i  (item_valid),
      .kind_i        (kind),
      .clustered_i   (clustered),
      .silent_i      (silent),
      .tot_present_i (tot_present),
      .toa_present_i (toa_present),
      .column_i      (record.column),
      .column_last_i (record.column_last),
      .region_i      (record.region),
      .hitmap_i      (record.hitmap),
      .watch_column_i(watch_column),
      .watch_row_i   (watch_row)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Hits of a record, mostly in whole pixel columns so that runs climb across regions
  function automatic logic [RegionPixels-1:0] draw_hitmap();
    logic [RegionPixels-1:0] hitmap;
    case ($urandom_range(
        0, 3
    ))
      0: hitmap = 16'h1111 << $urandom_range(0, RegionPixelCols - 1);
      1: hitmap = RegionPixels'($urandom()) | 16'h1111;
      2: hitmap = RegionPixels'($urandom()) & RegionPixels'($urandom());
      default: hitmap = RegionPixels'($urandom());
    endcase
    if (hitmap == '0) begin
      hitmap[$urandom_range(0, RegionPixels-1)] = 1'b1;
    end
    return hitmap;
  endfunction

  // Records of one event in the event builder's order, the last of each column marked, and
  // now and then an event cut before its end
  function automatic void draw_event();
    records.delete();
    for (int unsigned column = 0; column < Columns; column++) begin
      int unsigned region;
      if ($urandom_range(0, 3) == 0) begin
        continue;
      end
      region = $urandom_range(0, 2);
      while (region < 2 * RegionRows) begin
        record_t next;
        next.column = CoreColWidth'(column);
        next.region = RegionIndexWidth'(region);
        next.hitmap = draw_hitmap();
        next.column_last = 1'b0;
        records.push_back(next);
        region += ($urandom_range(0, 3) == 0) ? $urandom_range(2, 5) : 1;
      end
      records[$].column_last = 1'b1;
    end
    if ((records.size() > 1) && ($urandom_range(0, 9) == 0)) begin
      records = records[0:$urandom_range(0, records.size()-2)];
    end
  endfunction

  // Offer the next item of the event, or a start or end
  task automatic draw_inputs();
    advance = $urandom_range(0, 99) < 70;
    item_valid = $urandom_range(0, 99) < 80;
    record = '0;
    if (!in_event) begin
      kind = ITEM_START;
      clustered = $urandom_range(0, 99) < 80;
      silent = $urandom_range(0, 99) < 10;
      tot_present = $urandom_range(0, 1) == 0;
      toa_present = $urandom_range(0, 1) == 0;
    end else if (records.size() != 0) begin
      kind   = ITEM_RECORD;
      record = records[0];
    end else begin
      kind = ITEM_END;
    end
  endtask

  // Follow the items taken and what the run reached
  always @(posedge clk) begin
    if (u_harness.take) begin
      if (kind == ITEM_START) begin
        in_event = 1'b1;
        events++;
        clustered_events += clustered && !silent;
        draw_event();
      end else if (kind == ITEM_RECORD) begin
        void'(records.pop_front());
        records_taken++;
      end else begin
        in_event = 1'b0;
      end
    end
    if (u_harness.started_q && advance && u_harness.update_valid) begin
      runs_ended += $countones(u_harness.ended_sent);
      full_runs += u_harness.ended_full;
      other_runs += u_harness.ended_other;
    end
    watched_sent += (u_harness.watch_sent_q != '0) && u_harness.take && (kind == ITEM_START);
  end

  initial begin
    in_event = 1'b0;
    events = 0;
    clustered_events = 0;
    records_taken = 0;
    runs_ended = 0;
    full_runs = 0;
    other_runs = 0;
    watched_sent = 0;
    watch_column = CoreColWidth'($urandom_range(0, Columns - 1));
    watch_row = PixelRowWidth'($urandom_range(0, RegionRows * RegionPixelRows - 1));
    $display("[tb_enc_cluster_formal_sim] watching pixel row %0d of core column %0d, %0d cycles",
             watch_row, watch_column, NumCycles);
    draw_inputs();
    for (int unsigned cycle = 1; cycle <= NumCycles; cycle++) begin
      @(posedge clk);
      #0.5;
      draw_inputs();
      if (cycle % ReportCycles == 0) begin
        $display(
            "[tb_enc_cluster_formal_sim] cycle %0d: %0d events, %0d clustered, %0d records, %0d runs ended",
            cycle, events, clustered_events, records_taken, runs_ended);
      end
    end
    $display(
        "[tb_enc_cluster_formal_sim] %0d runs of 16 pixels, %0d ended in the other region column, %0d events with the watched pixel sent",
        full_runs, other_runs, watched_sent);

    // Fail a run that never reached the cases the properties speak of
    if ((clustered_events == 0) || (runs_ended == 0) || (full_runs == 0) || (other_runs == 0)
        || (watched_sent == 0)) begin
      $error(
          "[tb_enc_cluster_formal_sim] run did not reach a full run, an other-column run or a sent watched pixel");
    end
    $display("[tb_enc_cluster_formal_sim] done");
    $finish;
  end

endmodule
