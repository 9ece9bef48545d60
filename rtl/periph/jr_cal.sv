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

  logic                   fire;
  logic                   busy_q;
  logic                   digital_q;
  logic                   analog_q;
  logic [ IndexWidth-1:0] index_q;
  logic [ IndexWidth-1:0] index_next;
  logic [ PhaseWidth-1:0] phase_next;
  logic [ IndexWidth-1:0] strobe_first_q;
  logic [ IndexWidth-1:0] strobe_end_q;
  logic [ IndexWidth-1:0] word_first_q;
  logic [ IndexWidth-1:0] word_last_q;
  logic [ PhaseWidth-1:0] fine_phase_q;
  logic                   strobe_rise;
  logic                   strobe_fall;
  logic                   strobe_q;
  logic [PhasesPerBc-1:0] head_mask;
  logic [PhasesPerBc-1:0] word_d;
  logic                   word_enable;
  logic [PhasesPerBc-1:0] word_q;
  logic [            7:0] width;
  logic [            9:0] amp_q;

  // Accept a CAL command only while idle; one with no mode bit fires nothing
  assign fire  = cmd_cal_valid_i && !busy_q && (cmd_cal_mode_i != '0);
  assign width = (cfg_cal_width_i == '0) ? 8'd1 : cfg_cal_width_i;

  // Latch the injection timing, counted in BCs from the decode BC
  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      digital_q      <= 1'b0;
      analog_q       <= 1'b0;
      strobe_first_q <= '0;
      strobe_end_q   <= '0;
      word_first_q   <= '0;
      word_last_q    <= '0;
      fine_phase_q   <= '0;
    end else if (fire) begin
      digital_q      <= cmd_cal_mode_i[0];
      analog_q       <= cmd_cal_mode_i[1];
      strobe_first_q <= StrobeBase + IndexWidth'(cfg_cal_delay_i);
      strobe_end_q   <= StrobeBase + IndexWidth'(cfg_cal_delay_i) + IndexWidth'(width);
      word_first_q   <= WordBase + IndexWidth'(cfg_cal_delay_i);
      word_last_q    <= WordBase + IndexWidth'(cfg_cal_delay_i) + IndexWidth'(width);
      fine_phase_q   <= cfg_cal_phase_i;
    end
  end

  // Look one cycle ahead, so the strobe register changes exactly at the edge
  assign phase_next = (bx_phase_i == LastPhase) ? '0 : bx_phase_i + 1'b1;
  assign index_next = (bx_phase_i == LastPhase) ? index_q + 1'b1 : index_q;
  assign strobe_rise = busy_q && bx_valid_i && (phase_next == fine_phase_q)
      && (index_next == strobe_first_q);
  assign strobe_fall = busy_q && bx_valid_i && (phase_next == fine_phase_q)
      && (index_next == strobe_end_q);

  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      index_q <= '0;
    end else if (fire) begin
      index_q <= '0;
    end else if (busy_q && bx_valid_i && (bx_phase_i == LastPhase)) begin
      index_q <= index_next;
    end
  end

  // Stay busy until the last injected cycle, whichever mode fired
  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      busy_q <= 1'b0;
    end else if (fire || strobe_fall) begin
      busy_q <= fire;
    end
  end

  // Analog strobe
  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      strobe_q <= 1'b0;
    end else if ((strobe_rise && analog_q) || strobe_fall) begin
      strobe_q <= !strobe_fall;
    end
  end

  // Digital samples of the next broadcast word: the tail of the first BC from the fine phase,
  // whole BCs, then the head of the last BC up to the fine phase
  assign head_mask = ~({PhasesPerBc{1'b1}} << fine_phase_q);

  always_comb begin
    word_d = '0;
    if (busy_q && digital_q) begin
      if (index_q == word_first_q) begin
        word_d = ~head_mask;
      end else if ((index_q > word_first_q) && (index_q < word_last_q)) begin
        word_d = '1;
      end else if (index_q == word_last_q) begin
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
  assign cal_strobe_o = strobe_q;
  assign cal_amp_o = amp_q;

endmodule
