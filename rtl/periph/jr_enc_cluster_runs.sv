// Cluster stage open runs and run update

module jr_enc_cluster_runs
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       advance_i,
    input  logic       in_item_valid_i,
    // Only the event flags and the record are read here
    // verilator lint_off UNUSEDSIGNAL
    input  evb_item_t  in_item_i,
    // verilator lint_on UNUSEDSIGNAL
    input  hit_ranks_t in_ranks_i,
    output logic       update_valid_o,
    output update_t    update_o
);

  logic                                                                   in_start;
  logic                                                                   in_record;
  logic                                                                   in_end;
  logic                                                                   clustered_q;
  logic                                                                   first_q;
  logic                                                                   tot_present_q;
  logic                                                                   toa_present_q;
  logic                                                                   clustered_d;
  logic                                                                   update_enable;
  logic                                                                   update_record;
  logic                                                                   update_end;
  logic                                                                   last;
  logic                                                                   region_col;
  logic         [RegionRowWidth-1:0]                                      region_row;
  logic         [RegionRowWidth-1:0]                                      next_row;
  logic         [  CoreColWidth-1:0]                                      column_q;
  logic         [  CoreColWidth-1:0]                                      column;
  logic         [ EntrySlotsMax-1:0][       TotWidth-1:0]                 toa_slots;
  pixel_field_t [  RegionPixels-1:0]                                      pixel_fields;
  logic         [ CorePixelCols-1:0]                                      open_q;
  open_run_t    [ CorePixelCols-1:0]                                      data_q;
  open_run_t    [ CorePixelCols-1:0]                                      runs_q;
  open_run_t    [ CorePixelCols-1:0]                                      runs_d;
  open_run_t    [  GroupColumns-1:0]                                      own;
  open_run_t    [  GroupColumns-1:0]                                      other;
  open_run_t    [  GroupColumns-1:0]                                      own_next;
  held_run_t    [  GroupColumns-1:0]                                      other_held;
  logic         [  GroupColumns-1:0][RegionPixelRows-1:0]                 column_hits;
  logic         [  GroupColumns-1:0][RegionPixelRows-1:0][FieldWidth-1:0] column_fields;
  logic         [  GroupColumns-1:0]                                      adjacent;
  column_step_t [  GroupColumns-1:0]                                      steps;
  logic                                                                   update_valid_q;
  update_t                                                                update_d;
  update_t                                                                update_q;

  assign in_start = in_item_valid_i && (in_item_i.kind == ITEM_START);
  assign in_record = in_item_valid_i && (in_item_i.kind == ITEM_RECORD);
  assign in_end = in_item_valid_i && (in_item_i.kind == ITEM_END);

  // Hold the event's clustering from its start; a discard read is never clustered
  assign clustered_d = in_item_i.info.clustered && !in_item_i.info.silent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clustered_q   <= 1'b0;
      tot_present_q <= 1'b1;
      toa_present_q <= 1'b0;
    end else if (advance_i && in_start) begin
      clustered_q   <= clustered_d;
      tot_present_q <= in_item_i.info.tot_present;
      toa_present_q <= in_item_i.info.toa_present;
    end
  end

  assign update_record = clustered_q && in_record;
  assign update_end = clustered_q && in_end;
  assign update_enable = advance_i && (update_record || update_end);

  // The event end closes every run as the last record of region column 0 without hits
  assign last = update_end || in_item_i.record.column_last;
  assign region_col = update_end ? 1'b0 : in_item_i.record.region[0];
  assign region_row = in_item_i.record.region[RegionIndexWidth-1:1];
  assign next_row = region_row + 1'b1;
  assign column = update_end ? column_q : in_item_i.record.column;

  // Mark the first record of the event, which starts a new core column
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (advance_i && (in_start || update_record)) begin
      first_q <= in_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_q <= '0;
    end else if (advance_i && update_record) begin
      column_q <= in_item_i.record.column;
    end
  end

  // Take each pixel's ToT slot by its rank, and its ToA slot by the same rank behind the stored
  // ToT fields, with 0 and 15 for fields the row did not store
  always_comb begin
    toa_slots = in_item_i.record.slots;
    if (in_item_i.record.layout.tot) begin
      toa_slots = in_item_i.record.slots >> (in_ranks_i.count * TotWidth);
    end
  end

  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      logic [HitCountWidth-1:0] rank;
      rank = in_ranks_i.below[pixel/RegionPixelCols] + HitCountWidth'(in_ranks_i.left[pixel]);
      pixel_fields[pixel].tot = in_item_i.record.layout.tot ? in_item_i.record.slots[rank] : '0;
      pixel_fields[pixel].toa = in_item_i.record.layout.toa ? toa_slots[rank] : ToaAbsent;
    end
  end

  // Pick the runs of the record's own region column and of the other one
  always_comb begin
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      own[index] = region_col ? runs_q[GroupColumns+index] : runs_q[index];
      other[index] = region_col ? runs_q[index] : runs_q[GroupColumns+index];
      other_held[index] = '{
          other[index].open,
          other[index].length,
          other[index].start,
          other[index].next_row,
          other[index].fields
      };
      for (int unsigned row = 0; row < RegionPixelRows; row++) begin
        column_hits[index][row] = update_end ? 1'b0 :
            in_item_i.record.hitmap[row*RegionPixelCols+index];
        column_fields[index][row] = pixel_fields[row*RegionPixelCols+index];
      end
      adjacent[index] = own[index].open && (own[index].next_row == region_row);
      steps[index] = column_step(adjacent[index], column_hits[index], own[index].length);
    end
  end

  // Update the run of each own pixel column: continue it, end it at its 16th pixel or at a
  // row without a hit, and keep open the run that reaches the record's top row
  always_comb begin
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      column_step_t step;
      logic [1:0] fresh_start;
      step = steps[index];

      // Find the lowest row of the fresh hits that reach the top row
      fresh_start = 2'd3;
      for (int row = RegionPixelRows - 2; row >= 0; row--) begin
        if (step.fresh[row] && (fresh_start == 2'(row + 1))) begin
          fresh_start = 2'(row);
        end
      end

      // Shift the record's four rows into the fields of every run that stays open. A run is
      // read back from its length, so the rows below a fresh run need no clearing.
      own_next[index] = own[index];
      own_next[index].fields = {
        own[index].fields[RunPixelsMax-RegionPixelRows-1:0], column_fields[index]
      };
      if (last) begin
        own_next[index].open = 1'b0;
      end else if (step.continued && !step.full && (step.climb == 3'(RegionPixelRows))) begin
        own_next[index].length   = OpenLengthWidth'(step.total);
        own_next[index].next_row = next_row;
      end else if (step.fresh[RegionPixelRows-1]) begin
        own_next[index].open = 1'b1;
        own_next[index].length = OpenLengthWidth'(RegionPixelRows - 32'(fresh_start));
        own_next[index].start = {region_row, fresh_start};
        own_next[index].next_row = next_row;
      end else begin
        own_next[index].open = 1'b0;
      end
    end
  end

  // Write back both region columns; the last record also closes the other one
  always_comb begin
    runs_d = runs_q;
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      if (region_col) begin
        runs_d[GroupColumns+index] = own_next[index];
        runs_d[index].open = runs_q[index].open && !last;
      end else begin
        runs_d[index] = own_next[index];
        runs_d[GroupColumns+index].open = runs_q[GroupColumns+index].open && !last;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (update_enable) begin
      for (int unsigned index = 0; index < CorePixelCols; index++) begin
        open_q[index] <= runs_d[index].open;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_enable) begin
      data_q <= runs_d;
    end
  end

  always_comb begin
    runs_q = data_q;
    for (int unsigned index = 0; index < CorePixelCols; index++) begin
      runs_q[index].open = open_q[index];
    end
  end

  // Pass the record with the runs as they stood before it
  always_comb begin
    update_d.first = first_q;
    update_d.last = last;
    update_d.tot_present = tot_present_q;
    update_d.toa_present = toa_present_q;
    update_d.region_col = region_col;
    update_d.column = column;
    update_d.fields = column_fields;
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      update_d.continued[index] = steps[index].continued;
      update_d.own_length[index] = own[index].length;
      update_d.own_fields[index] = own[index].fields;
      update_d.ends[index] = column_ends(
        steps[index],
        own[index].open,
        own[index].length,
        own[index].start,
        own[index].next_row,
        region_row,
        last
      );
    end
    update_d.other = other_held;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else if (advance_i) begin
      update_valid_q <= update_record || update_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      update_q <= update_d;
    end
  end

  assign update_valid_o = update_valid_q;
  assign update_o = update_q;

endmodule
