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

  logic                                     sample;
  logic                                     sample_last_q;
  logic                                     sample_change;
  logic [PositionWidth-1:0]                 position_q;
  logic [PositionWidth-1:0]                 position_d;
  logic [  WindowWidth-1:0]                 window_bit_q;
  logic                                     window_end;
  logic [SamplesPerBit-1:0]                 count_enable;
  logic [SamplesPerBit-1:0][CountWidth-1:0] count_q;
  logic [SamplesPerBit-1:0][CountWidth-1:0] count_d;
  logic [SamplesPerBit-1:0][ScoreWidth-1:0] score;
  logic [PositionWidth-1:0]                 best;
  logic [   ScoreWidth-1:0]                 best_score;
  logic [   ScoreWidth-1:0]                 pick_score;
  logic                                     pick_straddled;
  logic                                     pick_enable;
  logic [PositionWidth-1:0]                 pick_q;
  logic                                     settle_q;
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

  // Track the sample position within a bit
  assign position_d = (position_q == LastPosition) ? '0 : position_q + 1'b1;
  assign window_end = (position_q == LastPosition) && (window_bit_q == LastWindowBit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_last_q <= 1'b0;
      position_q    <= '0;
    end else begin
      sample_last_q <= sample;
      position_q    <= position_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_bit_q <= '0;
    end else if (position_q == LastPosition) begin
      window_bit_q <= window_bit_q + 1'b1;
    end
  end

  // Count transitions in the gap before each sample position
  assign sample_change = sample ^ sample_last_q;

  always_comb begin
    for (int unsigned gap = 0; gap < SamplesPerBit; gap++) begin
      count_enable[gap] = window_end || (sample_change && (position_q == PositionWidth'(gap)));
      count_d[gap] = window_end ? '0 : count_q[gap] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned gap = 0; gap < SamplesPerBit; gap++) begin
        if (count_enable[gap]) begin
          count_q[gap] <= count_d[gap];
        end
      end
    end
  end

  // Score each position by the transitions on both sides of it
  always_comb begin
    for (int unsigned position = 0; position < SamplesPerBit; position++) begin
      score[position] = ScoreWidth'(count_q[position])
          + ScoreWidth'(count_q[(position + 1) % SamplesPerBit]);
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
      if (pick_q == PositionWidth'(position)) begin
        pick_score = score[position];
        pick_straddled = (count_q[position] != '0) && (count_q[(position+1)%SamplesPerBit] != '0);
      end
    end
  end

  assign pick_enable = window_end && !frame_sampler_locked_i && (best_score < pick_score)
      && ((best_score == '0) || pick_straddled);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= MiddlePosition;
    end else if (pick_enable) begin
      pick_q <= best;
    end
  end

  // Skip the strobe right after a move, so that two bits are never one cycle apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= 1'b0;
    end else begin
      settle_q <= pick_enable;
    end
  end

  // Take one sample per bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_valid_q <= 1'b0;
      bit_q       <= 1'b0;
    end else begin
      bit_valid_q <= (position_q == pick_q) && !settle_q;
      bit_q       <= sample;
    end
  end

  assign sampler_frame_bit_valid_o = bit_valid_q;
  assign sampler_frame_bit_o = bit_q;

endmodule
