// Global registers and status

module jr_cfg
  import jr_pkg::*;
  import jr_regs_pkg::*;
  import jr_trig_pkg::*;
#(
    parameter int unsigned NUM_CORE_COLS = 2
) (
    input  logic                              clk_480_i,
    input  logic                              rst_480_ni,
    input  logic                              rst_periph_bx_ni,
    input  logic                              bx_valid_i,
    input  logic          [   PhaseWidth-1:0] bx_phase_i,
    input  reg_req_t                          cmd_cfg_reg_i,
    input  logic                              cmd_cfg_locked_i,
    input  logic                              cmd_cfg_bad_frame_i,
    input  logic                              cmd_cfg_lock_loss_i,
    input  logic          [              2:0] trig_cfg_accepted_i,
    input  logic          [              2:0] trig_cfg_refused_i,
    input  logic          [              2:0] trig_cfg_ignored_i,
    input  logic                              trig_cfg_timeout_i,
    input  logic                              trig_cfg_read_unknown_i,
    input  logic                              trig_cfg_read_dropped_i,
    input  logic          [       TagWidth:0] trig_cfg_tags_pending_i,
    input  logic                              trig_cfg_streaming_i,
    input  logic          [ LatencyWidth-1:0] trig_cfg_latency_i,
    output stream_write_t                     cfg_trig_stream_write_o,
    input  logic                              evb_cfg_event_sent_i,
    input  logic                              out_cfg_busy_i,
    input  logic                              matrix_in_reset_i,
    output periph_cfg_t                       cfg_periph_o,
    output matrix_cfg_t                       cfg_col_matrix_cfg_o,
    output pixcfg_ctrl_t                      cfg_col_pixcfg_o       [NUM_CORE_COLS],
    input  logic          [CorePixelCols-1:0] col_cfg_tail_i         [NUM_CORE_COLS],
    output logic                              cfg_out_svc_valid_o,
    output svc_word_t                         cfg_out_svc_o,
    input  logic                              out_cfg_svc_ready_i,
    output logic          [ CoreColWidth-1:0] cfg_mon_sel_column_o,
    output logic          [              2:0] cfg_mon_sel_counter_o,
    input  logic          [             31:0] mon_cfg_value_i,
    output logic                              cfg_mon_clear_o
);

  localparam int unsigned CounterWidth = RegDataWidth;
  localparam int unsigned SvcWidth = $bits(svc_word_t);
  localparam int unsigned SvcDepth = 4;
  localparam int unsigned HalfWidth = 16;
  localparam logic [PhaseWidth-1:0] MaxPhase = PhaseWidth'(PhasesPerBc - 1);

  // Read-write fields, triplicated as one word
  typedef struct packed {
    logic [RegLatencyLatencyWidth-1:0]        latency;
    logic [RegTotCtrlModeWidth-1:0]           tot_mode;
    logic [RegTotCtrlKneeWidth-1:0]           tot_knee;
    logic [RegTotCtrlToaWidth-1:0]            toa_enable;
    logic [RegWindowPhasePhaseWidth-1:0]      window_phase;
    logic [RegLanesCountWidth-1:0]            lanes;
    logic [RegSizeCapWordsWidth-1:0]          size_cap;
    logic [RegBusyHighBlocksWidth-1:0]        busy_high;
    logic [RegBusyLowBlocksWidth-1:0]         busy_low;
    logic [RegServiceRatioRatioWidth-1:0]     service_ratio;
    logic [RegTagTimeoutBcsWidth-1:0]         tag_timeout;
    logic [RegEncCtrlTotSuppressWidth-1:0]    tot_suppress;
    logic [RegEncCtrlClusterWidth-1:0]        cluster;
    logic [RegMonCtrlEnableWidth-1:0]         mon_enable;
    logic [RegAlignPeriodStripesWidth-1:0]    align_period;
    logic [RegHitorMaskLinesWidth-1:0]        hitor_mask;
    logic [RegCalDelayBcsWidth-1:0]           cal_delay;
    logic [RegCalPhasePhaseWidth-1:0]         cal_phase;
    logic [RegCalWidthBcsWidth-1:0]           cal_width;
    logic [RegCalAmpCodeWidth-1:0]            cal_amp;
    logic [RegStreamCtrlEnableWidth-1:0]      stream_enable;
    logic [RegFrameLengthCodeWidth-1:0]       frame_code;
    logic [RegPixcfgColColWidth-1:0]          pixcfg_column;
    logic [RegPixcfgColAllWidth-1:0]          pixcfg_all;
    logic [RegPixcfgCtrlRecirculateWidth-1:0] pixcfg_recirculate;
    logic [RegMonSelColumnWidth-1:0]          mon_column;
    logic [RegMonSelCounterWidth-1:0]         mon_counter;
  } global_regs_t;

  localparam int unsigned GlobalWidth = $bits(global_regs_t);

  localparam global_regs_t GlobalReset = '{
      latency: RegLatencyReset[RegLatencyLatencyLsb+:RegLatencyLatencyWidth],
      tot_mode: RegTotCtrlReset[RegTotCtrlModeLsb+:RegTotCtrlModeWidth],
      tot_knee: RegTotCtrlReset[RegTotCtrlKneeLsb+:RegTotCtrlKneeWidth],
      toa_enable: RegTotCtrlReset[RegTotCtrlToaLsb+:RegTotCtrlToaWidth],
      window_phase: RegWindowPhaseReset[RegWindowPhasePhaseLsb+:RegWindowPhasePhaseWidth],
      lanes: RegLanesReset[RegLanesCountLsb+:RegLanesCountWidth],
      size_cap: RegSizeCapReset[RegSizeCapWordsLsb+:RegSizeCapWordsWidth],
      busy_high: RegBusyHighReset[RegBusyHighBlocksLsb+:RegBusyHighBlocksWidth],
      busy_low: RegBusyLowReset[RegBusyLowBlocksLsb+:RegBusyLowBlocksWidth],
      service_ratio: RegServiceRatioReset[RegServiceRatioRatioLsb+:RegServiceRatioRatioWidth],
      tag_timeout: RegTagTimeoutReset[RegTagTimeoutBcsLsb+:RegTagTimeoutBcsWidth],
      tot_suppress: RegEncCtrlReset[RegEncCtrlTotSuppressLsb+:RegEncCtrlTotSuppressWidth],
      cluster: RegEncCtrlReset[RegEncCtrlClusterLsb+:RegEncCtrlClusterWidth],
      mon_enable: RegMonCtrlReset[RegMonCtrlEnableLsb+:RegMonCtrlEnableWidth],
      align_period: RegAlignPeriodReset[RegAlignPeriodStripesLsb+:RegAlignPeriodStripesWidth],
      hitor_mask: RegHitorMaskReset[RegHitorMaskLinesLsb+:RegHitorMaskLinesWidth],
      cal_delay: RegCalDelayReset[RegCalDelayBcsLsb+:RegCalDelayBcsWidth],
      cal_phase: RegCalPhaseReset[RegCalPhasePhaseLsb+:RegCalPhasePhaseWidth],
      cal_width: RegCalWidthReset[RegCalWidthBcsLsb+:RegCalWidthBcsWidth],
      cal_amp: RegCalAmpReset[RegCalAmpCodeLsb+:RegCalAmpCodeWidth],
      stream_enable: RegStreamCtrlReset[RegStreamCtrlEnableLsb+:RegStreamCtrlEnableWidth],
      frame_code: RegFrameLengthReset[RegFrameLengthCodeLsb+:RegFrameLengthCodeWidth],
      pixcfg_column: RegPixcfgColReset[RegPixcfgColColLsb+:RegPixcfgColColWidth],
      pixcfg_all: RegPixcfgColReset[RegPixcfgColAllLsb+:RegPixcfgColAllWidth],
      pixcfg_recirculate:
      RegPixcfgCtrlReset[
      RegPixcfgCtrlRecirculateLsb
      +:
      RegPixcfgCtrlRecirculateWidth
      ],
      mon_column: RegMonSelReset[RegMonSelColumnLsb+:RegMonSelColumnWidth],
      mon_counter: RegMonSelReset[RegMonSelCounterLsb+:RegMonSelCounterWidth]
  };

  localparam matrix_cfg_t MatrixReset = '{
      latency: GlobalReset.latency,
      tot_mode: GlobalReset.tot_mode[1] ? TOT_BINARY : tot_mode_e'(GlobalReset.tot_mode),
      tot_knee: GlobalReset.tot_knee,
      toa_enable: GlobalReset.toa_enable,
      window_phase: GlobalReset.window_phase
  };

  typedef struct packed {
    logic [CounterWidth-1:0] bad_frames;
    logic [CounterWidth-1:0] lock_loss;
    logic [CounterWidth-1:0] trig_accepted;
    logic [CounterWidth-1:0] trig_refused;
    logic [CounterWidth-1:0] tag_timeouts;
    logic [CounterWidth-1:0] read_unknown;
    logic [CounterWidth-1:0] read_dropped;
    logic [CounterWidth-1:0] events_sent;
    logic [CounterWidth-1:0] rdreg_dropped;
    logic [CounterWidth-1:0] trig_ignored;
  } counters_t;

  logic                                  write;
  logic         [      RegAddrWidth-1:0] write_address;
  logic         [      RegDataWidth-1:0] write_data;
  global_regs_t                          global_q;
  global_regs_t                          global_d;
  logic                                  pixcfg_write;
  logic         [      RegDataWidth-1:0] pixcfg_read_data;
  logic                                  pixcfg_busy;
  logic                                  mon_clear_q;
  logic                                  matrix_load;
  matrix_cfg_t                           matrix_voted;
  counters_t                             counters;
  logic                                  read_valid_q;
  logic         [      RegAddrWidth-1:0] read_address_q;
  logic         [      RegDataWidth-1:0] read_value;
  logic                                  read_done_q;
  logic         [      RegAddrWidth-1:0] read_done_address_q;
  logic         [      RegDataWidth-1:0] read_value_q;
  logic         [         HalfWidth-1:0] mon_high_q;
  logic         [      RegDataWidth-1:0] read_status;
  svc_word_t                             svc_push;
  logic                                  svc_push_ready;
  logic                                  svc_dropped;
  logic         [          SvcWidth-1:0] svc_pop;

  // The service queue level is not needed, a full queue shows as push_ready low
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(SvcDepth+1)-1:0] svc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Register writes

  assign write = cmd_cfg_reg_i.write;
  assign write_address = cmd_cfg_reg_i.addr;
  assign write_data = cmd_cfg_reg_i.data;

  // Store the written fields, clamped where the map says so
  always_comb begin
    global_d = global_q;
    case (write_address)
      RegLatencyAddr: begin
        global_d.latency = write_data[RegLatencyLatencyLsb+:RegLatencyLatencyWidth];
        if (global_d.latency < RegLatencyLatencyWidth'(LatencyMin)) begin
          global_d.latency = RegLatencyLatencyWidth'(LatencyMin);
        end
      end
      RegTotCtrlAddr: begin
        global_d.tot_mode = write_data[RegTotCtrlModeLsb+:RegTotCtrlModeWidth];
        global_d.tot_knee = write_data[RegTotCtrlKneeLsb+:RegTotCtrlKneeWidth];
        global_d.toa_enable = write_data[RegTotCtrlToaLsb+:RegTotCtrlToaWidth];
      end
      RegWindowPhaseAddr: begin
        global_d.window_phase = write_data[RegWindowPhasePhaseLsb+:RegWindowPhasePhaseWidth];
        if (global_d.window_phase > MaxPhase) begin
          global_d.window_phase = MaxPhase;
        end
      end
      RegLanesAddr: global_d.lanes = write_data[RegLanesCountLsb+:RegLanesCountWidth];
      RegSizeCapAddr: global_d.size_cap = write_data[RegSizeCapWordsLsb+:RegSizeCapWordsWidth];
      RegBusyHighAddr: begin
        global_d.busy_high = write_data[RegBusyHighBlocksLsb+:RegBusyHighBlocksWidth];
      end
      RegBusyLowAddr: global_d.busy_low = write_data[RegBusyLowBlocksLsb+:RegBusyLowBlocksWidth];
      RegServiceRatioAddr: begin
        global_d.service_ratio = write_data[RegServiceRatioRatioLsb+:RegServiceRatioRatioWidth];
      end
      RegTagTimeoutAddr: begin
        global_d.tag_timeout = write_data[RegTagTimeoutBcsLsb+:RegTagTimeoutBcsWidth];
      end
      RegEncCtrlAddr: begin
        global_d.tot_suppress = write_data[RegEncCtrlTotSuppressLsb+:RegEncCtrlTotSuppressWidth];
        global_d.cluster = write_data[RegEncCtrlClusterLsb+:RegEncCtrlClusterWidth];
      end
      RegMonCtrlAddr: begin
        global_d.mon_enable = write_data[RegMonCtrlEnableLsb+:RegMonCtrlEnableWidth];
      end
      RegAlignPeriodAddr: begin
        global_d.align_period = write_data[RegAlignPeriodStripesLsb+:RegAlignPeriodStripesWidth];
      end
      RegHitorMaskAddr: begin
        global_d.hitor_mask = write_data[RegHitorMaskLinesLsb+:RegHitorMaskLinesWidth];
      end
      RegCalDelayAddr: global_d.cal_delay = write_data[RegCalDelayBcsLsb+:RegCalDelayBcsWidth];
      RegCalPhaseAddr: begin
        global_d.cal_phase = write_data[RegCalPhasePhaseLsb+:RegCalPhasePhaseWidth];
        if (global_d.cal_phase > MaxPhase) begin
          global_d.cal_phase = MaxPhase;
        end
      end
      RegCalWidthAddr: global_d.cal_width = write_data[RegCalWidthBcsLsb+:RegCalWidthBcsWidth];
      RegCalAmpAddr: global_d.cal_amp = write_data[RegCalAmpCodeLsb+:RegCalAmpCodeWidth];
      RegStreamCtrlAddr: begin
        global_d.stream_enable = write_data[RegStreamCtrlEnableLsb+:RegStreamCtrlEnableWidth];
      end
      RegFrameLengthAddr: begin
        global_d.frame_code = write_data[RegFrameLengthCodeLsb+:RegFrameLengthCodeWidth];
      end
      RegPixcfgColAddr: begin
        global_d.pixcfg_column = write_data[RegPixcfgColColLsb+:RegPixcfgColColWidth];
        global_d.pixcfg_all = write_data[RegPixcfgColAllLsb+:RegPixcfgColAllWidth];
      end
      RegPixcfgCtrlAddr: begin
        global_d.pixcfg_recirculate =
            write_data[RegPixcfgCtrlRecirculateLsb+:RegPixcfgCtrlRecirculateWidth];
      end
      RegMonSelAddr: begin
        global_d.mon_column  = write_data[RegMonSelColumnLsb+:RegMonSelColumnWidth];
        global_d.mon_counter = write_data[RegMonSelCounterLsb+:RegMonSelCounterWidth];
      end
      default: global_d = global_q;
    endcase
  end

  jr_tmr_reg #(
      .Width     (GlobalWidth),
      .ResetValue(GlobalReset)
  ) u_global (
      .clk_i   (clk_480_i),
      .rst_ni  (rst_480_ni),
      .enable_i(write),
      .data_i  (global_d),
      .data_o  (global_q)
  );

  // Tell the trigger unit about writes that can change the latency and frame length in force. It
  // holds a LATENCY write while streaming and takes both values at an entry write.
  always_comb begin
    cfg_trig_stream_write_o.latency_write = write && (write_address == RegLatencyAddr)
        && !global_q.stream_enable;
    cfg_trig_stream_write_o.entry_write = write && (write_address == RegStreamCtrlAddr)
        && write_data[RegStreamCtrlEnableLsb] && !global_q.stream_enable;
    cfg_trig_stream_write_o.latency = global_d.latency;
    cfg_trig_stream_write_o.frame_code = global_d.frame_code;
  end

  // Pulse the monitor clear
  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      mon_clear_q <= 1'b0;
    end else begin
      mon_clear_q <= write && (write_address == RegMonClearAddr) && write_data[RegMonClearClearLsb];
    end
  end

  // ---------------------------------------------------------------------------
  // Voted configuration to the other units

  always_comb begin
    cfg_periph_o.latency = global_q.latency;
    cfg_periph_o.tot_mode = global_q.tot_mode[1] ? TOT_BINARY : tot_mode_e'(global_q.tot_mode);
    cfg_periph_o.tot_knee = global_q.tot_knee;
    cfg_periph_o.toa_enable = global_q.toa_enable;
    cfg_periph_o.window_phase = global_q.window_phase;
    cfg_periph_o.lanes = global_q.lanes;
    cfg_periph_o.size_cap = global_q.size_cap;
    cfg_periph_o.busy_high = global_q.busy_high;
    cfg_periph_o.busy_low = global_q.busy_low;
    cfg_periph_o.service_ratio = global_q.service_ratio;
    cfg_periph_o.tag_timeout = global_q.tag_timeout;
    cfg_periph_o.tot_suppress = global_q.tot_suppress;
    cfg_periph_o.cluster = global_q.cluster;
    cfg_periph_o.mon_enable = global_q.mon_enable;
    cfg_periph_o.align_period = global_q.align_period;
    cfg_periph_o.hitor_mask = global_q.hitor_mask;
    cfg_periph_o.cal_delay = global_q.cal_delay;
    cfg_periph_o.cal_phase = global_q.cal_phase;
    cfg_periph_o.cal_width = global_q.cal_width;
    cfg_periph_o.cal_amp = global_q.cal_amp;
    cfg_periph_o.stream_enable = global_q.stream_enable;
    cfg_periph_o.frame_code = global_q.frame_code;
  end

  assign cfg_mon_sel_column_o = global_q.mon_column;
  assign cfg_mon_sel_counter_o = global_q.mon_counter;
  assign cfg_mon_clear_o = mon_clear_q;

  // ---------------------------------------------------------------------------
  // Matrix configuration copy

  // Load the matrix copy in the last cycle of a BC only, so that it changes with a clk_bx edge and
  // the matrix has the whole BC to take it. It reloads every BC and is triplicated like its source.
  // The latency is the one in force in the trigger unit, which differs from the register while a
  // write is held.
  //
  // Clear the copy from the clk_bx flop that shows the matrix the periphery in reset, not from
  // rst_480_ni. A clear as rst_480_ni falls would reach the matrix between clk_bx edges, where
  // its multicycle paths are not timed.
  assign matrix_load = bx_valid_i && (bx_phase_i == MaxPhase);

  always_comb begin
    matrix_voted.latency = trig_cfg_latency_i;
    matrix_voted.tot_mode = cfg_periph_o.tot_mode;
    matrix_voted.tot_knee = cfg_periph_o.tot_knee;
    matrix_voted.toa_enable = cfg_periph_o.toa_enable;
    matrix_voted.window_phase = cfg_periph_o.window_phase;
  end

  jr_tmr_reg #(
      .Width     ($bits(matrix_cfg_t)),
      .ResetValue(MatrixReset)
  ) u_matrix (
      .clk_i   (clk_480_i),
      .rst_ni  (rst_periph_bx_ni),
      .enable_i(matrix_load),
      .data_i  (matrix_voted),
      .data_o  (cfg_col_matrix_cfg_o)
  );

  // ---------------------------------------------------------------------------
  // Pixel configuration

  assign pixcfg_write = write && (write_address == RegPixcfgDataAddr);

  jr_cfg_pixcfg #(
      .NUM_CORE_COLS(NUM_CORE_COLS)
  ) u_pixcfg (
      .clk_i                    (clk_480_i),
      .rst_ni                   (rst_480_ni),
      .rst_periph_bx_ni         (rst_periph_bx_ni),
      .bx_valid_i               (bx_valid_i),
      .bx_phase_i               (bx_phase_i),
      .regs_pixcfg_write_i      (pixcfg_write),
      .regs_pixcfg_data_i       (write_data[RegPixcfgDataDataLsb+:RegPixcfgDataDataWidth]),
      .regs_pixcfg_column_i     (global_q.pixcfg_column),
      .regs_pixcfg_all_i        (global_q.pixcfg_all),
      .regs_pixcfg_recirculate_i(global_q.pixcfg_recirculate),
      .cfg_col_pixcfg_o         (cfg_col_pixcfg_o),
      .col_cfg_tail_i           (col_cfg_tail_i),
      .pixcfg_regs_read_data_o  (pixcfg_read_data),
      .pixcfg_regs_busy_o       (pixcfg_busy)
  );

  // ---------------------------------------------------------------------------
  // Counters

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(1),
      .Saturate (1'b1)
  ) u_bad_frames (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (cmd_cfg_bad_frame_i),
      .count_o(counters.bad_frames)
  );

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(1),
      .Saturate (1'b1)
  ) u_lock_loss (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (cmd_cfg_lock_loss_i),
      .count_o(counters.lock_loss)
  );

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(3),
      .Saturate (1'b0)
  ) u_trig_accepted (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (trig_cfg_accepted_i),
      .count_o(counters.trig_accepted)
  );

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(3),
      .Saturate (1'b1)
  ) u_trig_refused (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (trig_cfg_refused_i),
      .count_o(counters.trig_refused)
  );

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(1),
      .Saturate (1'b1)
  ) u_tag_timeouts (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (trig_cfg_timeout_i),
      .count_o(counters.tag_timeouts)
  );

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(1),
      .Saturate (1'b1)
  ) u_read_unknown (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (trig_cfg_read_unknown_i),
      .count_o(counters.read_unknown)
  );

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(1),
      .Saturate (1'b1)
  ) u_read_dropped (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (trig_cfg_read_dropped_i),
      .count_o(counters.read_dropped)
  );

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(1),
      .Saturate (1'b0)
  ) u_events_sent (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (evb_cfg_event_sent_i),
      .count_o(counters.events_sent)
  );

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(1),
      .Saturate (1'b1)
  ) u_rdreg_dropped (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (svc_dropped),
      .count_o(counters.rdreg_dropped)
  );

  jr_cfg_counter #(
      .Width    (CounterWidth),
      .StepWidth(3),
      .Saturate (1'b1)
  ) u_trig_ignored (
      .clk_i  (clk_480_i),
      .rst_ni (rst_480_ni),
      .step_i (trig_cfg_ignored_i),
      .count_o(counters.trig_ignored)
  );

  // ---------------------------------------------------------------------------
  // Register reads

  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= cmd_cfg_reg_i.read;
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      read_address_q <= '0;
    end else if (cmd_cfg_reg_i.read) begin
      read_address_q <= cmd_cfg_reg_i.addr;
    end
  end

  // Select the read value; unused addresses and write-only registers read 0
  always_comb begin
    read_value = '0;
    case (read_address_q)
      RegChipIdAddr: read_value = RegChipIdReset;
      RegLatencyAddr: read_value[RegLatencyLatencyLsb+:RegLatencyLatencyWidth] = global_q.latency;
      RegTotCtrlAddr: begin
        read_value[RegTotCtrlModeLsb+:RegTotCtrlModeWidth] = global_q.tot_mode;
        read_value[RegTotCtrlKneeLsb+:RegTotCtrlKneeWidth] = global_q.tot_knee;
        read_value[RegTotCtrlToaLsb+:RegTotCtrlToaWidth] = global_q.toa_enable;
      end
      RegWindowPhaseAddr: begin
        read_value[RegWindowPhasePhaseLsb+:RegWindowPhasePhaseWidth] = global_q.window_phase;
      end
      RegLanesAddr: read_value[RegLanesCountLsb+:RegLanesCountWidth] = global_q.lanes;
      RegSizeCapAddr: read_value[RegSizeCapWordsLsb+:RegSizeCapWordsWidth] = global_q.size_cap;
      RegBusyHighAddr: begin
        read_value[RegBusyHighBlocksLsb+:RegBusyHighBlocksWidth] = global_q.busy_high;
      end
      RegBusyLowAddr: read_value[RegBusyLowBlocksLsb+:RegBusyLowBlocksWidth] = global_q.busy_low;
      RegServiceRatioAddr: begin
        read_value[RegServiceRatioRatioLsb+:RegServiceRatioRatioWidth] = global_q.service_ratio;
      end
      RegTagTimeoutAddr: begin
        read_value[RegTagTimeoutBcsLsb+:RegTagTimeoutBcsWidth] = global_q.tag_timeout;
      end
      RegEncCtrlAddr: begin
        read_value[RegEncCtrlTotSuppressLsb+:RegEncCtrlTotSuppressWidth] = global_q.tot_suppress;
        read_value[RegEncCtrlClusterLsb+:RegEncCtrlClusterWidth] = global_q.cluster;
      end
      RegMonCtrlAddr: begin
        read_value[RegMonCtrlEnableLsb+:RegMonCtrlEnableWidth] = global_q.mon_enable;
      end
      RegAlignPeriodAddr: begin
        read_value[RegAlignPeriodStripesLsb+:RegAlignPeriodStripesWidth] = global_q.align_period;
      end
      RegHitorMaskAddr: begin
        read_value[RegHitorMaskLinesLsb+:RegHitorMaskLinesWidth] = global_q.hitor_mask;
      end
      RegCalDelayAddr: read_value[RegCalDelayBcsLsb+:RegCalDelayBcsWidth] = global_q.cal_delay;
      RegCalPhaseAddr: begin
        read_value[RegCalPhasePhaseLsb+:RegCalPhasePhaseWidth] = global_q.cal_phase;
      end
      RegCalWidthAddr: read_value[RegCalWidthBcsLsb+:RegCalWidthBcsWidth] = global_q.cal_width;
      RegCalAmpAddr: read_value[RegCalAmpCodeLsb+:RegCalAmpCodeWidth] = global_q.cal_amp;
      RegStreamCtrlAddr: begin
        read_value[RegStreamCtrlEnableLsb+:RegStreamCtrlEnableWidth] = global_q.stream_enable;
      end
      RegFrameLengthAddr: begin
        read_value[RegFrameLengthCodeLsb+:RegFrameLengthCodeWidth] = global_q.frame_code;
      end
      RegPixcfgColAddr: begin
        read_value[RegPixcfgColColLsb+:RegPixcfgColColWidth] = global_q.pixcfg_column;
        read_value[RegPixcfgColAllLsb+:RegPixcfgColAllWidth] = global_q.pixcfg_all;
      end
      RegPixcfgCtrlAddr: begin
        read_value[RegPixcfgCtrlRecirculateLsb+:RegPixcfgCtrlRecirculateWidth] =
            global_q.pixcfg_recirculate;
      end
      RegPixcfgRdataAddr: begin
        read_value[RegPixcfgRdataDataLsb+:RegPixcfgRdataDataWidth] = pixcfg_read_data;
      end
      RegPixcfgStatusAddr: read_value[RegPixcfgStatusBusyLsb] = pixcfg_busy;
      RegStatusAddr: begin
        read_value[RegStatusLockedLsb] = cmd_cfg_locked_i;
        read_value[RegStatusBusyLsb] = out_cfg_busy_i;
        read_value[RegStatusMatrixResetLsb] = matrix_in_reset_i;
      end
      RegCmdBadFramesAddr: read_value = counters.bad_frames;
      RegCmdLockLossAddr: read_value = counters.lock_loss;
      RegTrigAcceptedAddr: read_value = counters.trig_accepted;
      RegTrigRefusedAddr: read_value = counters.trig_refused;
      RegTagTimeoutsAddr: read_value = counters.tag_timeouts;
      RegReadUnknownAddr: read_value = counters.read_unknown;
      RegReadDroppedAddr: read_value = counters.read_dropped;
      RegEventsSentAddr: read_value = counters.events_sent;
      RegTagsPendingAddr: begin
        read_value[RegTagsPendingCountLsb+:RegTagsPendingCountWidth] = trig_cfg_tags_pending_i;
      end
      RegRdregDroppedAddr: read_value = counters.rdreg_dropped;
      RegTrigIgnoredAddr: read_value = counters.trig_ignored;
      RegMonSelAddr: begin
        read_value[RegMonSelColumnLsb+:RegMonSelColumnWidth]   = global_q.mon_column;
        read_value[RegMonSelCounterLsb+:RegMonSelCounterWidth] = global_q.mon_counter;
      end
      RegMonDataLoAddr: read_value = mon_cfg_value_i[HalfWidth-1:0];
      RegMonDataHiAddr: read_value = mon_high_q;
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      read_done_address_q <= '0;
      read_value_q        <= '0;
    end else if (read_valid_q) begin
      read_done_address_q <= read_address_q;
      read_value_q        <= read_value;
    end
  end

  // Latch the upper half of the counter as its lower half is read
  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      mon_high_q <= '0;
    end else if (read_valid_q && (read_address_q == RegMonDataLoAddr)) begin
      mon_high_q <= mon_cfg_value_i[31:HalfWidth];
    end
  end

  // ---------------------------------------------------------------------------
  // Read values as service words; a read that finds the queue full is dropped and counted

  // Add STATUS.streaming one cycle late, after the mode decision of the BC in which the read
  // was released
  always_comb begin
    read_status = '0;
    if (read_done_address_q == RegStatusAddr) begin
      read_status[RegStatusStreamingLsb] = trig_cfg_streaming_i;
    end
  end

  always_comb begin
    svc_push.kind  = SVC_REG_READ;
    svc_push.index = MonIndexWidth'(read_done_address_q);
    svc_push.value = 32'(read_value_q | read_status);
  end

  assign svc_dropped = read_done_q && !svc_push_ready;

  jr_fifo #(
      .Width(SvcWidth),
      .Depth(SvcDepth)
  ) u_svc_fifo (
      .clk_i       (clk_480_i),
      .rst_ni      (rst_480_ni),
      .flush_i     (1'b0),
      .push_valid_i(read_done_q),
      .push_ready_o(svc_push_ready),
      .push_data_i (svc_push),
      .pop_valid_o (cfg_out_svc_valid_o),
      .pop_ready_i (out_cfg_svc_ready_i),
      .pop_data_o  (svc_pop),
      .count_o     (svc_count)
  );

  assign cfg_out_svc_o = svc_word_t'(svc_pop);

endmodule
