// Behavioral pixel region for column tests

module jr_pix_region
  import jr_pkg::*;
#(
    parameter  int unsigned NUM_ENTRIES    = DefaultNumEntries,
    parameter  int unsigned NUM_SLOT_ROWS  = DefaultNumSlotRows,
    localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1)
) (
    input  logic                                                clk_bx_i,
    input  logic                                                clk_480_i,
    input  logic                                                rst_bx_ni,
    input  logic                                                periph_rst_i,
    input  logic           [   RegionPixels-1:0]                pix_disc_i,
    output logic           [   RegionPixels-1:0][TrimWidth-1:0] pix_trim_o,
    output logic           [   RegionPixels-1:0]                pix_inj_en_o,
    input  bcast_t                                              bcast_i,
    input  matrix_cfg_t                                         cfg_i,
    input  logic                                                seg_region_read_valid_i,
    input  logic           [       TagWidth-1:0]                seg_region_read_tag_i,
    output logic                                                region_seg_pend_o,
    output logic                                                region_seg_ready_o,
    output col_beat_t                                           region_seg_beat_o,
    input  logic                                                seg_region_grant_i,
    output region_report_t                                      region_col_report_o,
    output logic           [ OccupancyWidth-1:0]                region_col_occupancy_o,
    output logic           [  NumHitOrLines-1:0]                region_col_hit_or_o,
    input  logic                                                col_region_cfg_shift_i,
    input  logic           [RegionPixelCols-1:0]                col_region_cfg_chain_i,
    output logic           [RegionPixelCols-1:0]                region_col_cfg_chain_o
);

  localparam int unsigned HistoryDepth = 64;
  localparam int unsigned ChainBits = RegionPixelRows * PixCfgBits;

  typedef struct {
    bit                  valid;
    int unsigned         order;
    bit                  fresh;
    logic [TsWidth-1:0]  label;
    logic [15:0]         hitmap;
    logic [15:0]         open;
    int unsigned         count[RegionPixels];
    tot_mode_e           mode;
    int unsigned         knee;
    bit                  toa;
    int unsigned         phase[RegionPixels];
    bit                  triggered;
    logic [TagWidth-1:0] tag;
    bit                  drop;
    bit                  refused;
  } row_t;

  typedef struct {
    bit                  valid;
    bit                  triggered;
    logic [TsWidth-1:0]  label;
    logic [15:0]         hitmap;
    logic [3:0]          tot[RegionPixels];
    logic [3:0]          toa[RegionPixels];
    slot_layout_t        layout;
    logic [TagWidth-1:0] tag;
    int unsigned         beats;
    int unsigned         sent;
  } entry_t;

  logic           [ RegionPixels-1:0] history_q    [   HistoryDepth];
  bit                                 measuring_q  [   RegionPixels];
  bit                                 busy_q       [   RegionPixels];
  int unsigned                        pixel_row_q  [   RegionPixels];
  row_t                               row_q        [ NumStagingRows];
  entry_t                             entry_q      [    NUM_ENTRIES];
  int unsigned                        slots_used_q;
  int unsigned                        order_q;
  logic           [    ChainBits-1:0] chain_q      [RegionPixelCols];
  region_report_t                     report_q;
  logic           [NumHitOrLines-1:0] hit_or_q;
  int unsigned                        occupancy_q;

  // Sample the discriminators on every clk_480 edge
  always @(posedge clk_480_i) begin
    history_q[0] <= pix_disc_i;
    for (int i = 1; i < HistoryDepth; i++) history_q[i] <= history_q[i-1];
  end

  function automatic int unsigned saturation(tot_mode_e mode, int unsigned knee);
    if (mode == TOT_LINEAR) return 15;
    if (mode == TOT_DUAL) return knee + 4 * (15 - knee);
    return 1;
  endfunction

  function automatic logic [3:0] tot_value(tot_mode_e mode, int unsigned knee, int unsigned n);
    if (mode == TOT_LINEAR) return (n > 15) ? 4'd15 : 4'(n);
    if (mode == TOT_DUAL) begin
      if (n <= knee) return 4'(n);
      return ((knee + (n - knee) / 4) > 15) ? 4'd15 : 4'(knee + (n - knee) / 4);
    end
    return 4'd0;
  endfunction

  function automatic int unsigned popcount(logic [15:0] bits);
    int unsigned total = 0;
    for (int i = 0; i < 16; i++) total += bits[i];
    return total;
  endfunction

  function automatic int unsigned count_entries(entry_t entries[NUM_ENTRIES]);
    int unsigned used = 0;
    for (int e = 0; e < NUM_ENTRIES; e++) used += entries[e].valid;
    return used;
  endfunction

  // One BC of region steps, applied at the edge that ends it
  always @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      for (int i = 0; i < RegionPixels; i++) begin
        measuring_q[i] <= 0;
        busy_q[i] <= 0;
        pixel_row_q[i] <= 0;
      end
      for (int r = 0; r < NumStagingRows; r++) row_q[r].valid <= 0;
      for (int e = 0; e < NUM_ENTRIES; e++) entry_q[e].valid <= 0;
      slots_used_q <= 0;
      order_q <= 0;
      for (int k = 0; k < RegionPixelCols; k++) chain_q[k] <= '0;
      report_q <= '0;
      hit_or_q <= '0;
      occupancy_q <= 0;
    end else begin
      automatic row_t rows[NumStagingRows] = row_q;
      automatic entry_t entries[NUM_ENTRIES] = entry_q;
      automatic bit measuring[RegionPixels] = measuring_q;
      automatic bit busy[RegionPixels] = busy_q;
      automatic int unsigned pixel_row[RegionPixels] = pixel_row_q;
      automatic int unsigned slots_used = slots_used_q;
      automatic int unsigned slots_free_start = NUM_SLOT_ROWS - slots_used_q;
      automatic int unsigned entries_free_start = 0;
      automatic region_report_t report = '0;
      automatic logic [NumHitOrLines-1:0] hit_or = '0;
      automatic int unsigned window_limit = cfg_i.latency + TrigDelayK - RegionWindowDelay;
      automatic logic [15:0] edges = '0;
      automatic int unsigned fine_phase[RegionPixels];
      automatic logic [15:0] last_high = '0;
      automatic int unsigned phase = cfg_i.window_phase;
      automatic int retire = -1;
      automatic logic [ChainBits-1:0] chains[RegionPixelCols] = chain_q;

      for (int e = 0; e < NUM_ENTRIES; e++) entries_free_start += !entry_q[e].valid;

      if (periph_rst_i) begin
        for (int r = 0; r < NumStagingRows; r++) rows[r].valid = 0;
        for (int e = 0; e < NUM_ENTRIES; e++) entries[e].valid = 0;
        for (int i = 0; i < RegionPixels; i++) begin
          measuring[i] = 0;
          busy[i] = 0;
        end
        slots_used = 0;
      end else begin
        // Trigger match
        if (bcast_i.trig_valid) begin
          for (int r = 0; r < NumStagingRows; r++) begin
            if (rows[r].valid && !rows[r].triggered && !rows[r].drop &&
                rows[r].label == bcast_i.trig_ts) begin
              if (bcast_i.trig_discard) begin
                rows[r].drop = 1;
                rows[r].refused = 1;
              end else begin
                rows[r].triggered = 1;
                rows[r].tag = bcast_i.trig_tag;
              end
            end
          end
          for (int e = 0; e < NUM_ENTRIES; e++) begin
            if (entries[e].valid && !entries[e].triggered &&
                entries[e].label == bcast_i.trig_ts) begin
              if (bcast_i.trig_discard) begin
                entries[e].valid = 0;
                report.lost_refused += HitCountWidth'(popcount(entries[e].hitmap));
                slots_used -= entries[e].beats;
              end else begin
                entries[e].triggered = 1;
                entries[e].tag = bcast_i.trig_tag;
              end
            end
          end
        end

        // Expiry
        for (int r = 0; r < NumStagingRows; r++) begin
          if (rows[r].valid && !rows[r].triggered &&
              TsWidth'(bcast_i.ts - rows[r].label) > window_limit) begin
            rows[r].drop = 1;
          end
        end
        for (int e = 0; e < NUM_ENTRIES; e++) begin
          if (entries[e].valid && !entries[e].triggered &&
              TsWidth'(bcast_i.ts - entries[e].label) > window_limit) begin
            entries[e].valid = 0;
            slots_used -= entries[e].beats;
          end
        end

        // Drain
        if (seg_region_grant_i) begin
          for (int e = 0; e < NUM_ENTRIES; e++) begin
            if (entries[e].valid && entries[e].triggered && seg_region_read_valid_i &&
                entries[e].tag == seg_region_read_tag_i) begin
              entries[e].sent++;
              if (entries[e].sent >= ((entries[e].beats == 0) ? 1 : entries[e].beats)) begin
                entries[e].valid = 0;
                slots_used -= entries[e].beats;
              end
            end
          end
        end

        // Retire the oldest ready row
        for (int r = 0; r < NumStagingRows; r++) begin
          if (rows[r].valid && !rows[r].fresh && rows[r].open == '0) begin
            if (retire < 0 || rows[r].order < rows[retire].order) retire = r;
          end
        end
        if (retire >= 0) begin
          automatic row_t row = rows[retire];
          automatic int unsigned hits = popcount(row.hitmap);
          automatic int unsigned fields = (row.mode != TOT_BINARY) + row.toa;
          automatic int unsigned need = (hits * fields + 7) / 8;
          rows[retire].valid = 0;
          if (row.drop) begin
            if (row.refused) report.lost_refused += HitCountWidth'(hits);
          end else if (entries_free_start == 0 || need > slots_free_start) begin
            report.lost_buffer += HitCountWidth'(hits);
          end else begin
            for (int e = 0; e < NUM_ENTRIES; e++) begin
              if (!entry_q[e].valid && !entries[e].valid) begin
                entries[e].valid = 1;
                entries[e].triggered = row.triggered;
                entries[e].tag = row.tag;
                entries[e].label = row.label;
                entries[e].hitmap = row.hitmap;
                entries[e].layout.tot = (row.mode != TOT_BINARY);
                entries[e].layout.toa = row.toa;
                entries[e].beats = need;
                entries[e].sent = 0;
                for (int i = 0; i < RegionPixels; i++) begin
                  entries[e].tot[i] = tot_value(row.mode, row.knee, row.count[i]);
                  entries[e].toa[i] = 4'(row.phase[i]);
                end
                slots_used += need;
                report.hits_written += HitCountWidth'(hits);
                break;
              end
            end
          end
        end
        for (int r = 0; r < NumStagingRows; r++) rows[r].fresh = 0;

        // Window w = t - 3 and the sample before it
        for (int i = 0; i < RegionPixels; i++) begin
          automatic bit previous = history_q[48-phase][i];
          automatic bit rising = 0;
          automatic bit masked = chain_q[i%4][8*(i/4)] || col_region_cfg_shift_i;
          fine_phase[i] = 0;
          for (int j = 0; j < PhasesPerBc; j++) begin
            automatic bit sample = history_q[47-phase-j][i];
            if (sample && !previous && !rising) begin
              rising = 1;
              fine_phase[i] = j;
            end
            previous = sample;
          end
          last_high[i] = previous && !masked;
          rising = rising && !masked;

          // Measure ToT of pixels already in a row
          if (measuring[i]) begin
            automatic int unsigned r = pixel_row[i];
            if (last_high[i]) begin
              rows[r].count[i]++;
              if (rows[r].count[i] >= saturation(rows[r].mode, rows[r].knee)) begin
                measuring[i] = 0;
                busy[i] = 1;
                rows[r].open[i] = 0;
              end
            end else begin
              measuring[i] = 0;
              rows[r].open[i] = 0;
            end
          end else if (busy[i]) begin
            if (!last_high[i]) busy[i] = 0;
          end else if (rising) begin
            edges[i] = 1;
          end
        end

        // Allocate a row for the new edges
        if (edges != '0) begin
          automatic int free_row = -1;
          for (int r = NumStagingRows - 1; r >= 0; r--) if (!rows[r].valid) free_row = r;
          for (int i = 0; i < RegionPixels; i++) begin
            if (edges[i] && chain_q[i%4][8*(i/4)+2]) hit_or[2*((i/4)%2)+(i%4)%2] = 1;
          end
          if (free_row < 0) begin
            report.lost_staging += HitCountWidth'(popcount(edges));
          end else begin
            automatic row_t row;
            row.valid = 1;
            row.order = order_q;
            row.fresh = 1;
            row.label = bcast_i.ts;
            row.hitmap = edges;
            row.open = '0;
            row.mode = (cfg_i.tot_mode == TOT_LINEAR || cfg_i.tot_mode == TOT_DUAL) ?
                cfg_i.tot_mode : TOT_BINARY;
            row.knee = (cfg_i.tot_knee == 0) ? 1 : cfg_i.tot_knee;
            row.toa = cfg_i.toa_enable;
            row.triggered = 0;
            row.tag = '0;
            row.drop = 0;
            row.refused = 0;
            for (int i = 0; i < RegionPixels; i++) begin
              row.count[i] = 0;
              row.phase[i] = edges[i] ? fine_phase[i] : 0;
              if (edges[i] && last_high[i]) begin
                row.count[i] = 1;
                if (saturation(row.mode, row.knee) <= 1) begin
                  busy[i] = 1;
                end else begin
                  measuring[i] = 1;
                  row.open[i]  = 1;
                  pixel_row[i] = free_row;
                end
              end
            end
            rows[free_row] = row;
            order_q <= order_q + 1;
          end
        end
      end

      // Configuration chains
      if (col_region_cfg_shift_i) begin
        for (int k = 0; k < RegionPixelCols; k++) begin
          chains[k] = {chain_q[k][ChainBits-2:0], col_region_cfg_chain_i[k]};
        end
      end

      row_q <= rows;
      entry_q <= entries;
      measuring_q <= measuring;
      busy_q <= busy;
      pixel_row_q <= pixel_row;
      slots_used_q <= slots_used;
      chain_q <= chains;
      report_q <= report;
      hit_or_q <= hit_or;
      occupancy_q <= count_entries(entries);
    end
  end

  // Read interface for the tag on the port
  always_comb begin
    region_seg_pend_o  = 1'b0;
    region_seg_ready_o = 1'b0;
    region_seg_beat_o  = '0;
    if (seg_region_read_valid_i) begin
      for (int r = 0; r < NumStagingRows; r++) begin
        if (row_q[r].valid && row_q[r].triggered && !row_q[r].drop &&
            row_q[r].tag == seg_region_read_tag_i) begin
          region_seg_pend_o = 1'b1;
        end
      end
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (entry_q[e].valid && entry_q[e].triggered &&
            entry_q[e].tag == seg_region_read_tag_i) begin
          automatic int unsigned field = 0;
          region_seg_pend_o = 1'b1;
          region_seg_ready_o = 1'b1;
          region_seg_beat_o.hitmap = entry_q[e].hitmap;
          region_seg_beat_o.ts = entry_q[e].label[BeatTsWidth-1:0];
          region_seg_beat_o.index = BeatIndexWidth'(entry_q[e].sent);
          region_seg_beat_o.layout = entry_q[e].layout;

          // Fields in output order: every ToT, then every ToA
          for (int i = 0; i < RegionPixels; i++) begin
            if (entry_q[e].hitmap[i] && entry_q[e].layout.tot) begin
              if (field / 8 == entry_q[e].sent)
                region_seg_beat_o.slots[field%8] = entry_q[e].tot[i];
              field++;
            end
          end
          for (int i = 0; i < RegionPixels; i++) begin
            if (entry_q[e].hitmap[i] && entry_q[e].layout.toa) begin
              if (field / 8 == entry_q[e].sent)
                region_seg_beat_o.slots[field%8] = entry_q[e].toa[i];
              field++;
            end
          end
        end
      end
    end
  end

  // Pixel configuration outputs
  always_comb begin
    for (int i = 0; i < RegionPixels; i++) begin
      pix_trim_o[i]   = chain_q[i%4][8*(i/4)+3+:TrimWidth];
      pix_inj_en_o[i] = chain_q[i%4][8*(i/4)+1];
    end
    for (int k = 0; k < RegionPixelCols; k++) region_col_cfg_chain_o[k] = chain_q[k][ChainBits-1];
  end

  assign region_col_report_o = report_q;
  assign region_col_hit_or_o = hit_or_q;
  assign region_col_occupancy_o = OccupancyWidth'(occupancy_q);

endmodule
