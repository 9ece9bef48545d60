// Hit encoder record coding

module jr_enc_code
  import jr_pkg::*;
  import jr_evb_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                pack_code_advance_i,
    input  logic                                in_code_item_valid_i,
    input  evb_item_t                           in_code_item_i,
    output logic                                code_pack_valid_o,
    output evb_item_kind_e                      code_pack_kind_o,
    output evb_event_t                          code_pack_info_o,
    output logic           [  SizeCapWidth-1:0] code_pack_size_cap_o,
    output logic           [ RecordBitsMax-1:0] code_pack_record_o,
    output logic           [RecordLenWidth-1:0] code_pack_length_o,
    output logic           [ HitCountWidth-1:0] code_pack_hits_o,
    output logic           [  CoreColWidth-1:0] code_pack_column_o
);

  localparam int unsigned NumRows = RegionPixelRows;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned StepWidth = RegionIndexWidth + 1;
  localparam int unsigned StepShortMin = 2;
  localparam int unsigned StepShortMax = 9;
  localparam int unsigned StepShortWidth = 3;
  localparam int unsigned RegionCodeShortLen = 2 + StepShortWidth;
  localparam int unsigned RegionCodeLongLen = 2 + RegionIndexWidth;
  localparam int unsigned RegionCodeRepeatLen = 3;
  localparam int unsigned RegionCodeFrameLongLen = 3 + RegionIndexWidth;
  localparam int unsigned NewColumnHeaderLen = 1 + CoreColWidth;
  localparam int unsigned OffsetBitsMin = $clog2(FrameLengthMin);
  localparam int unsigned FieldBitsMax = TotBitsMax + ToaBitsMax;
  localparam int unsigned FieldLenWidth = $clog2(FieldBitsMax + 1);

  // Code of one split, in stream order
  typedef struct packed {
    logic [1:0] bits;
    logic [1:0] length;
  } split_code_t;

  logic                                                           advance;
  logic                                                           in_start;
  logic                                                           in_record;
  // The column's last record matters to the cluster stage only
  // verilator lint_off UNUSEDSIGNAL
  evb_record_t                                                    in_record_data;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                           first_q;
  logic                                                           first_d;
  logic                                                           first_enable;
  logic           [       CoreColWidth-1:0]                       prev_column_q;
  logic           [   RegionIndexWidth-1:0]                       prev_region_q;
  logic                                                           tot_present_q;
  logic                                                           toa_present_q;
  logic                                                           stream_q;
  logic           [     FrameCodeWidth-1:0]                       frame_code_q;
  logic           [      OffsetBitsMax-1:0]                       offset_code;
  logic           [RegionFieldLenWidth-1:0]                       offset_length;
  logic                                                           new_column;
  logic           [          StepWidth-1:0]                       step;
  logic           [          StepWidth-1:0]                       step_short;
  logic           [ RegionFieldBitsMax-1:0]                       region_code;
  logic           [RegionFieldLenWidth-1:0]                       region_length;
  logic           [            NumRows-1:0]                       row_any;
  logic           [            NumRows-1:0][  RowCodeBitsMax-1:0] row_code;
  logic           [            NumRows-1:0][ RowCodeLenWidth-1:0] row_length;
  logic           [      HitCountWidth-1:0]                       hits;

  // Stage 1: split codes of the pixel rows and the region step
  logic                                                           valid_s1;
  evb_item_kind_e                                                 kind_s1;
  evb_event_t                                                     info_s1;
  logic           [       SizeCapWidth-1:0]                       size_cap_s1;
  logic           [       CoreColWidth-1:0]                       column_s1;
  logic                                                           new_column_s1;
  logic           [ RegionFieldBitsMax-1:0]                       region_code_s1;
  logic           [RegionFieldLenWidth-1:0]                       region_length_s1;
  logic           [            NumRows-1:0]                       row_any_s1;
  logic           [            NumRows-1:0][  RowCodeBitsMax-1:0] row_code_s1;
  logic           [            NumRows-1:0][ RowCodeLenWidth-1:0] row_length_s1;
  logic           [      HitCountWidth-1:0]                       hits_s1;
  logic           [      EntrySlotsMax-1:0][        TotWidth-1:0] slots_s1;
  slot_layout_t                                                   layout_s1;
  logic                                                           tot_present_s1;
  logic                                                           toa_present_s1;

  // Stage 2: half codes, record header, ToT and ToA fields
  logic           [          NumHalves-1:0]                       half_any;
  logic           [          NumHalves-1:0][ HalfCodeBitsMax-1:0] half_code;
  logic           [          NumHalves-1:0][HalfCodeLenWidth-1:0] half_length;
  logic           [      HeaderBitsMax-1:0]                       header;
  logic           [     HeaderLenWidth-1:0]                       header_length;
  logic           [         TotBitsMax-1:0]                       tot_bits;
  logic           [        TotLenWidth-1:0]                       tot_length;
  logic           [      EntrySlotsMax-1:0][        TotWidth-1:0] toa_slots;
  logic           [         ToaBitsMax-1:0]                       toa_bits;
  logic           [        TotLenWidth-1:0]                       toa_length;
  logic                                                           valid_s2;
  evb_item_kind_e                                                 kind_s2;
  evb_event_t                                                     info_s2;
  logic           [       SizeCapWidth-1:0]                       size_cap_s2;
  logic           [       CoreColWidth-1:0]                       column_s2;
  logic           [          NumHalves-1:0]                       half_any_s2;
  logic           [          NumHalves-1:0][ HalfCodeBitsMax-1:0] half_code_s2;
  logic           [          NumHalves-1:0][HalfCodeLenWidth-1:0] half_length_s2;
  logic           [      HeaderBitsMax-1:0]                       header_s2;
  logic           [     HeaderLenWidth-1:0]                       header_length_s2;
  logic           [         TotBitsMax-1:0]                       tot_bits_s2;
  logic           [        TotLenWidth-1:0]                       tot_length_s2;
  logic           [         ToaBitsMax-1:0]                       toa_bits_s2;
  logic           [        TotLenWidth-1:0]                       toa_length_s2;
  logic           [      HitCountWidth-1:0]                       hits_s2;

  // Stage 3: hitmap tree, and the ToA field behind the ToT field
  split_code_t                                                    root_code;
  logic           [        TreeBitsMax-1:0]                       tree;
  logic           [       TreeLenWidth-1:0]                       tree_length;
  logic           [       FieldBitsMax-1:0]                       fields;
  logic           [      FieldLenWidth-1:0]                       fields_length;
  logic                                                           valid_s3;
  evb_item_kind_e                                                 kind_s3;
  evb_event_t                                                     info_s3;
  logic           [       SizeCapWidth-1:0]                       size_cap_s3;
  logic           [       CoreColWidth-1:0]                       column_s3;
  logic           [      HeaderBitsMax-1:0]                       header_s3;
  logic           [     HeaderLenWidth-1:0]                       header_length_s3;
  logic           [        TreeBitsMax-1:0]                       tree_s3;
  logic           [       TreeLenWidth-1:0]                       tree_length_s3;
  logic           [       FieldBitsMax-1:0]                       fields_s3;
  logic           [      FieldLenWidth-1:0]                       fields_length_s3;
  logic           [      HitCountWidth-1:0]                       hits_s3;

  // Stage 4: whole record and its length
  logic           [      RecordBitsMax-1:0]                       record;
  logic           [     RecordLenWidth-1:0]                       record_length;
  logic           [     RecordLenWidth-1:0]                       fields_offset;
  logic                                                           valid_s4;
  evb_item_kind_e                                                 kind_s4;
  evb_event_t                                                     info_s4;
  logic           [       SizeCapWidth-1:0]                       size_cap_s4;
  logic           [       CoreColWidth-1:0]                       column_s4;
  logic           [      RecordBitsMax-1:0]                       record_s4;
  logic           [     RecordLenWidth-1:0]                       record_length_s4;
  logic           [      HitCountWidth-1:0]                       hits_s4;

  assign advance = pack_code_advance_i;

  // ---------------------------------------------------------------------------
  // Stage 1

  assign in_start = in_code_item_valid_i && (in_code_item_i.kind == ITEM_START);
  assign in_record = in_code_item_valid_i && (in_code_item_i.kind == ITEM_RECORD);
  assign in_record_data = in_code_item_i.record;

  // Remember the previous record of the event
  assign first_enable = advance && (in_start || in_record);
  assign first_d = in_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (first_enable) begin
      first_q <= first_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_column_q <= '0;
      prev_region_q <= '0;
    end else if (advance && in_record) begin
      prev_column_q <= in_record_data.column;
      prev_region_q <= in_record_data.region;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tot_present_q <= 1'b1;
      toa_present_q <= 1'b0;
      stream_q      <= 1'b0;
      frame_code_q  <= '0;
    end else if (advance && in_start) begin
      tot_present_q <= in_code_item_i.info.tot_present;
      toa_present_q <= in_code_item_i.info.toa_present;
      stream_q      <= in_code_item_i.info.stream;
      frame_code_q  <= in_code_item_i.info.frame_code;
    end
  end

  // Step from the previous region, or from -1 in a new column
  assign new_column = first_q || (in_record_data.column != prev_column_q);

  always_comb begin
    if (new_column) begin
      step = StepWidth'(in_record_data.region) + 1'b1;
    end else begin
      step = StepWidth'(in_record_data.region) - StepWidth'(prev_region_q);
    end
  end

  assign step_short = step - StepWidth'(StepShortMin);

  // Write the window offset of a frame event, log2 of the frame length bits
  always_comb begin
    offset_code   = '0;
    offset_length = '0;
    if (stream_q) begin
      offset_length = RegionFieldLenWidth'(OffsetBitsMin) + RegionFieldLenWidth'(frame_code_q);
      for (int unsigned code = 0; code < (1 << FrameCodeWidth); code++) begin
        if (frame_code_q == FrameCodeWidth'(code)) begin
          for (int unsigned bit_index = 0; bit_index < OffsetBitsMin + code; bit_index++) begin
            offset_code[bit_index] = in_record_data.offset[OffsetBitsMin+code-1-bit_index];
          end
        end
      end
    end
  end

  // Pick the region code and append the offset. The offset sits at a fixed place in each
  // code, so it adds no shifter behind the step compare.
  always_comb begin
    region_code = '0;
    if (step == StepWidth'(1)) begin
      region_code[0] = 1'b1;
      region_code = region_code | (RegionFieldBitsMax'(offset_code) << 1);
      region_length = RegionFieldLenWidth'(1) + offset_length;
    end else if ((step >= StepWidth'(StepShortMin)) && (step <= StepWidth'(StepShortMax))) begin
      region_code[1] = 1'b1;
      for (int unsigned bit_index = 0; bit_index < StepShortWidth; bit_index++) begin
        region_code[2+bit_index] = step_short[StepShortWidth-1-bit_index];
      end
      region_code   = region_code | (RegionFieldBitsMax'(offset_code) << RegionCodeShortLen);
      region_length = RegionFieldLenWidth'(RegionCodeShortLen) + offset_length;
    end else if (stream_q && (step == '0)) begin
      region_code[2] = 1'b1;
      region_code = region_code | (RegionFieldBitsMax'(offset_code) << RegionCodeRepeatLen);
      region_length = RegionFieldLenWidth'(RegionCodeRepeatLen) + offset_length;
    end else if (stream_q) begin
      for (int unsigned bit_index = 0; bit_index < RegionIndexWidth; bit_index++) begin
        region_code[3+bit_index] = in_record_data.region[RegionIndexWidth-1-bit_index];
      end
      region_code   = region_code | (RegionFieldBitsMax'(offset_code) << RegionCodeFrameLongLen);
      region_length = RegionFieldLenWidth'(RegionCodeFrameLongLen) + offset_length;
    end else begin
      for (int unsigned bit_index = 0; bit_index < RegionIndexWidth; bit_index++) begin
        region_code[2+bit_index] = in_record_data.region[RegionIndexWidth-1-bit_index];
      end
      region_length = RegionFieldLenWidth'(RegionCodeLongLen);
    end
  end

  // Code each pixel row
  always_comb begin
    for (int unsigned row = 0; row < NumRows; row++) begin
      logic        [RegionPixelCols-1:0] pixels;
      split_code_t                       top;
      split_code_t                       left;
      split_code_t                       right;
      logic        [RowCodeLenWidth-1:0] right_offset;
      pixels = in_record_data.hitmap[row*RegionPixelCols+:RegionPixelCols];
      top = split_code(|pixels[1:0], |pixels[3:2]);
      left = split_code(pixels[0], pixels[1]);
      right = split_code(pixels[2], pixels[3]);
      row_any[row] = |pixels;
      right_offset = RowCodeLenWidth'(top.length) + RowCodeLenWidth'(left.length);
      row_code[row] = RowCodeBitsMax'(top.bits) | (RowCodeBitsMax'(left.bits) << top.length) |
          (RowCodeBitsMax'(right.bits) << right_offset);
      row_length[row] = right_offset + RowCodeLenWidth'(right.length);
    end
  end

  // Count hits
  always_comb begin
    hits = '0;
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      hits = hits + HitCountWidth'(in_record_data.hitmap[pixel]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= in_code_item_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      kind_s1 <= in_code_item_i.kind;
      info_s1 <= in_code_item_i.info;
      size_cap_s1 <= in_code_item_i.size_cap;
      column_s1 <= in_record_data.column;
      new_column_s1 <= new_column;
      region_code_s1 <= region_code;
      region_length_s1 <= region_length;
      row_any_s1 <= row_any;
      row_code_s1 <= row_code;
      row_length_s1 <= row_length;
      hits_s1 <= hits;
      slots_s1 <= in_record_data.slots;
      layout_s1 <= in_record_data.layout;
      tot_present_s1 <= tot_present_q;
      toa_present_s1 <= toa_present_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2

  // Code each half of the region
  always_comb begin
    for (int unsigned half = 0; half < NumHalves; half++) begin
      split_code_t top;
      top = split_code(row_any_s1[2*half], row_any_s1[2*half+1]);
      half_any[half] = row_any_s1[2*half] || row_any_s1[2*half+1];
      half_code[half] = HalfCodeBitsMax'(top.bits) |
          (HalfCodeBitsMax'(row_code_s1[2*half]) << top.length) |
          (HalfCodeBitsMax'(row_code_s1[2*half+1]) << (HalfCodeLenWidth'(top.length) +
          HalfCodeLenWidth'(row_length_s1[2*half])));
      half_length[half] = HalfCodeLenWidth'(top.length) +
          HalfCodeLenWidth'(row_length_s1[2*half]) + HalfCodeLenWidth'(row_length_s1[2*half+1]);
    end
  end

  // Write new-column flag, column index, region code and window offset
  always_comb begin
    header = '0;
    header[0] = new_column_s1;
    if (new_column_s1) begin
      for (int unsigned bit_index = 0; bit_index < CoreColWidth; bit_index++) begin
        header[1+bit_index] = column_s1[CoreColWidth-1-bit_index];
      end
      header = header | (HeaderBitsMax'(region_code_s1) << NewColumnHeaderLen);
      header_length = HeaderLenWidth'(NewColumnHeaderLen) + region_length_s1;
    end else begin
      header = header | (HeaderBitsMax'(region_code_s1) << 1);
      header_length = HeaderLenWidth'(1) + region_length_s1;
    end
  end

  // Write ToT of each hit, most significant bit first, as 0 for a row stored without it
  always_comb begin
    tot_bits = '0;
    for (int unsigned slot = 0; slot < RegionPixels; slot++) begin
      if (tot_present_s1 && layout_s1.tot && (HitCountWidth'(slot) < hits_s1)) begin
        for (int unsigned bit_index = 0; bit_index < TotWidth; bit_index++) begin
          tot_bits[slot*TotWidth+bit_index] = slots_s1[slot][TotWidth-1-bit_index];
        end
      end
    end
    tot_length = tot_present_s1 ? TotLenWidth'(hits_s1) << 2 : '0;
  end

  // Find the stored ToA fields behind the stored ToT fields
  always_comb begin
    toa_slots = slots_s1;
    if (layout_s1.tot) begin
      toa_slots = slots_s1 >> (hits_s1 * TotWidth);
    end
  end

  // Write ToA of each hit, most significant bit first, as code 15 for a row stored without it
  always_comb begin
    toa_bits = '0;
    for (int unsigned slot = 0; slot < RegionPixels; slot++) begin
      if (toa_present_s1 && (HitCountWidth'(slot) < hits_s1)) begin
        for (int unsigned bit_index = 0; bit_index < ToaWidth; bit_index++) begin
          toa_bits[slot*ToaWidth+bit_index] = layout_s1.toa ?
              toa_slots[slot][ToaWidth-1-bit_index] : ToaAbsent[ToaWidth-1-bit_index];
        end
      end
    end
    toa_length = toa_present_s1 ? TotLenWidth'(hits_s1) << 2 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else if (advance) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      kind_s2 <= kind_s1;
      info_s2 <= info_s1;
      size_cap_s2 <= size_cap_s1;
      column_s2 <= column_s1;
      half_any_s2 <= half_any;
      half_code_s2 <= half_code;
      half_length_s2 <= half_length;
      header_s2 <= header;
      header_length_s2 <= header_length;
      tot_bits_s2 <= tot_bits;
      tot_length_s2 <= tot_length;
      toa_bits_s2 <= toa_bits;
      toa_length_s2 <= toa_length;
      hits_s2 <= hits_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3

  // Join the halves under the root split
  assign root_code = split_code(half_any_s2[0], half_any_s2[1]);

  always_comb begin
    tree = TreeBitsMax'(root_code.bits) |
        (TreeBitsMax'(half_code_s2[0]) << root_code.length) |
        (TreeBitsMax'(half_code_s2[1]) << (TreeLenWidth'(root_code.length) +
        TreeLenWidth'(half_length_s2[0])));
    tree_length = TreeLenWidth'(root_code.length) + TreeLenWidth'(half_length_s2[0]) +
        TreeLenWidth'(half_length_s2[1]);
  end

  // Append the ToA field to the ToT field
  always_comb begin
    fields = FieldBitsMax'(tot_bits_s2) | (FieldBitsMax'(toa_bits_s2) << tot_length_s2);
    fields_length = FieldLenWidth'(tot_length_s2) + FieldLenWidth'(toa_length_s2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
    end else if (advance) begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      kind_s3 <= kind_s2;
      info_s3 <= info_s2;
      size_cap_s3 <= size_cap_s2;
      column_s3 <= column_s2;
      header_s3 <= header_s2;
      header_length_s3 <= header_length_s2;
      tree_s3 <= tree;
      tree_length_s3 <= tree_length;
      fields_s3 <= fields;
      fields_length_s3 <= fields_length;
      hits_s3 <= hits_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4

  // Append tree and fields to the header
  assign fields_offset = RecordLenWidth'(header_length_s3) + RecordLenWidth'(tree_length_s3);

  always_comb begin
    record = RecordBitsMax'(header_s3) |
        (RecordBitsMax'(tree_s3) << header_length_s3) |
        (RecordBitsMax'(fields_s3) << fields_offset);
    record_length = fields_offset + fields_length_s3;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4 <= 1'b0;
    end else if (advance) begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      kind_s4 <= kind_s3;
      info_s4 <= info_s3;
      size_cap_s4 <= size_cap_s3;
      column_s4 <= column_s3;
      record_s4 <= record;
      record_length_s4 <= record_length;
      hits_s4 <= hits_s3;
    end
  end

  assign code_pack_valid_o = valid_s4;
  assign code_pack_kind_o = kind_s4;
  assign code_pack_info_o = info_s4;
  assign code_pack_size_cap_o = size_cap_s4;
  assign code_pack_record_o = record_s4;
  assign code_pack_length_o = record_length_s4;
  assign code_pack_hits_o = hits_s4;
  assign code_pack_column_o = column_s4;

  // Split code: 0 first half only, 10 second only, 11 both
  function automatic split_code_t split_code(input logic first_half, input logic second_half);
    split_code.bits = {first_half && second_half, second_half};
    if (second_half) begin
      split_code.length = 2'd2;
    end else if (first_half) begin
      split_code.length = 2'd1;
    end else begin
      split_code.length = 2'd0;
    end
  endfunction

endmodule
