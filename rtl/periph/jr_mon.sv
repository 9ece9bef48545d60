// Monitoring unit

module jr_mon
  import jr_pkg::*;
  import jr_evb_pkg::LossReportWidth;
#(
    parameter  int unsigned NUM_CORE_COLS  = 2,
    parameter  int unsigned NUM_ENTRIES    = DefaultNumEntries,
    localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1),
    localparam int unsigned CounterWidth   = 32
) (
    input  logic                                                  clk_480_i,
    input  logic                                                  rst_ni,
    input  logic        [     PhaseWidth-1:0]                     bx_phase_i,
    input  logic                                                  bx_start_i,
    input  periph_cfg_t                                           cfg_i,
    input  col_report_t [  NUM_CORE_COLS-1:0]                     col_mon_report_i,
    input  logic        [  NUM_CORE_COLS-1:0][OccupancyWidth-1:0] col_mon_occupancy_i,
    input  logic        [  NUM_CORE_COLS-1:0][ NumHitOrLines-1:0] col_mon_hit_or_i,
    input  logic                                                  evb_mon_loss_valid_i,
    input  logic        [   CoreColWidth-1:0]                     evb_mon_loss_column_i,
    input  loss_cause_e                                           evb_mon_loss_cause_i,
    input  logic        [LossReportWidth-1:0]                     evb_mon_loss_count_i,
    input  logic        [   CoreColWidth-1:0]                     cfg_mon_sel_column_i,
    input  logic        [                2:0]                     cfg_mon_sel_counter_i,
    output logic        [   CounterWidth-1:0]                     mon_cfg_value_o,
    input  logic                                                  cfg_mon_clear_i,
    output logic                                                  mon_out_svc_valid_o,
    output svc_word_t                                             mon_out_svc_o,
    input  logic                                                  out_mon_svc_ready_i,
    output logic        [  NumHitOrLines-1:0]                     hit_or_o
);

  localparam int unsigned NumCounters = 6;
  localparam int unsigned WordWidth = NumCounters * CounterWidth;
  localparam int unsigned NumBins = NUM_ENTRIES + 1;
  localparam int unsigned BinWidth = $clog2(NumBins);

  // Pass schedule: capture at phase 0, update in phases 1 to 8, register read at phase 11,
  // monitor read at phase 0, when every write of the pass has landed
  localparam logic [PhaseWidth-1:0] BeforePassFirstPhase = PhaseWidth'(0);
  localparam logic [PhaseWidth-1:0] BeforePassLastPhase = PhaseWidth'(7);
  localparam logic [PhaseWidth-1:0] RegisterReadPhase = PhaseWidth'(11);
  localparam logic [PhaseWidth-1:0] WordReadPhase = PhaseWidth'(0);
  localparam logic [PhaseWidth-1:0] WordRefreshPhase = PhaseWidth'(10);
  localparam logic [PhaseWidth-1:0] BeforeRegisterReadPhase = RegisterReadPhase - 1'b1;
  localparam logic [PhaseWidth-1:0] BeforeWordRefreshPhase = WordRefreshPhase - 1'b1;
  localparam logic [PhaseWidth-1:0] BeforeWordReadPhase =
      WordReadPhase == '0 ? PhaseWidth'(PhasesPerBc - 1) : WordReadPhase - 1'b1;
  localparam logic [PhaseWidth-1:0] HitOrPhase = PhaseWidth'(11);

  col_report_t [  NUM_CORE_COLS-1:0]                     report_capture_q;
  logic        [  NUM_CORE_COLS-1:0][OccupancyWidth-1:0] occupancy_capture_q;
  logic        [  NUM_CORE_COLS-1:0][ NumHitOrLines-1:0] hit_or_capture_q;

  logic                                                  pass_read;
  logic        [                2:0]                     pass_address;
  logic                                                  pass_clear_q;
  logic                                                  pass_armed_q;
  logic                                                  clear_request_q;
  logic                                                  counters_valid_q;
  logic                                                  register_slot_q;
  logic                                                  pass_window_q;
  logic        [                2:0]                     pass_address_q;
  logic                                                  word_slot_q;
  logic                                                  refresh_slot_q;

  logic                                                  loss_valid_q;
  logic        [   CoreColWidth-1:0]                     loss_column_q;
  logic                                                  loss_truncated_q;
  logic        [LossReportWidth-1:0]                     loss_count_q;

  logic        [   CoreColWidth-1:0]                     read_column;
  logic        [      WordWidth-1:0]                     counters_read_word;
  logic        [    NumCounters-1:0][  CounterWidth-1:0] register_counters;
  logic        [   CounterWidth-1:0]                     register_value;
  logic        [   CounterWidth-1:0]                     register_value_q;
  logic        [   CoreColWidth-1:0]                     words_counters_column;
  logic        [       BinWidth-1:0]                     words_hist_bin;
  logic        [   CounterWidth-1:0]                     hist_read_value;

  logic        [  NumHitOrLines-1:0]                     hit_or_any;
  logic        [  NumHitOrLines-1:0]                     hit_or_q;
  logic                                                  cfg_unused_fields;

  // Capture the column inputs once per BC
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_capture_q    <= '0;
      occupancy_capture_q <= '0;
      hit_or_capture_q    <= '0;
    end else if (bx_start_i) begin
      report_capture_q    <= col_mon_report_i;
      occupancy_capture_q <= col_mon_occupancy_i;
      hit_or_capture_q    <= col_mon_hit_or_i;
    end
  end

  // Pass cycles
  assign pass_read = pass_armed_q && pass_window_q;
  assign pass_address = pass_address_q;

  // Decode the read slots and the pass cycles a cycle ahead. They switch the shared counter read
  // port of all columns, so they must come straight from flops and not from the phase compare.
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      register_slot_q <= 1'b0;
      word_slot_q     <= 1'b0;
      refresh_slot_q  <= 1'b0;
      pass_window_q   <= 1'b0;
      pass_address_q  <= '0;
    end else begin
      register_slot_q <= bx_phase_i == BeforeRegisterReadPhase;
      word_slot_q     <= bx_phase_i == BeforeWordReadPhase;
      refresh_slot_q  <= bx_phase_i == BeforeWordRefreshPhase;
      pass_window_q   <= bx_phase_i <= BeforePassLastPhase;
      pass_address_q  <= 3'(bx_phase_i - BeforePassFirstPhase);
    end
  end

  // Clear by request, and once after reset because the arrays come up unknown
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_request_q <= 1'b1;
    end else if (cfg_mon_clear_i || bx_start_i) begin
      clear_request_q <= cfg_mon_clear_i;
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_clear_q <= 1'b0;
    end else if (bx_start_i) begin
      pass_clear_q <= clear_request_q;
    end
  end

  // Run no pass in the BC that a reset ends in. Its columns were not captured, and a fold
  // there would move pending losses into words that the first pass then clears.
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_armed_q <= 1'b0;
    end else if (bx_start_i) begin
      pass_armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_valid_q <= 1'b0;
    end else if (register_slot_q && pass_clear_q) begin
      counters_valid_q <= 1'b1;
    end
  end

  // Register the loss reports of the event builder
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_valid_q <= 1'b0;
    end else begin
      loss_valid_q <= evb_mon_loss_valid_i;
    end
  end

  always_ff @(posedge clk_480_i) begin
    if (evb_mon_loss_valid_i) begin
      loss_column_q    <= evb_mon_loss_column_i;
      loss_truncated_q <= evb_mon_loss_cause_i == LOSS_TRUNCATED;
      loss_count_q     <= evb_mon_loss_count_i;
    end
  end

  // Counters
  assign read_column = register_slot_q ? cfg_mon_sel_column_i : words_counters_column;

  jr_mon_counters #(
      .NUM_CORE_COLS(NUM_CORE_COLS)
  ) u_counters (
      .clk_i                    (clk_480_i),
      .rst_ni                   (rst_ni),
      .pass_read_i              (pass_read),
      .pass_address_i           (pass_address),
      .pass_clear_i             (pass_clear_q),
      .capture_counters_report_i(report_capture_q),
      .evb_counters_valid_i     (loss_valid_q),
      .evb_counters_column_i    (loss_column_q),
      .evb_counters_truncated_i (loss_truncated_q),
      .evb_counters_count_i     (loss_count_q),
      .read_counters_column_i   (read_column),
      .counters_read_word_o     (counters_read_word)
  );

  // Fill histogram
  jr_mon_hist #(
      .NUM_CORE_COLS(NUM_CORE_COLS),
      .NUM_ENTRIES  (NUM_ENTRIES)
  ) u_hist (
      .clk_i                   (clk_480_i),
      .rst_ni                  (rst_ni),
      .pass_read_i             (pass_read),
      .pass_address_i          (pass_address),
      .pass_clear_i            (pass_clear_q),
      .capture_hist_occupancy_i(occupancy_capture_q),
      .read_hist_bin_i         (words_hist_bin),
      .hist_read_value_o       (hist_read_value)
  );

  // Register read port, refreshed once per BC; other selections read 0
  assign register_counters = counters_read_word;

  always_comb begin
    register_value = '0;
    for (int unsigned counter = 0; counter < NumCounters; counter++) begin
      if (cfg_mon_sel_counter_i == 3'(counter)) begin
        register_value = register_counters[counter];
      end
    end
    if (32'(cfg_mon_sel_column_i) >= NUM_CORE_COLS) begin
      register_value = '0;
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      register_value_q <= '0;
    end else if (register_slot_q && counters_valid_q) begin
      register_value_q <= register_value;
    end
  end

  assign mon_cfg_value_o = register_value_q;

  // Monitor words
  jr_mon_words #(
      .NUM_CORE_COLS(NUM_CORE_COLS),
      .NUM_ENTRIES  (NUM_ENTRIES)
  ) u_words (
      .clk_i                  (clk_480_i),
      .rst_ni                 (rst_ni),
      .cfg_words_enable_i     (cfg_i.mon_enable),
      .pass_words_slot_i      (word_slot_q && counters_valid_q),
      .pass_words_refresh_i   (refresh_slot_q && counters_valid_q),
      .pass_words_commit_i    (register_slot_q && counters_valid_q),
      .words_counters_column_o(words_counters_column),
      .counters_words_word_i  (counters_read_word),
      .words_hist_bin_o       (words_hist_bin),
      .hist_words_value_i     (hist_read_value),
      .mon_out_svc_valid_o    (mon_out_svc_valid_o),
      .mon_out_svc_o          (mon_out_svc_o),
      .out_mon_svc_ready_i    (out_mon_svc_ready_i)
  );

  // Hit-OR of a BC's column flags is driven for the whole next BC
  always_comb begin
    hit_or_any = '0;
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      hit_or_any = hit_or_any | hit_or_capture_q[column];
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_or_q <= '0;
    end else if (bx_phase_i == HitOrPhase) begin
      hit_or_q <= hit_or_any & cfg_i.hitor_mask;
    end
  end

  assign hit_or_o = hit_or_q;

  // Fields of the register set that other units use
  assign cfg_unused_fields = ^{
    cfg_i.latency,
    cfg_i.tot_mode,
    cfg_i.tot_knee,
    cfg_i.toa_enable,
    cfg_i.window_phase,
    cfg_i.lanes,
    cfg_i.size_cap,
    cfg_i.busy_high,
    cfg_i.busy_low,
    cfg_i.service_ratio,
    cfg_i.tag_timeout,
    cfg_i.tot_suppress,
    cfg_i.cluster,
    cfg_i.align_period,
    cfg_i.cal_delay,
    cfg_i.cal_phase,
    cfg_i.cal_width,
    cfg_i.cal_amp,
    cfg_i.stream_enable,
    cfg_i.frame_code
  };

endmodule
