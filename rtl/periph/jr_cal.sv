// Calibration injection

module jr_cal
  import jr_pkg::*;
(
    input  logic                   clk_480_i,
    input  logic                   rst_480_ni,
    input  logic                   bx_valid_i,
    input  logic [ PhaseWidth-1:0] bx_phase_i,
    input  logic                   cmd_cal_valid_i,
    input  logic [            1:0] cmd_cal_mode_i,
    input  logic [            9:0] cfg_cal_delay_i,
    input  logic [ PhaseWidth-1:0] cfg_cal_phase_i,
    input  logic [            7:0] cfg_cal_width_i,
    input  logic [            9:0] cfg_cal_amp_i,
    output logic [PhasesPerBc-1:0] cal_trig_inject_samples_o,
    output logic                   cal_strobe_o,
    output logic [            9:0] cal_amp_o
);

  localparam int unsigned IndexWidth = 11;
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  // The decoder hands over a CAL frame of command BC f in BC f + 4
  localparam int unsigned DecodeBcs = 4;

  // Injected samples on the broadcast of BC x act on the samples of BC x + WordLead
  localparam int unsigned WordLead = ColBcastStages - InjectSampleLag;

  // The word for BC m + 1 is formed in this phase of BC m
  localparam logic [PhaseWidth-1:0] WordPhase = PhaseWidth'(PhasesPerBc - 2);

  localparam logic [IndexWidth-1:0] StrobeBase = IndexWidth'(CalBaseDelay - DecodeBcs);
  localparam logic [IndexWidth-1:0] WordBase = IndexWidth'(CalBaseDelay - DecodeBcs - WordLead - 1);

  typedef struct packed {
    logic                  digital;
    logic                  analog;
    logic [IndexWidth-1:0] strobe_first;
    logic [IndexWidth-1:0] strobe_end;
    logic [IndexWidth-1:0] word_first;
    logic [IndexWidth-1:0] word_last;
    logic [PhaseWidth-1:0] fine_phase;
  } injection_t;

  localparam int unsigned InjectionWidth = $bits(injection_t);

  logic                   fire;
  logic                   busy;
  logic                   busy_enable;
  injection_t             injection;
  injection_t             injection_d;
  logic [ IndexWidth-1:0] index;
  logic [ IndexWidth-1:0] index_next;
  logic                   index_enable;
  logic [ PhaseWidth-1:0] phase_next;
  logic                   strobe_rise;
  logic                   strobe_fall;
  logic                   strobe;
  logic                   strobe_enable;
  logic [PhasesPerBc-1:0] head_mask;
  logic [PhasesPerBc-1:0] word_d;
  logic                   word_enable;
  logic [PhasesPerBc-1:0] word_q;
  logic [            7:0] width;
  logic [            9:0] amp_q;

  // Accept a CAL command only while idle; one with no mode bit fires nothing
  assign fire  = cmd_cal_valid_i && !busy && (cmd_cal_mode_i != '0);
  assign width = (cfg_cal_width_i == '0) ? 8'd1 : cfg_cal_width_i;

  // Latch the injection timing, counted in BCs from the decode BC
  assign injection_d.digital = cmd_cal_mode_i[0];
  assign injection_d.analog = cmd_cal_mode_i[1];
  assign injection_d.strobe_first = StrobeBase + IndexWidth'(cfg_cal_delay_i);
  assign injection_d.strobe_end = StrobeBase + IndexWidth'(cfg_cal_delay_i) + IndexWidth'(width);
  assign injection_d.word_first = WordBase + IndexWidth'(cfg_cal_delay_i);
  assign injection_d.word_last = WordBase + IndexWidth'(cfg_cal_delay_i) + IndexWidth'(width);
  assign injection_d.fine_phase = cfg_cal_phase_i;

  jr_tmr_reg #(
      .Width     (InjectionWidth),
      .ResetValue('0)
  ) u_injection (
      .clk_i   (clk_480_i),
      .rst_ni  (rst_480_ni),
      .enable_i(fire),
      .data_i  (injection_d),
      .data_o  (injection)
  );

  // Look one cycle ahead, so the strobe register changes exactly at the edge
  assign phase_next = (bx_phase_i == LastPhase) ? '0 : bx_phase_i + 1'b1;
  assign index_next = (bx_phase_i == LastPhase) ? index + 1'b1 : index;
  assign strobe_rise = busy && bx_valid_i && (phase_next == injection.fine_phase)
      && (index_next == injection.strobe_first);
  assign strobe_fall = busy && bx_valid_i && (phase_next == injection.fine_phase)
      && (index_next == injection.strobe_end);

  // Count BCs from the fire
  assign index_enable = fire || (busy && bx_valid_i && (bx_phase_i == LastPhase));

  jr_tmr_reg #(
      .Width     (IndexWidth),
      .ResetValue('0)
  ) u_index (
      .clk_i   (clk_480_i),
      .rst_ni  (rst_480_ni),
      .enable_i(index_enable),
      .data_i  (fire ? '0 : index_next),
      .data_o  (index)
  );

  // Stay busy until the last injected cycle, whichever mode fired
  assign busy_enable = fire || strobe_fall;

  jr_tmr_reg #(
      .Width     (1),
      .ResetValue('0)
  ) u_busy (
      .clk_i   (clk_480_i),
      .rst_ni  (rst_480_ni),
      .enable_i(busy_enable),
      .data_i  (fire),
      .data_o  (busy)
  );

  // Analog strobe
  assign strobe_enable = (strobe_rise && injection.analog) || strobe_fall;

  jr_tmr_reg #(
      .Width     (1),
      .ResetValue('0)
  ) u_strobe (
      .clk_i   (clk_480_i),
      .rst_ni  (rst_480_ni),
      .enable_i(strobe_enable),
      .data_i  (!strobe_fall),
      .data_o  (strobe)
  );

  // Digital samples of the next broadcast word: the tail of the first BC from the fine phase,
  // whole BCs, then the head of the last BC up to the fine phase
  assign head_mask = ~({PhasesPerBc{1'b1}} << injection.fine_phase);

  always_comb begin
    word_d = '0;
    if (busy && injection.digital) begin
      if (index == injection.word_first) begin
        word_d = ~head_mask;
      end else if ((index > injection.word_first) && (index < injection.word_last)) begin
        word_d = '1;
      end else if (index == injection.word_last) begin
        word_d = head_mask;
      end
    end
  end

  assign word_enable = bx_valid_i && (bx_phase_i == WordPhase);

  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      word_q <= '0;
    end else if (word_enable) begin
      word_q <= word_d;
    end
  end

  // Amplitude code
  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      amp_q <= '0;
    end else begin
      amp_q <= cfg_cal_amp_i;
    end
  end

  assign cal_trig_inject_samples_o = word_q;
  assign cal_strobe_o = strobe;
  assign cal_amp_o = amp_q;

endmodule
