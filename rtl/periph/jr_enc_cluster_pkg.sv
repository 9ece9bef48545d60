// Cluster stage types

package jr_enc_cluster_pkg;

  import jr_pkg::*;
  import jr_evb_pkg::*;

  // Runs and their place in the core column
  localparam int unsigned RunPixelsMax = 16;
  localparam int unsigned RunLengthWidth = $clog2(RunPixelsMax + 1);
  localparam int unsigned OpenLengthWidth = $clog2(RunPixelsMax);
  localparam int unsigned RegionRowWidth = RegionIndexWidth - 1;
  localparam int unsigned PixelRowWidth = RegionRowWidth + $clog2(RegionPixelRows);
  localparam int unsigned PixelColWidth = $clog2(CorePixelCols);
  localparam int unsigned GroupColumns = RegionPixelCols;
  localparam int unsigned FieldWidth = TotWidth + ToaWidth;

  // Run record codes
  localparam int unsigned StepZeroBits = 2;
  localparam int unsigned StepShortBits = 5;
  localparam int unsigned StepLongBits = 10;
  localparam int unsigned StepShortMax = 8;
  localparam int unsigned LengthShortBits = 3;
  localparam int unsigned LengthLongBits = 5;
  localparam int unsigned LengthShortMax = 4;
  localparam int unsigned RunHeaderBitsMax = 1 + PixelColWidth + StepLongBits + LengthLongBits;
  localparam int unsigned RunCodeBitsMax = CoreColWidth + RunHeaderBitsMax;
  localparam int unsigned RunCodeLenWidth = $clog2(RunCodeBitsMax + 1);
  localparam int unsigned RunFieldBitsMax = RunPixelsMax * TotWidth;
  localparam int unsigned RunBitsMax = RunCodeBitsMax + 2 * RunFieldBitsMax;
  localparam int unsigned RunLenWidth = $clog2(RunBitsMax + 1);

  // A record ends up to three runs in each pixel column of its own region column: the run
  // below it and two of its own. Only its last record ends the runs of the other region column.
  localparam int unsigned OwnRuns = 3;
  localparam int unsigned OwnColumnHitsMax = RunPixelsMax - 1 + RegionPixelRows;
  localparam int unsigned OtherColumnHitsMax = RunPixelsMax - 1;
  localparam int unsigned FreshPixelsMax = RegionPixelRows;
  localparam int unsigned FreshBitsMax = RunCodeBitsMax + 2 * FreshPixelsMax * TotWidth;
  localparam int unsigned FreshLenWidth = $clog2(FreshBitsMax + 1);

  // Coded bits of a pixel column, a pair, a group of four and a whole item
  localparam int unsigned OwnColumnBitsMax =
      CoreColWidth + OwnRuns * RunHeaderBitsMax + OwnColumnHitsMax * FieldWidth;
  localparam int unsigned OtherColumnBitsMax =
      CoreColWidth + RunHeaderBitsMax + OtherColumnHitsMax * FieldWidth;
  localparam int unsigned OwnPairBitsMax =
      CoreColWidth + 2 * OwnRuns * RunHeaderBitsMax + 2 * OwnColumnHitsMax * FieldWidth;
  localparam int unsigned OtherPairBitsMax =
      CoreColWidth + 2 * RunHeaderBitsMax + 2 * OtherColumnHitsMax * FieldWidth;
  localparam int unsigned OwnGroupBitsMax = CoreColWidth +
      GroupColumns * OwnRuns * RunHeaderBitsMax + GroupColumns * OwnColumnHitsMax * FieldWidth;
  localparam int unsigned OtherGroupBitsMax = CoreColWidth +
      GroupColumns * RunHeaderBitsMax + GroupColumns * OtherColumnHitsMax * FieldWidth;
  localparam int unsigned ItemRunsMax = GroupColumns * (OwnRuns + 1);
  localparam int unsigned ItemBitsMax = CoreColWidth + ItemRunsMax * RunHeaderBitsMax +
      ClusterItemHitsMax * FieldWidth;
  localparam int unsigned OwnColumnLenWidth = $clog2(OwnColumnBitsMax + 1);
  localparam int unsigned OwnPairLenWidth = $clog2(OwnPairBitsMax + 1);
  localparam int unsigned GroupLenWidth = $clog2(OwnGroupBitsMax + 1);
  localparam int unsigned ItemLenWidth = $clog2(ItemBitsMax + 1);
  localparam int unsigned ItemPartsMax = (ItemBitsMax + PackPartBitsMax - 1) / PackPartBitsMax;
  localparam int unsigned ItemPartsWidth = $clog2(ItemPartsMax + 1);

  // Open run of one pixel column; its last pixel is the top row of region row next_row - 1
  typedef struct packed {
    logic                                    open;
    logic [OpenLengthWidth-1:0]              length;
    logic [PixelRowWidth-1:0]                start;
    logic [RegionRowWidth-1:0]               next_row;
    logic [RunPixelsMax-1:0][FieldWidth-1:0] fields;
  } open_run_t;

  // Open run as the record that may end it sees it
  typedef struct packed {
    logic                                    open;
    logic [OpenLengthWidth-1:0]              length;
    logic [PixelRowWidth-1:0]                start;
    logic [RegionRowWidth-1:0]               next_row;
    logic [RunPixelsMax-1:0][FieldWidth-1:0] fields;
  } held_run_t;

  // Hits of a record, of the pixel rows below each row, and left of each pixel in its row,
  // which add up to the slot of the pixel's ToT field
  localparam int unsigned LeftCountWidth = $clog2(RegionPixelCols);

  typedef struct packed {
    logic [HitCountWidth-1:0]                      count;
    logic [RegionPixelRows-1:0][HitCountWidth-1:0] below;
    logic [RegionPixels-1:0][LeftCountWidth-1:0]   left;
  } hit_ranks_t;

  // Sent ToT and ToA of one pixel, with 0 and 15 for fields the row did not store
  typedef struct packed {
    logic [TotWidth-1:0] tot;
    logic [ToaWidth-1:0] toa;
  } pixel_field_t;

  // How a record's hits of one pixel column meet the open run below them: the climb is the
  // number of hits from the bottom row up, and fresh the hits left to start runs of their own
  // once the open run has taken its share
  typedef struct packed {
    logic                       continued;
    logic                       full;
    logic [2:0]                 climb;
    logic [RunLengthWidth-1:0]  total;
    logic [RegionPixelRows-1:0] fresh;
  } column_step_t;

  function automatic column_step_t column_step(input logic adjacent,
                                               input logic [RegionPixelRows-1:0] hits,
                                               input logic [OpenLengthWidth-1:0] length);
    logic [2:0] taken;
    column_step.continued = adjacent && hits[0];
    column_step.climb = 3'd0;
    for (int row = RegionPixelRows - 1; row >= 0; row--) begin
      column_step.climb = hits[row] ? column_step.climb + 1'b1 : 3'd0;
    end
    column_step.total = RunLengthWidth'(length) + RunLengthWidth'(column_step.climb);
    column_step.full = column_step.total >= RunLengthWidth'(RunPixelsMax);
    taken = column_step.full ? 3'(RunPixelsMax - 32'(length)) : column_step.climb;
    column_step.fresh = column_step.continued ?
        hits & ~((RegionPixelRows'(1) << taken) - 1'b1) : hits;
  endfunction

  // A run that a record may end in one of its own pixel columns: the run below it and two runs
  // of its own hits, each with its first row and the row above its last pixel
  typedef struct packed {
    logic                      sent;
    logic [RunLengthWidth-1:0] length;
    logic [PixelRowWidth-1:0]  start;
    logic [PixelRowWidth-1:0]  above;
  } run_end_t;

  typedef run_end_t [OwnRuns-1:0] column_ends_t;

  // Find the runs a record ends in one pixel column. The row above each run needs no adder,
  // because an open run ends at a region's top row and a run of the record ends inside it or at
  // the row above its top row. A run that reaches the top row stays open unless the record is
  // the last.
  function automatic column_ends_t column_ends(
      input column_step_t step, input logic open, input logic [OpenLengthWidth-1:0] length,
      input logic [PixelRowWidth-1:0] start, input logic [RegionRowWidth-1:0] next_row,
      input logic [RegionRowWidth-1:0] region_row, input logic last);
    logic [RegionRowWidth-1:0] row_above;
    logic stays;
    logic started;
    int unsigned segment;
    logic [2:0] taken;
    logic [OwnRuns-1:0][1:0] fresh_start;
    logic [OwnRuns-1:0][2:0] fresh_length;
    logic [2:0] fresh_top;
    row_above = region_row + 1'b1;

    // The run below the record, continued or not, ends unless it climbs past the top row
    stays = step.continued && !step.full && (step.climb == 3'(RegionPixelRows)) && !last;
    column_ends[0].sent = open && !stays;
    column_ends[0].start = start;
    if (step.continued) begin
      column_ends[0].length = step.full ? RunLengthWidth'(RunPixelsMax) : step.total;
    end else begin
      column_ends[0].length = RunLengthWidth'(length);
    end
    taken = step.full ? 3'(RunPixelsMax - 32'(length)) : step.climb;
    if (!step.continued) begin
      column_ends[0].above = {next_row, 2'b00};
    end else if (taken == 3'(RegionPixelRows)) begin
      column_ends[0].above = {row_above, 2'b00};
    end else begin
      column_ends[0].above = {region_row, taken[1:0]};
    end

    // Runs of the record's own hits, lowest first
    started = 1'b0;
    segment = 1;
    fresh_start = '0;
    fresh_length = '0;
    for (int unsigned row = 0; row < RegionPixelRows; row++) begin
      if (step.fresh[row]) begin
        if ((row == 0) || !step.fresh[row-1]) begin
          segment = started ? 2 : 1;
          started = 1'b1;
          fresh_start[segment] = 2'(row);
        end
        fresh_length[segment] = fresh_length[segment] + 1'b1;
      end
    end
    for (int unsigned run = 1; run < OwnRuns; run++) begin
      fresh_top = 3'(fresh_start[run]) + fresh_length[run];
      column_ends[run].length = RunLengthWidth'(fresh_length[run]);
      column_ends[run].start = {region_row, fresh_start[run]};
      column_ends[run].above = (fresh_top == 3'(RegionPixelRows)) ?
          {row_above, 2'b00} : {region_row, fresh_top[1:0]};
      column_ends[run].sent = (fresh_length[run] != '0) &&
          (last || (fresh_top != 3'(RegionPixelRows)));
    end
  endfunction

  // Record or event end as it leaves the run update: how its hits meet the runs below them, and
  // the runs it may end, as they were before the update
  typedef struct packed {
    logic                                                         first;
    logic                                                         last;
    logic                                                         tot_present;
    logic                                                         toa_present;
    logic                                                         region_col;
    logic [CoreColWidth-1:0]                                      column;
    logic [GroupColumns-1:0][RegionPixelRows-1:0][FieldWidth-1:0] fields;
    logic [GroupColumns-1:0]                                      continued;
    column_ends_t [GroupColumns-1:0]                              ends;
    logic [GroupColumns-1:0][OpenLengthWidth-1:0]                 own_length;
    logic [GroupColumns-1:0][RunPixelsMax-1:0][FieldWidth-1:0]    own_fields;
    held_run_t [GroupColumns-1:0]                                 other;
  } update_t;

  // Run record of a sent run: its code (new column, pixel column, row step, length), its ToT
  // and ToA fields, where its ToA fields start, and its whole length, 0 when it is not sent
  typedef struct packed {
    logic [RunCodeBitsMax-1:0]  code;
    logic [RunCodeLenWidth-1:0] code_length;
    logic [RunFieldBitsMax-1:0] tot;
    logic [RunFieldBitsMax-1:0] toa;
    logic [RunLenWidth-1:0]     toa_offset;
    logic [RunLenWidth-1:0]     length;
  } run_code_t;

  // Run record of a run that starts in the record, at most four pixels long
  typedef struct packed {
    logic [RunCodeBitsMax-1:0]          code;
    logic [RunCodeLenWidth-1:0]         code_length;
    logic [FreshPixelsMax*TotWidth-1:0] tot;
    logic [FreshPixelsMax*TotWidth-1:0] toa;
    logic [FreshLenWidth-1:0]           toa_offset;
    logic [FreshLenWidth-1:0]           length;
  } fresh_code_t;

endpackage
