// Cluster stage checker

module jr_enc_cluster_chk
  import jr_pkg::*;
  import jr_evb_pkg::*;
  import jr_enc_cluster_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 advance,
    input logic                                 in_valid,
    // Only the kind and the hitmap of an item, and the flags of an event start, are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input evb_item_t                            in_item,
    input logic                                 update_enable,
    input logic                                 update_last,
    input logic                                 update_col,
    input logic           [   CoreColWidth-1:0] update_column,
    input logic           [   CoreColWidth-1:0] open_column,
    input open_run_t      [  CorePixelCols-1:0] runs,
    input open_run_t      [  CorePixelCols-1:0] runs_next,
    input logic                                 code_valid,
    input evb_item_kind_e                       code_kind,
    input evb_event_t                           code_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 item_valid,
    input logic           [    ItemBitsMax-1:0] item_bits,
    input logic           [   ItemLenWidth-1:0] item_length,
    input logic           [LossReportWidth-1:0] item_hits,
    input logic                                 cap_item,
    input logic           [   ItemLenWidth-1:0] cap_length,
    input logic           [LossReportWidth-1:0] cap_hits,
    input logic                                 keep,
    input logic                                 truncated,
    input logic                                 out_valid,
    input block_t                               out_block,
    input logic                                 out_ready
);

  localparam int unsigned CountWidth = 32;
  localparam int unsigned FlightDepth = 8;
  localparam int unsigned FlightIndexWidth = $clog2(FlightDepth);
  localparam int unsigned FlightCountWidth = $clog2(FlightDepth + 1);
  localparam int unsigned ColumnRows = 2 * RegionPixelRows * (1 << RegionRowWidth);

  // Run records read back from an item
  typedef struct packed {
    logic                  ok;
    logic [4:0]            runs;
    logic [CountWidth-1:0] hits;
    logic                  sixteen;
  } parse_t;

  // Data bits and hits an event end must give
  typedef struct packed {
    logic [CountWidth-1:0] bits;
    logic [CountWidth-1:0] hits;
  } sent_t;

  logic                                          in_start;
  logic                                          in_record;
  logic   [      CountWidth-1:0]                 open_before;
  logic   [      CountWidth-1:0]                 open_after;
  logic   [      CountWidth-1:0]                 record_hits;
  logic   [      CountWidth-1:0]                 expected_hits;
  logic                                          runs_short;
  logic                                          closing_q;
  logic                                          closed;
  logic                                          update_record_q;
  logic                                          update_col_q;
  logic   [    CoreColWidth-1:0]                 update_column_q;
  logic   [      CountWidth-1:0]                 event_taken_q;
  logic   [     FlightDepth-1:0][CountWidth-1:0] flight_q;
  logic   [FlightIndexWidth-1:0]                 flight_head_q;
  logic   [FlightCountWidth-1:0]                 flight_count_q;
  logic                                          flight_push;
  logic                                          flight_pop;
  logic   [     FlightDepth-1:0][CountWidth-1:0] events_q;
  logic   [FlightIndexWidth-1:0]                 events_head_q;
  logic   [FlightCountWidth-1:0]                 events_count_q;
  logic                                          events_push;
  logic                                          events_pop;
  logic                                          pack_item;
  logic                                          pack_start;
  logic                                          pack_end;
  logic                                          tot_present_q;
  logic                                          toa_present_q;
  logic                                          clustered_q;
  logic   [      CountWidth-1:0]                 event_packed_q;
  logic                                          event_kept_q;
  logic   [   CorePixelCols-1:0][CountWidth-1:0] reference_q;
  logic   [   CorePixelCols-1:0][CountWidth-1:0] reference_d;
  logic   [   CorePixelCols-1:0]                 previous_full_q;
  logic   [   CorePixelCols-1:0]                 previous_full_d;
  logic   [   CorePixelCols-1:0]                 previous_seen_q;
  logic   [   CorePixelCols-1:0]                 previous_seen_d;
  parse_t                                        parse;
  logic                                          item_hits_ok;
  logic                                          event_hits_ok;
  logic                                          rows_ok;
  logic                                          records_ok;
  logic                                          column_closed;
  logic   [      CountWidth-1:0]                 kept_bits_q;
  logic   [      CountWidth-1:0]                 kept_hits_q;
  logic                                          silent_q;
  logic                                          sent_push;
  logic                                          out_end;
  logic   [      CountWidth-1:0]                 sent_bits;
  logic   [      CountWidth-1:0]                 sent_hits;
  sent_t  [     FlightDepth-1:0]                 sent_q;
  logic   [FlightIndexWidth-1:0]                 sent_head_q;
  logic   [FlightCountWidth-1:0]                 sent_count_q;
  logic                                          end_block_ok;

  assign in_start  = advance && in_valid && (in_item.kind == ITEM_START);
  assign in_record = in_valid && (in_item.kind == ITEM_RECORD);

  // ---------------------------------------------------------------------------
  // Open runs

  always_comb begin
    open_before = '0;
    open_after  = '0;
    runs_short  = 1'b1;
    for (int unsigned index = 0; index < CorePixelCols; index++) begin
      if (runs[index].open) begin
        open_before += CountWidth'(runs[index].length);
        runs_short &= (runs[index].length != '0);
      end
      if (runs_next[index].open) begin
        open_after += CountWidth'(runs_next[index].length);
      end
    end
    record_hits   = in_record ? $countones(in_item.record.hitmap) : '0;
    expected_hits = record_hits + open_before - open_after;
  end

  // An open run holds 1 to 15 pixels, so no run grows past 16
  run_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) runs_short);

  run_length_f :
  assert property (@(posedge clk_i) !rst_ni || runs_short);

  // The last record of a core column's part, and the event end, leave no run open
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closing_q <= 1'b0;
    end else begin
      closing_q <= update_enable && update_last;
    end
  end

  assign closed = !closing_q || (open_before == '0);

  closed_after_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed);

  closed_after_last_f :
  assert property (@(posedge clk_i) !rst_ni || closed);

  // A record of another core column finds no run open
  assign column_closed = !(update_enable && in_record && (open_before != '0)) ||
      (in_item.record.column == open_column);

  column_closed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) column_closed);

  column_closed_f :
  assert property (@(posedge clk_i) !rst_ni || column_closed);

  // Records of one region column in consecutive cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_record_q <= 1'b0;
      update_col_q    <= 1'b0;
      update_column_q <= '0;
    end else begin
      update_record_q <= update_enable && in_record;
      update_col_q    <= update_col;
      update_column_q <= update_column;
    end
  end

  same_region_col_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      update_enable && in_record && update_record_q && (update_col == update_col_q) &&
      (update_column == update_column_q) && (open_before != '0));

  // ---------------------------------------------------------------------------
  // Hit conservation: every hit of a record taken is in a run sent, dropped or still open

  assign flight_push = update_enable;
  assign pack_item   = advance && item_valid;
  assign flight_pop  = pack_item;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q       <= '0;
      flight_head_q  <= '0;
      flight_count_q <= '0;
    end else begin
      if (flight_push) begin
        flight_q[flight_head_q+FlightIndexWidth'(flight_count_q)] <= expected_hits;
      end
      if (flight_pop) begin
        flight_head_q <= flight_head_q + 1'b1;
      end
      flight_count_q <= flight_count_q + FlightCountWidth'(flight_push) -
          FlightCountWidth'(flight_pop);
    end
  end

  assign item_hits_ok = !flight_pop ||
      ((flight_count_q != '0) && (CountWidth'(item_hits) == flight_q[flight_head_q]));

  item_hits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_hits_ok);

  item_hits_f :
  assert property (@(posedge clk_i) !rst_ni || item_hits_ok);

  flight_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(flight_count_q) + 32'(flight_push) <= FlightDepth);

  // Count each event's hits taken at the run update, and check them at the packer against the
  // hits of the items sent and dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_taken_q <= '0;
    end else if (in_start) begin
      event_taken_q <= '0;
    end else if (update_enable) begin
      event_taken_q <= event_taken_q + record_hits;
    end
  end

  assign events_push = update_enable && !in_record;
  assign pack_start = advance && code_valid && (code_kind == ITEM_START);
  assign pack_end = advance && code_valid && (code_kind == ITEM_END) && item_valid;
  assign events_pop = pack_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q       <= '0;
      events_head_q  <= '0;
      events_count_q <= '0;
    end else begin
      if (events_push) begin
        events_q[events_head_q+FlightIndexWidth'(events_count_q)] <= event_taken_q + record_hits;
      end
      if (events_pop) begin
        events_head_q <= events_head_q + 1'b1;
      end
      events_count_q <= events_count_q + FlightCountWidth'(events_push) -
          FlightCountWidth'(events_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_packed_q <= '0;
      event_kept_q   <= 1'b0;
      tot_present_q  <= 1'b1;
      toa_present_q  <= 1'b0;
      clustered_q    <= 1'b0;
    end else if (pack_start) begin
      event_packed_q <= '0;
      event_kept_q   <= 1'b0;
      tot_present_q  <= code_info.tot_present;
      toa_present_q  <= code_info.toa_present;
      clustered_q    <= code_info.clustered && !code_info.silent;
    end else if (pack_item) begin
      event_packed_q <= event_packed_q + CountWidth'(item_hits);
      event_kept_q   <= event_kept_q || (keep && (item_hits != '0));
    end
  end

  assign event_hits_ok = !events_pop || ((events_count_q != '0) &&
      (events_q[events_head_q] == event_packed_q + CountWidth'(item_hits)));

  event_hits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_hits_ok);

  event_hits_f :
  assert property (@(posedge clk_i) !rst_ni || event_hits_ok);

  // Only a clustered event brings items to the packer
  item_clustered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_item |-> clustered_q);

  // ---------------------------------------------------------------------------
  // Items read back as run records

  function automatic parse_t parse_item(input logic [ItemBitsMax-1:0] bits,
                                        input logic [ItemLenWidth-1:0] length,
                                        input logic tot_present, input logic toa_present);
    int unsigned position;
    int unsigned pixel_col;
    int unsigned last_col;
    int unsigned count;
    parse_item = '0;
    parse_item.ok = 1'b1;
    position = 0;
    last_col = 0;
    for (int unsigned run = 0; run <= ItemRunsMax; run++) begin
      if (position >= 32'(length)) begin
        break;
      end
      if (bits[position] && (parse_item.runs != '0)) begin
        parse_item.ok = 1'b0;
      end
      position += bits[position] ? 1 + CoreColWidth : 1;
      pixel_col = 32'({bits[position], bits[position+1], bits[position+2]});
      position += PixelColWidth;
      if (bits[position]) begin
        position += StepLongBits;
      end else if (bits[position+1]) begin
        position += StepShortBits;
      end else begin
        position += StepZeroBits;
      end
      if (bits[position]) begin
        count = 32'({bits[position+1], bits[position+2], bits[position+3], bits[position+4]}) + 1;
        position += LengthLongBits;
      end else begin
        count = 32'({bits[position+1], bits[position+2]}) + 1;
        position += LengthShortBits;
      end
      position += 4 * count * (32'(tot_present) + 32'(toa_present));
      if ((parse_item.runs != '0) && (pixel_col < last_col)) begin
        parse_item.ok = 1'b0;
      end
      last_col = pixel_col;
      parse_item.sixteen |= (count == RunPixelsMax);
      parse_item.hits += count;
      parse_item.runs += 1'b1;
    end
    if ((position != 32'(length)) || (32'(parse_item.runs) > ItemRunsMax)) begin
      parse_item.ok = 1'b0;
    end
  endfunction

  assign parse = parse_item(item_bits, item_length, tot_present_q, toa_present_q);

  // Every item is a whole number of run records, in ascending pixel column, that hold its hits
  assign records_ok = !pack_item || (parse.ok && (parse.hits == CountWidth'(item_hits)) &&
      ((item_length == '0) == (item_hits == '0)));

  item_records_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) records_ok);

  item_records_f :
  assert property (@(posedge clk_i) !rst_ni || records_ok);

  // Start rows ascend in each pixel column of a core column, and a run starts right above the
  // run before it only when that one has 16 pixels
  always_comb begin
    int unsigned position;
    int unsigned pixel_col;
    int unsigned step;
    int unsigned count;
    reference_d = reference_q;
    previous_full_d = previous_full_q;
    previous_seen_d = previous_seen_q;
    rows_ok = 1'b1;
    position = 0;
    for (int unsigned run = 0; run < ItemRunsMax; run++) begin
      pixel_col = 0;
      step = 0;
      count = 0;
      if (position < 32'(item_length)) begin
        if (item_bits[position]) begin
          reference_d = '0;
          previous_seen_d = '0;
          position += 1 + CoreColWidth;
        end else begin
          position += 1;
        end
        pixel_col = 32'({item_bits[position], item_bits[position+1], item_bits[position+2]});
        position += PixelColWidth;
        step = 0;
        if (item_bits[position]) begin
          for (int unsigned bit_index = 1; bit_index < StepLongBits; bit_index++) begin
            step = 2 * step + 32'(item_bits[position+bit_index]);
          end
          position += StepLongBits;
        end else if (item_bits[position+1]) begin
          step = 32'({item_bits[position+2], item_bits[position+3], item_bits[position+4]}) + 1;
          position += StepShortBits;
        end else begin
          position += StepZeroBits;
        end
        if (item_bits[position]) begin
          count = 32'({item_bits[position+1], item_bits[position+2], item_bits[position+3],
                       item_bits[position+4]}) + 1;
          position += LengthLongBits;
        end else begin
          count = 32'({item_bits[position+1], item_bits[position+2]}) + 1;
          position += LengthShortBits;
        end
        position += 4 * count * (32'(tot_present_q) + 32'(toa_present_q));
        if ((step == 0) && previous_seen_d[pixel_col] && !previous_full_d[pixel_col]) begin
          rows_ok = 1'b0;
        end
        if (reference_d[pixel_col] + step + count > ColumnRows / 2) begin
          rows_ok = 1'b0;
        end
        reference_d[pixel_col] = reference_d[pixel_col] + step + count;
        previous_full_d[pixel_col] = (count == RunPixelsMax);
        previous_seen_d[pixel_col] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q     <= '0;
      previous_full_q <= '0;
      previous_seen_q <= '0;
    end else if (pack_start) begin
      reference_q     <= '0;
      previous_full_q <= '0;
      previous_seen_q <= '0;
    end else if (pack_item && keep) begin
      reference_q     <= reference_d;
      previous_full_q <= previous_full_d;
      previous_seen_q <= previous_seen_d;
    end
  end

  rows_ascending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_item && keep |-> rows_ok);

  rows_ascending_f :
  assert property (@(posedge clk_i) !rst_ni || !(pack_item && keep) || rows_ok);

  // ---------------------------------------------------------------------------
  // Items kept or dropped whole at the cap

  item_one_run_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pack_item && (parse.runs == 5'd1));

  item_most_runs_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pack_item && (32'(parse.runs) == ItemRunsMax));

  run_sixteen_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pack_item && parse.sixteen);

  cap_in_item_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pack_item && !keep && !truncated && event_kept_q &&
      (32'(item_length) > PackPartBitsMax));

  end_item_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pack_end && (item_hits != '0));

  // Sum the bits and hits of every record or item kept, and compare them with the data blocks
  // and the hit count of the event end, so that no item is sent in part
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_bits_q <= '0;
      kept_hits_q <= '0;
      silent_q    <= 1'b0;
    end else if (pack_start) begin
      kept_bits_q <= '0;
      kept_hits_q <= '0;
      silent_q    <= code_info.silent;
    end else if (advance && cap_item && keep) begin
      kept_bits_q <= kept_bits_q + CountWidth'(cap_length);
      kept_hits_q <= kept_hits_q + CountWidth'(cap_hits);
    end
  end

  assign sent_push = advance && code_valid && (code_kind == ITEM_END) && !silent_q;
  assign out_end = out_valid && out_ready && out_block.ctrl &&
      (out_block.payload[7:0] == BlkTypeEventEnd);

  always_comb begin
    sent_bits = kept_bits_q;
    sent_hits = kept_hits_q;
    if (cap_item && keep) begin
      sent_bits += CountWidth'(cap_length);
      sent_hits += CountWidth'(cap_hits);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q       <= '0;
      sent_head_q  <= '0;
      sent_count_q <= '0;
    end else begin
      if (sent_push) begin
        sent_q[sent_head_q+FlightIndexWidth'(sent_count_q)] <= '{sent_bits, sent_hits};
      end
      if (out_end) begin
        sent_head_q <= sent_head_q + 1'b1;
      end
      sent_count_q <= sent_count_q + FlightCountWidth'(sent_push) - FlightCountWidth'(out_end);
    end
  end

  always_comb begin
    logic [CountWidth-1:0] blocks;
    logic [CountWidth-1:0] valid_bits;
    logic [CountWidth-1:0] hits;
    blocks = (sent_q[sent_head_q].bits + PayloadBits - 1) / PayloadBits;
    valid_bits = (sent_q[sent_head_q].bits == 0) ? 0 : (sent_q[sent_head_q].bits - 1) % PayloadBits + 1;
    hits = (sent_q[sent_head_q].hits > 32'hFFFF) ? 32'hFFFF : sent_q[sent_head_q].hits;
    end_block_ok = (sent_count_q != '0) && (blocks < 32'hFFFF) &&
        (CountWidth'(out_block.payload[59:44]) == blocks) &&
        (CountWidth'(out_block.payload[38:32]) == valid_bits) &&
        (CountWidth'(out_block.payload[31:16]) == hits);
  end

  end_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_end |-> end_block_ok);

endmodule

bind jr_enc jr_enc_cluster_chk u_jr_enc_cluster_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .advance      (pack_code_advance),
    .in_valid     (in_code_item_valid),
    .in_item      (in_code_item),
    .update_enable(u_cluster.u_runs.update_enable),
    .update_last  (u_cluster.u_runs.last),
    .update_col   (u_cluster.u_runs.region_col),
    .update_column(u_cluster.u_runs.column),
    .open_column  (u_cluster.u_runs.column_q),
    .runs         (u_cluster.u_runs.runs_q),
    .runs_next    (u_cluster.u_runs.runs_d),
    .code_valid   (code_pack_valid),
    .code_kind    (code_pack_kind),
    .code_info    (code_pack_info),
    .item_valid   (cluster_pack_valid),
    .item_bits    (cluster_pack_bits),
    .item_length  (cluster_pack_length),
    .item_hits    (cluster_pack_hits),
    .cap_item     (u_pack.cap_item),
    .cap_length   (pack_length),
    .cap_hits     (pack_hits),
    .keep         (u_pack.cap_keep),
    .truncated    (u_pack.cap_truncated_q),
    .out_valid    (enc_out_valid_o),
    .out_block    (enc_out_block_o),
    .out_ready    (out_enc_ready_i)
);
