// Cluster stage formal harness

module tb_enc_cluster_formal
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;
#(
    parameter int unsigned COLUMNS     = 2,
    parameter int unsigned REGION_ROWS = 6
) (
    input logic                                  clk_i,
    input logic                                  advance_i,
    input logic                                  item_valid_i,
    input evb_item_kind_e                        kind_i,
    input logic                                  clustered_i,
    input logic                                  silent_i,
    input logic                                  tot_present_i,
    input logic                                  toa_present_i,
    input logic           [    CoreColWidth-1:0] column_i,
    input logic                                  column_last_i,
    input logic           [RegionIndexWidth-1:0] region_i,
    input logic           [    RegionPixels-1:0] hitmap_i,
    input logic           [    CoreColWidth-1:0] watch_column_i,
    input logic           [   PixelRowWidth-1:0] watch_row_i
);

  localparam int unsigned RowWidth = PixelRowWidth + 1;
  localparam int unsigned EndedRuns = GroupColumns * (OwnRuns + 1);

  logic                                            started_q = 1'b0;
  logic                                            take;
  logic                                            take_start;
  logic                                            take_record;
  logic                                            take_end;
  evb_item_t                                       item;
  hit_ranks_t                                      ranks;
  logic                                            update_valid;
  update_t                                         update;

  // Event order as the event builder keeps it
  logic                                            in_event_q = 1'b0;
  logic                                            clustered_q = 1'b0;
  logic                                            any_record_q = 1'b0;
  logic                                            column_done_q = 1'b0;
  logic       [    CoreColWidth-1:0]               last_column_q = '0;
  logic       [RegionIndexWidth-1:0]               last_region_q = '0;
  logic       [                 1:0]               seen_q = '0;
  logic       [                 1:0][RowWidth-1:0] last_row_q = '0;
  logic                                            order_ok;

  // Hits of the ended runs, and one watched pixel row
  logic       [ LossReportWidth-1:0]               item_hits;
  logic       [ LossReportWidth-1:0]               slots_hits;
  logic       [    CoreColWidth-1:0]               watch_column_q = '0;
  logic       [   PixelRowWidth-1:0]               watch_row_q = '0;
  logic       [   CorePixelCols-1:0]               watch_hit;
  logic       [   CorePixelCols-1:0]               watch_taken_q = '0;
  logic       [   CorePixelCols-1:0][         1:0] watch_sent_q = '0;
  logic       [   CorePixelCols-1:0][         1:0] watch_pending;
  logic       [   CorePixelCols-1:0]               watch_open;
  logic       [   CorePixelCols-1:0]               watch_once;
  logic       [   CorePixelCols-1:0]               watch_place_ok;
  logic       [       EndedRuns-1:0]               ended_sent;
  logic       [       EndedRuns-1:0][RowWidth-1:0] ended_start;
  logic       [       EndedRuns-1:0][RowWidth-1:0] ended_length;
  logic                                            ended_length_ok;
  logic                                            open_runs_ok;
  logic                                            end_update_q = 1'b0;
  logic                                            ended_full;
  logic                                            ended_other;
  logic                                            open_long;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Items

  assign take = started_q && advance_i && item_valid_i;
  assign take_start = take && (kind_i == ITEM_START);
  assign take_record = take && (kind_i == ITEM_RECORD);
  assign take_end = take && (kind_i == ITEM_END);

  always_comb begin
    item = '0;
    item.kind = kind_i;
    item.info.clustered = clustered_i;
    item.info.silent = silent_i;
    item.info.tot_present = tot_present_i;
    item.info.toa_present = toa_present_i;
    item.record.column = column_i;
    item.record.column_last = column_last_i;
    item.record.region = region_i;
    item.record.hitmap = hitmap_i;
  end

  // Hit ranks of the record, which the encoder counts on the way into its input buffer
  jr_enc_cluster_rank u_rank (
      .hitmap_i(item.record.hitmap),
      .ranks_o (ranks)
  );

  jr_enc_cluster_runs u_runs (
      .clk_i          (clk_i),
      .rst_ni         (started_q),
      .advance_i      (advance_i),
      .in_item_valid_i(item_valid_i),
      .in_item_i      (item),
      .in_ranks_i     (ranks),
      .update_valid_o (update_valid),
      .update_o       (update)
  );

  // Only the ended runs and their hits are followed; the codes go unread
  /* verilator lint_off PINCONNECTEMPTY */
  jr_enc_cluster_slots u_slots (
      .clk_i               (clk_i),
      .rst_ni              (started_q),
      .advance_i           (advance_i),
      .update_valid_i      (update_valid),
      .update_i            (update),
      .slots_valid_o       (),
      .slots_region_col_o  (),
      .slots_column_o      (),
      .slots_own_pixels_o  (),
      .slots_other_pixels_o(),
      .slots_own_o         (),
      .slots_low_o         (),
      .slots_high_o        (),
      .slots_other_o       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Environment

  // Records ascend by core column, and by region within a column. A column's last record
  // is marked, and the next record starts a later column.
  always_comb begin
    order_ok = (32'(column_i) < COLUMNS) && (32'(region_i) < 2 * REGION_ROWS) && (hitmap_i != '0);
    if (any_record_q) begin
      if (column_done_q) begin
        order_ok &= column_i > last_column_q;
      end else begin
        order_ok &= (column_i == last_column_q) && (region_i > last_region_q);
      end
    end
  end

  item_kind_m :
  assume property (@(posedge clk_i) !take
      || (kind_i == ITEM_START) || (kind_i == ITEM_RECORD) || (kind_i == ITEM_END));

  item_start_m :
  assume property (@(posedge clk_i) !take_start || !in_event_q);

  item_record_m :
  assume property (@(posedge clk_i) !take_record || (in_event_q && order_ok));

  item_end_m :
  assume property (@(posedge clk_i) !take_end || in_event_q);

  // The watched pixel lies in the matrix and stays the same
  watch_range_m :
  assume property (@(posedge clk_i) (32'(watch_column_i) < COLUMNS)
      && (32'(watch_row_i) < REGION_ROWS * RegionPixelRows));

  watch_stable_m :
  assume property (@(posedge clk_i) !started_q
      || ((watch_column_i == watch_column_q) && (watch_row_i == watch_row_q)));

  always_ff @(posedge clk_i) begin
    watch_column_q <= watch_column_i;
    watch_row_q    <= watch_row_i;
  end

  // Follow the event and the last record of each region column in the current core column
  always_ff @(posedge clk_i) begin
    if (take_start) begin
      in_event_q    <= 1'b1;
      clustered_q   <= clustered_i && !silent_i;
      any_record_q  <= 1'b0;
      column_done_q <= 1'b0;
      seen_q        <= '0;
    end else if (take_end) begin
      in_event_q <= 1'b0;
    end else if (take_record) begin
      any_record_q  <= 1'b1;
      column_done_q <= column_last_i;
      last_column_q <= column_i;
      last_region_q <= region_i;
      if (any_record_q && (column_i != last_column_q)) begin
        seen_q <= '0;
      end
      seen_q[region_i[0]] <= 1'b1;
      last_row_q[region_i[0]] <= RowWidth'(region_i[RegionIndexWidth-1:1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Hits

  // Runs ended by the record in the update register, as its item will hold them: three of each
  // pixel column of the record's region column, then one of each pixel column of the other
  always_comb begin
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      for (int unsigned run = 0; run < OwnRuns; run++) begin
        ended_sent[OwnRuns*index+run]   = update_valid && u_slots.own_runs[index][run].sent;
        ended_start[OwnRuns*index+run]  = RowWidth'(u_slots.own_runs[index][run].start);
        ended_length[OwnRuns*index+run] = RowWidth'(u_slots.own_runs[index][run].length);
      end
      ended_sent[GroupColumns*OwnRuns+index]   = update_valid && u_slots.other_runs[index].sent;
      ended_start[GroupColumns*OwnRuns+index]  = RowWidth'(u_slots.other_runs[index].start);
      ended_length[GroupColumns*OwnRuns+index] = RowWidth'(u_slots.other_runs[index].length);
    end
  end

  for (genvar pixel_col = 0; pixel_col < CorePixelCols; pixel_col++) begin : g_pixel_col
    localparam int unsigned Index = pixel_col % GroupColumns;
    localparam logic RegionCol = pixel_col >= GroupColumns;

    logic own;
    logic [RowWidth-1:0] open_start;
    logic [RowWidth-1:0] open_length;

    // Find the watched pixel among the runs the update ends
    assign own = update.region_col == RegionCol;
    assign open_start = RowWidth'(u_runs.data_q[pixel_col].start);
    assign open_length = RowWidth'(u_runs.data_q[pixel_col].length);

    always_comb begin
      watch_pending[pixel_col] = '0;
      for (int unsigned run = 0; run < OwnRuns + 1; run++) begin
        int unsigned slot;
        logic        counted;
        slot = (run < OwnRuns) ? OwnRuns * Index + run : GroupColumns * OwnRuns + Index;
        counted = ended_sent[slot] && ((run < OwnRuns) == own);
        if (counted && (update.column == watch_column_q)
            && (ended_start[slot] <= RowWidth'(watch_row_q))
            && (RowWidth'(watch_row_q) < ended_start[slot] + ended_length[slot])) begin
          watch_pending[pixel_col] = watch_pending[pixel_col] + 1'b1;
        end
      end
    end

    // The watched pixel of this pixel column
    assign watch_hit[pixel_col] = (column_i == watch_column_q) && (region_i[0] == RegionCol)
        && (region_i[RegionIndexWidth-1:1] == watch_row_q[PixelRowWidth-1:2])
        && hitmap_i[{watch_row_q[1:0], 2'(Index)}];

    assign watch_open[pixel_col] = u_runs.open_q[pixel_col]
        && (u_runs.column_q == watch_column_q) && (open_start <= RowWidth'(watch_row_q))
        && (RowWidth'(watch_row_q) < open_start + open_length);

    always_ff @(posedge clk_i) begin
      if (take_start) begin
        watch_taken_q[pixel_col] <= 1'b0;
        watch_sent_q[pixel_col]  <= '0;
      end else begin
        if (take_record && clustered_q && watch_hit[pixel_col]) begin
          watch_taken_q[pixel_col] <= 1'b1;
        end
        if (started_q && advance_i) begin
          watch_sent_q[pixel_col] <= watch_sent_q[pixel_col] + watch_pending[pixel_col];
        end
      end
    end

    assign watch_once[pixel_col] = 3'(watch_sent_q[pixel_col]) + 3'(watch_pending[pixel_col])
        + 3'(watch_open[pixel_col]) == 3'(watch_taken_q[pixel_col]);

    // A watched pixel taken lies in a region the event has passed
    assign watch_place_ok[pixel_col] = !watch_taken_q[pixel_col] || (any_record_q
        && ((watch_column_q < last_column_q) || ((watch_column_q == last_column_q)
        && ({watch_row_q[PixelRowWidth-1:2], RegionCol} <= last_region_q))));
  end

  // The item counts the pixels of its runs, as the slots pass them on
  always_comb begin
    slots_hits = '0;
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      for (int unsigned run = 0; run < OwnRuns; run++) begin
        slots_hits = slots_hits + LossReportWidth'(u_slots.own_pixels[index][run]);
      end
      slots_hits = slots_hits + LossReportWidth'(u_slots.other_pixels[index]);
    end
  end

  always_comb begin
    item_hits = '0;
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      for (int unsigned run = 0; run < OwnRuns; run++) begin
        if (ended_sent[OwnRuns*index+run]) begin
          item_hits = item_hits + LossReportWidth'(ended_length[OwnRuns*index+run]);
        end
      end
      if (ended_sent[GroupColumns*OwnRuns+index]) begin
        item_hits = item_hits + LossReportWidth'(ended_length[GroupColumns*OwnRuns+index]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run shape

  always_comb begin
    ended_length_ok = 1'b1;
    for (int unsigned run = 0; run < EndedRuns; run++) begin
      if (ended_sent[run]) begin
        ended_length_ok &= (ended_length[run] != '0) && (32'(ended_length[run]) <= RunPixelsMax);
      end
    end
  end

  // An open run reaches the top row of the last record of its region column
  always_comb begin
    open_runs_ok = 1'b1;
    for (int unsigned index = 0; index < CorePixelCols; index++) begin
      logic region_col;
      region_col = index >= GroupColumns;
      if (u_runs.open_q[index]) begin
        open_runs_ok &= in_event_q && clustered_q && !column_done_q && seen_q[region_col]
            && (u_runs.column_q == last_column_q)
            && (u_runs.data_q[index].length != '0)
            && (RowWidth'(u_runs.data_q[index].next_row) == last_row_q[region_col] + 1'b1)
            && (RowWidth'(u_runs.data_q[index].start) + RowWidth'(u_runs.data_q[index].length)
            == RowWidth'(u_runs.data_q[index].next_row) << 2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  // Every hit taken is in exactly one ended run or still open, and an item counts the pixels
  // of its runs
  watch_once_f :
  assert property (@(posedge clk_i) !started_q || (watch_once == '1));

  item_hits_f :
  assert property (@(posedge clk_i) !started_q || !update_valid || (slots_hits == item_hits));

  // No run is longer than 16 pixels
  ended_length_f :
  assert property (@(posedge clk_i) !started_q || ended_length_ok);

  // An open run reaches the top row of the last record of its region column
  open_runs_f :
  assert property (@(posedge clk_i) !started_q || open_runs_ok);

  // No run stays open after the last record of its column's part, or after the event end
  last_record_closes_f :
  assert property (@(posedge clk_i) !started_q || !update_valid || !update.last
      || (u_runs.open_q == '0));

  start_closed_f :
  assert property (@(posedge clk_i) !take_start || (u_runs.open_q == '0));

  // Helpers that keep the induction to reachable states
  watch_taken_place_f :
  assert property (@(posedge clk_i) !started_q || (watch_place_ok == '1));

  clustered_f :
  assert property (@(posedge clk_i) !started_q || (u_runs.clustered_q == clustered_q));

  last_rows_f :
  assert property (@(posedge clk_i) !started_q || ((any_record_q || (seen_q == '0))
      && (!seen_q[0] || (RowWidth'(last_region_q) >= last_row_q[0] << 1))
      && (!seen_q[1] || (RowWidth'(last_region_q) >= (last_row_q[1] << 1) + 1'b1))));

  // ---------------------------------------------------------------------------
  // Reachability

  // Mark the update of a clustered event end
  always_ff @(posedge clk_i) begin
    if (started_q && advance_i) begin
      end_update_q <= take_end && clustered_q;
    end
  end

  always_comb begin
    ended_full  = 1'b0;
    ended_other = 1'b0;
    open_long   = 1'b0;
    for (int unsigned run = 0; run < EndedRuns; run++) begin
      ended_full |= ended_sent[run] && (32'(ended_length[run]) == RunPixelsMax);
      ended_other |= ended_sent[run] && (run >= GroupColumns * OwnRuns);
    end
    for (int unsigned index = 0; index < CorePixelCols; index++) begin
      open_long |= u_runs.open_q[index] && (32'(u_runs.data_q[index].length) > RegionPixelRows);
    end
  end

  run_full_c :
  cover property (@(posedge clk_i) started_q && ended_full);

  run_other_c :
  cover property (@(posedge clk_i) started_q && ended_other);

  run_open_long_c :
  cover property (@(posedge clk_i) started_q && open_long);

  run_end_c :
  cover property (@(posedge clk_i) started_q && end_update_q && update_valid && (ended_sent != '0));

  watch_sent_c :
  cover property (@(posedge clk_i) started_q && (watch_sent_q != '0));

endmodule
