// Cluster stage ended runs and run record codes

module jr_enc_cluster_slots
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic update_valid_i,
    input update_t update_i,
    output logic slots_valid_o,
    output logic slots_region_col_o,
    output logic [CoreColWidth-1:0] slots_column_o,
    output logic [GroupColumns-1:0][OwnRuns-1:0][RunLengthWidth-1:0] slots_own_pixels_o,
    output logic [GroupColumns-1:0][RunLengthWidth-1:0] slots_other_pixels_o,
    output run_code_t [GroupColumns-1:0] slots_own_o,
    output fresh_code_t [GroupColumns-1:0] slots_low_o,
    output fresh_code_t [GroupColumns-1:0] slots_high_o,
    output run_code_t [GroupColumns-1:0] slots_other_o
);

  localparam int unsigned OwnSlots = GroupColumns * OwnRuns;

  // Code of a run record before its fields, with its length without the row step code, and
  // the step's class, which arrives last
  typedef struct packed {
    logic [RunCodeBitsMax-1:0]  bits;
    logic [RunCodeLenWidth-1:0] fixed_length;
    logic                       step_zero;
    logic                       step_short;
  } header_t;

  // Row step of a run from its reference row, and its class found beside it
  typedef struct packed {
    logic [PixelRowWidth-1:0] value;
    logic                     zero;
    logic                     close;
  } step_t;

  // A run as its record ends it
  typedef struct packed {
    logic                                    sent;
    logic [RunLengthWidth-1:0]               length;
    logic [PixelRowWidth-1:0]                start;
    logic [PixelRowWidth-1:0]                above;
    logic [RunPixelsMax-1:0][FieldWidth-1:0] fields;
  } ended_t;

  logic                                                                    new_column;
  logic        [ CoreColWidth-1:0]                                         column_q;
  logic                                                                    sent_q;
  logic                                                                    sent_before;
  logic        [CorePixelCols-1:0][ PixelRowWidth-1:0]                     reference_q;
  logic        [CorePixelCols-1:0][ PixelRowWidth-1:0]                     reference_d;
  logic        [CorePixelCols-1:0][ PixelRowWidth-1:0]                     reference;
  ended_t      [ GroupColumns-1:0][       OwnRuns-1:0]                     own_runs;
  ended_t      [ GroupColumns-1:0]                                         other_runs;
  logic        [     OwnSlots-1:0]                                         own_sent;
  logic        [ GroupColumns-1:0]                                         other_sent;
  logic        [     OwnSlots-1:0]                                         own_head;
  logic        [ GroupColumns-1:0]                                         other_head;
  logic        [ GroupColumns-1:0][       OwnRuns-1:0][RunLengthWidth-1:0] own_pixels;
  logic        [ GroupColumns-1:0][RunLengthWidth-1:0]                     other_pixels;
  run_code_t   [ GroupColumns-1:0]                                         own_code;
  fresh_code_t [ GroupColumns-1:0]                                         low_code;
  fresh_code_t [ GroupColumns-1:0]                                         high_code;
  run_code_t   [ GroupColumns-1:0]                                         other_code;

  logic                                                                    valid_q;
  logic                                                                    region_col_q;
  logic        [ CoreColWidth-1:0]                                         item_column_q;
  logic        [ GroupColumns-1:0][       OwnRuns-1:0][RunLengthWidth-1:0] own_pixels_q;
  logic        [ GroupColumns-1:0][RunLengthWidth-1:0]                     other_pixels_q;
  run_code_t   [ GroupColumns-1:0]                                         own_q;
  fresh_code_t [ GroupColumns-1:0]                                         low_q;
  fresh_code_t [ GroupColumns-1:0]                                         high_q;
  run_code_t   [ GroupColumns-1:0]                                         other_q;

  // ---------------------------------------------------------------------------
  // Runs each record ends

  always_comb begin
    for (int unsigned index = 0; index < GroupColumns; index++) begin

      // Take the ends found by the run update, and the fields of each run in ascending row
      for (int unsigned run_index = 0; run_index < OwnRuns; run_index++) begin
        own_runs[index][run_index].sent   = update_i.ends[index][run_index].sent;
        own_runs[index][run_index].length = update_i.ends[index][run_index].length;
        own_runs[index][run_index].start  = update_i.ends[index][run_index].start;
        own_runs[index][run_index].above  = update_i.ends[index][run_index].above;
      end
      own_runs[index][0].fields =
          run_fields(update_i.own_fields[index], update_i.own_length[index]);
      if (update_i.continued[index]) begin
        for (int unsigned pixel = 0; pixel < RunPixelsMax; pixel++) begin
          for (int unsigned row = 0; row < RegionPixelRows; row++) begin
            if (pixel == 32'(update_i.own_length[index]) + row) begin
              own_runs[index][0].fields[pixel] = update_i.fields[index][row];
            end
          end
        end
      end
      for (int unsigned run_index = 1; run_index < OwnRuns; run_index++) begin
        own_runs[index][run_index].fields = '0;
        for (int unsigned pixel = 0; pixel < FreshPixelsMax; pixel++) begin
          own_runs[index][run_index].fields[pixel] = update_i.fields[index][
              2'(32'(update_i.ends[index][run_index].start[1:0]) + pixel)];
        end
      end

      // Runs of the other region column end only at the last record
      other_runs[index].sent = update_i.other[index].open && update_i.last;
      other_runs[index].length = RunLengthWidth'(update_i.other[index].length);
      other_runs[index].start = update_i.other[index].start;
      other_runs[index].fields =
          run_fields(update_i.other[index].fields, update_i.other[index].length);
      other_runs[index].above = {update_i.other[index].next_row, 2'b00};
    end
  end

  // ---------------------------------------------------------------------------
  // New column flag and reference rows

  assign new_column  = update_i.first || (update_i.column != column_q);
  assign sent_before = !new_column && sent_q;

  always_comb begin
    for (int unsigned index = 0; index < CorePixelCols; index++) begin
      reference[index] = new_column ? '0 : reference_q[index];
    end
  end

  // Item order: pixel columns ascending, and runs ascending in each
  always_comb begin
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      for (int unsigned run_index = 0; run_index < OwnRuns; run_index++) begin
        own_sent[OwnRuns*index+run_index] = own_runs[index][run_index].sent;
      end
      other_sent[index] = other_runs[index].sent;
    end
    own_head   = own_sent & ~(own_sent - 1'b1);
    other_head = other_sent & ~(other_sent - 1'b1);
    if (update_i.region_col ? (other_sent != '0) : (own_sent == '0)) begin
      own_head = '0;
    end else begin
      other_head = '0;
    end
    if (sent_before) begin
      own_head   = '0;
      other_head = '0;
    end
  end

  // Code every run record, each step from the row above the run before it in its pixel column
  always_comb begin
    reference_d = reference;
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      logic    [PixelColWidth-1:0] own_col;
      logic    [PixelColWidth-1:0] other_col;
      logic    [PixelRowWidth-1:0] row_ref;
      step_t                       low_step;
      header_t                     header;
      own_col = {update_i.region_col, 2'(index)};
      other_col = {!update_i.region_col, 2'(index)};

      // Step the second run from the first one or from the reference row, both found at once
      row_ref = reference[own_col];
      low_step = own_runs[index][0].sent ?
          run_step(own_runs[index][1].start, own_runs[index][0].above) :
          run_step(own_runs[index][1].start, row_ref);
      header = run_header(
        own_head[OwnRuns*index],
        update_i.column,
        own_col,
        run_step(
          own_runs[index][0].start, row_ref
        ),
        own_runs[index][0].length
      );
      own_code[index] = run_code(
        header,
        own_runs[index][0].fields,
        own_runs[index][0].length,
        own_runs[index][0].sent,
        update_i.tot_present,
        update_i.toa_present
      );
      if (own_runs[index][0].sent) begin
        row_ref = own_runs[index][0].above;
      end

      header = run_header(own_head[OwnRuns*index+1], update_i.column, own_col, low_step,
                          own_runs[index][1].length);
      low_code[index] = fresh_code(
        run_code(
          header,
          own_runs[index][1].fields,
          own_runs[index][1].length,
          own_runs[index][1].sent,
          update_i.tot_present,
          update_i.toa_present)
      );
      if (own_runs[index][1].sent) begin
        row_ref = own_runs[index][1].above;
      end

      header = run_header(
        own_head[OwnRuns*index+2],
        update_i.column,
        own_col,
        run_step(
          own_runs[index][2].start, row_ref
        ),
        own_runs[index][2].length
      );
      high_code[index] = fresh_code(
        run_code(
          header,
          own_runs[index][2].fields,
          own_runs[index][2].length,
          own_runs[index][2].sent,
          update_i.tot_present,
          update_i.toa_present)
      );
      if (own_runs[index][2].sent) begin
        row_ref = own_runs[index][2].above;
      end
      reference_d[own_col] = row_ref;
      if (other_runs[index].sent) begin
        reference_d[other_col] = other_runs[index].above;
      end

      header = run_header(
        other_head[index],
        update_i.column,
        other_col,
        run_step(
          other_runs[index].start, reference[other_col]
        ),
        other_runs[index].length
      );
      other_code[index] = run_code(
        header,
        other_runs[index].fields,
        other_runs[index].length,
        other_runs[index].sent,
        update_i.tot_present,
        update_i.toa_present
      );
    end
  end

  // Pass the pixels of each sent run, which the next stage counts
  always_comb begin
    for (int unsigned index = 0; index < GroupColumns; index++) begin
      for (int unsigned run_index = 0; run_index < OwnRuns; run_index++) begin
        own_pixels[index][run_index] = own_runs[index][run_index].sent ?
            own_runs[index][run_index].length : '0;
      end
      other_pixels[index] = other_runs[index].sent ? other_runs[index].length : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_q <= '0;
      sent_q <= 1'b0;
      reference_q <= '0;
    end else if (advance_i && update_valid_i) begin
      column_q <= update_i.column;
      sent_q <= sent_before || (own_sent != '0) || (other_sent != '0);
      reference_q <= reference_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (advance_i) begin
      valid_q <= update_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      region_col_q <= update_i.region_col;
      item_column_q <= update_i.column;
      own_pixels_q <= own_pixels;
      other_pixels_q <= other_pixels;
      own_q <= own_code;
      low_q <= low_code;
      high_q <= high_code;
      other_q <= other_code;
    end
  end

  assign slots_valid_o = valid_q;
  assign slots_region_col_o = region_col_q;
  assign slots_column_o = item_column_q;
  assign slots_own_pixels_o = own_pixels_q;
  assign slots_other_pixels_o = other_pixels_q;
  assign slots_own_o = own_q;
  assign slots_low_o = low_q;
  assign slots_high_o = high_q;
  assign slots_other_o = other_q;

  // ---------------------------------------------------------------------------
  // Codes

  // Find the row step and its class: 0, 1 to 8, or longer
  function automatic step_t run_step(input logic [PixelRowWidth-1:0] start,
                                     input logic [PixelRowWidth-1:0] reference_row);
    run_step.value = start - reference_row;
    run_step.zero  = (start == reference_row);
    run_step.close = ({1'b0, start} <= {1'b0, reference_row} + (PixelRowWidth + 1)'(StepShortMax));
  endfunction

  // Write new column and core column, pixel column, row step and length, first bit at bit 0
  function automatic header_t run_header(
      input logic new_column_flag, input logic [CoreColWidth-1:0] column,
      input logic [PixelColWidth-1:0] pixel_col, input step_t step,
      input logic [RunLengthWidth-1:0] length);
    logic [RunHeaderBitsMax-2:0] rest;
    logic [StepLongBits-1:0] step_code;
    logic [LengthLongBits-1:0] length_code;
    logic [2:0] length_length;
    logic [PixelRowWidth-1:0] step_short;
    logic [RunLengthWidth-1:0] count;

    count = length - 1'b1;
    length_code = '0;
    if (length <= RunLengthWidth'(LengthShortMax)) begin
      length_code[1] = count[1];
      length_code[2] = count[0];
      length_length  = 3'(LengthShortBits);
    end else begin
      length_code[0] = 1'b1;
      for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
        length_code[1+bit_index] = count[3-bit_index];
      end
      length_length = 3'(LengthLongBits);
    end

    // Place the length code behind each step code, and pick by the step's class
    step_code = '0;
    step_short = step.value - 1'b1;
    rest = '0;
    for (int unsigned bit_index = 0; bit_index < PixelColWidth; bit_index++) begin
      rest[bit_index] = pixel_col[PixelColWidth-1-bit_index];
    end
    if (step.zero) begin
      rest = rest | ((RunHeaderBitsMax - 1)'(length_code) << (PixelColWidth + StepZeroBits));
    end else if (step.close) begin
      step_code[1] = 1'b1;
      for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
        step_code[2+bit_index] = step_short[2-bit_index];
      end
      rest = rest | ((RunHeaderBitsMax - 1)'(step_code) << PixelColWidth) |
          ((RunHeaderBitsMax - 1)'(length_code) << (PixelColWidth + StepShortBits));
    end else begin
      step_code[0] = 1'b1;
      for (int unsigned bit_index = 0; bit_index < PixelRowWidth; bit_index++) begin
        step_code[1+bit_index] = step.value[PixelRowWidth-1-bit_index];
      end
      rest = rest | ((RunHeaderBitsMax - 1)'(step_code) << PixelColWidth) |
          ((RunHeaderBitsMax - 1)'(length_code) << (PixelColWidth + StepLongBits));
    end

    run_header.bits = '0;
    run_header.step_zero = step.zero;
    run_header.step_short = step.close;
    if (new_column_flag) begin
      run_header.bits[0] = 1'b1;
      for (int unsigned bit_index = 0; bit_index < CoreColWidth; bit_index++) begin
        run_header.bits[1+bit_index] = column[CoreColWidth-1-bit_index];
      end
      run_header.bits = run_header.bits | (RunCodeBitsMax'(rest) << (1 + CoreColWidth));
      run_header.fixed_length = RunCodeLenWidth'(1 + CoreColWidth + PixelColWidth) +
          RunCodeLenWidth'(length_length);
    end else begin
      run_header.bits = RunCodeBitsMax'(rest) << 1;
      run_header.fixed_length = RunCodeLenWidth'(1 + PixelColWidth) +
          RunCodeLenWidth'(length_length);
    end
  endfunction

  // Read an open run's fields in ascending row. The newest region's rows are in fields 0 to 3,
  // each older region's four rows above them, and the run starts at the row that makes its
  // length fill the blocks up to the top.
  function automatic logic [RunPixelsMax-1:0][FieldWidth-1:0] run_fields(
      input logic [RunPixelsMax-1:0][FieldWidth-1:0] stored,
      input logic [OpenLengthWidth-1:0] length);
    logic [1:0] first_row;
    logic [OpenLengthWidth:0] filled;
    logic [2:0] blocks;
    run_fields = '0;
    first_row = 2'(-length);
    filled = (OpenLengthWidth + 1)'(length) + (OpenLengthWidth + 1)'(first_row);
    blocks = 3'(filled >> 2);
    for (int unsigned pixel = 0; pixel < RunPixelsMax; pixel++) begin
      logic [  OpenLengthWidth:0] position;
      logic [OpenLengthWidth-1:0] entry;
      position = (OpenLengthWidth + 1)'(pixel) + (OpenLengthWidth + 1)'(first_row);
      entry = {2'(blocks - 1'b1 - 3'(position >> 2)), position[1:0]};
      run_fields[pixel] = stored[entry];
    end
  endfunction

  // Write the ToT and then the ToA fields of the run's pixels, most significant bit first. The
  // lengths are summed for each step code and picked by the step's class, which comes last.
  function automatic run_code_t run_code(input header_t header,
                                         input logic [RunPixelsMax-1:0][FieldWidth-1:0] fields,
                                         input logic [RunLengthWidth-1:0] length, input logic sent,
                                         input logic tot_present, input logic toa_present);
    logic [RunLenWidth-1:0] field_length;
    logic [RunLenWidth-1:0] tot_length;
    logic [RunLenWidth-1:0] both_length;
    logic [2:0][RunCodeLenWidth-1:0] code_lengths;
    logic [2:0][RunLenWidth-1:0] toa_offsets;
    logic [2:0][RunLenWidth-1:0] lengths;
    logic [1:0] pick;
    run_code = '0;
    field_length = RunLenWidth'(length) << 2;
    tot_length = tot_present ? field_length : '0;
    both_length = tot_length + (toa_present ? field_length : '0);
    code_lengths[0] = header.fixed_length + RunCodeLenWidth'(StepZeroBits);
    code_lengths[1] = header.fixed_length + RunCodeLenWidth'(StepShortBits);
    code_lengths[2] = header.fixed_length + RunCodeLenWidth'(StepLongBits);
    for (int unsigned code = 0; code < 3; code++) begin
      toa_offsets[code] = RunLenWidth'(code_lengths[code]) + tot_length;
      lengths[code] = RunLenWidth'(code_lengths[code]) + both_length;
    end
    pick = header.step_zero ? 2'd0 : (header.step_short ? 2'd1 : 2'd2);
    if (sent) begin
      for (int unsigned pixel = 0; pixel < RunPixelsMax; pixel++) begin
        pixel_field_t field;
        field = pixel_field_t'(fields[pixel]);
        if (pixel < 32'(length)) begin
          for (int unsigned bit_index = 0; bit_index < TotWidth; bit_index++) begin
            run_code.tot[TotWidth*pixel+bit_index] = tot_present && field.tot[TotWidth-1-bit_index];
            run_code.toa[ToaWidth*pixel+bit_index] = toa_present && field.toa[ToaWidth-1-bit_index];
          end
        end
      end
      run_code.code = header.bits;
      run_code.code_length = code_lengths[pick];
      run_code.toa_offset = toa_offsets[pick];
      run_code.length = lengths[pick];
    end
  endfunction

  // Keep the fields of a run of at most four pixels
  function automatic fresh_code_t fresh_code(input run_code_t code);
    fresh_code.code = code.code;
    fresh_code.code_length = code.code_length;
    fresh_code.tot = code.tot[FreshPixelsMax*TotWidth-1:0];
    fresh_code.toa = code.toa[FreshPixelsMax*TotWidth-1:0];
    fresh_code.toa_offset = FreshLenWidth'(code.toa_offset);
    fresh_code.length = FreshLenWidth'(code.length);
  endfunction

endmodule
