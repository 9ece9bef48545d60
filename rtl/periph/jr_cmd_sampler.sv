// Command input sampler and phase pick

module jr_cmd_sampler (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic cmd_i,
    input  logic frame_sampler_locked_i,
    output logic sampler_frame_bit_valid_o,
    output logic sampler_frame_bit_o
);

  localparam int unsigned SamplesPerBit = 3;
  localparam int unsigned PositionWidth = 2;
  localparam int unsigned WindowBits = 16;

  // A gap sees at most one change per bit of the window, so its count cannot overflow
  localparam int unsigned CountWidth = $clog2(WindowBits + 1);
  localparam int unsigned ScoreWidth = CountWidth + 1;
  localparam int unsigned WindowWidth = $clog2(WindowBits);
  localparam logic [PositionWidth-1:0] LastPosition = PositionWidth'(SamplesPerBit - 1);
  localparam logic [PositionWidth-1:0] MiddlePosition = PositionWidth'(1);
  localparam logic [WindowWidth-1:0] LastWindowBit = WindowWidth'(WindowBits - 1);

  typedef struct packed {
    logic [PositionWidth-1:0]                 position;
    logic [WindowWidth-1:0]                   window_bit;
    logic [SamplesPerBit-1:0][CountWidth-1:0] count;
    logic [PositionWidth-1:0]                 pick;
  } pick_state_t;

  localparam int unsigned PickStateWidth = $bits(pick_state_t);
  localparam pick_state_t PickStateReset = '{pick: MiddlePosition, default: '0};

  logic                                     sample;
  logic                                     sample_last_q;
  logic                                     sample_change;
  pick_state_t                              state;
  pick_state_t                              state_d;
  logic                                     window_end;
  logic [SamplesPerBit-1:0]                 count_enable;
  logic [SamplesPerBit-1:0][ScoreWidth-1:0] score;
  logic [PositionWidth-1:0]                 best;
  logic [   ScoreWidth-1:0]                 best_score;
  logic [   ScoreWidth-1:0]                 pick_score;
  logic                                     pick_straddled;
  logic                                     pick_enable;
  logic                                     pick_wrap_up;
  logic                                     pick_wrap_down;
  logic                                     skip_q;
  logic                                     bit_valid_q;
  logic                                     bit_q;

  // Synchronize the command input
  jr_sync #(
      .Width (1),
      .Stages(2)
  ) u_cmd_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(cmd_i),
      .data_o(sample)
  );

  // End a window every 16 bits
  assign window_end = (state.position == LastPosition) && (state.window_bit == LastWindowBit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_last_q <= 1'b0;
    end else begin
      sample_last_q <= sample;
    end
  end

  assign sample_change = sample ^ sample_last_q;

  // Track the sample position and count transitions in the gap before each position
  always_comb begin
    state_d = state;
    if (state.position == LastPosition) begin
      state_d.position   = '0;
      state_d.window_bit = state.window_bit + 1'b1;
    end else begin
      state_d.position = state.position + 1'b1;
    end
    if (pick_enable) begin
      state_d.pick = best;
    end
    for (int unsigned gap = 0; gap < SamplesPerBit; gap++) begin
      count_enable[gap] = window_end || (sample_change && (state.position == PositionWidth'(gap)));
      if (count_enable[gap]) begin
        state_d.count[gap] = window_end ? '0 : state.count[gap] + 1'b1;
      end
    end
  end

  // Score each position by the transitions on both sides of it
  always_comb begin
    for (int unsigned position = 0; position < SamplesPerBit; position++) begin
      score[position] = ScoreWidth'(state.count[position])
          + ScoreWidth'(state.count[(position + 1) % SamplesPerBit]);
    end
  end

  always_comb begin
    best = '0;
    best_score = score[0];
    for (int unsigned position = 1; position < SamplesPerBit; position++) begin
      if (score[position] < best_score) begin
        best = PositionWidth'(position);
        best_score = score[position];
      end
    end
  end

  // Move only to a clean position, or away from one with transitions on both sides. A pick
  // beside a jittering edge is still a third of a bit away from it, so it is kept.
  always_comb begin
    pick_score = '0;
    pick_straddled = 1'b0;
    for (int unsigned position = 0; position < SamplesPerBit; position++) begin
      if (state.pick == PositionWidth'(position)) begin
        pick_score = score[position];
        pick_straddled = (state.count[position] != '0)
            && (state.count[(position+1)%SamplesPerBit] != '0);
      end
    end
  end

  assign pick_enable = window_end && !frame_sampler_locked_i && (best_score < pick_score)
      && ((best_score == '0) || pick_straddled);

  jr_tmr_reg #(
      .Width     (PickStateWidth),
      .ResetValue(PickStateReset)
  ) u_state (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .data_i  (state_d),
      .data_o  (state)
  );

  // A move shifts the strobes by one cycle, later for a step up (mod 3) and earlier for a step
  // down, because the pick never steps across the gap with the most transitions. The new pick counts
  // from the next position 0, so a step up from 2 to 0 drops the strobe of the next cycle, and a
  // step down from 0 to 2 strobes in the window-end cycle itself.
  assign pick_wrap_up   = pick_enable && (state.pick == LastPosition) && (best == '0);
  assign pick_wrap_down = pick_enable && (state.pick == '0) && (best == LastPosition);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else begin
      skip_q <= pick_wrap_up;
    end
  end

  // Take one sample per bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_valid_q <= 1'b0;
      bit_q       <= 1'b0;
    end else begin
      bit_valid_q <= ((state.position == state.pick) && !skip_q) || pick_wrap_down;
      bit_q       <= sample;
    end
  end

  assign sampler_frame_bit_valid_o = bit_valid_q;
  assign sampler_frame_bit_o = bit_q;

endmodule
