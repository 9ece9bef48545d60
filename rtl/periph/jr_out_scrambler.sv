// Lane scrambler, x^58 + x^39 + 1

module jr_out_scrambler
  import jr_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   sched_scram_valid_i,
    input  logic                   sched_scram_active_i,
    input  logic                   sched_scram_ctrl_i,
    input  logic [PayloadBits-1:0] sched_scram_payload_i,
    output logic                   scram_lane_valid_o,
    output logic [  BlockBits-1:0] scram_lane_block_o
);

  localparam int unsigned TapNear = 39;
  localparam int unsigned TapFar = 58;
  localparam int unsigned HighBits = PayloadBits - TapNear;

  logic [     TapFar-1:0] history_q;
  logic [     TapFar-1:0] history_d;
  logic                   history_enable;

  logic [    TapNear-1:0] low_scrambled;
  logic [   HighBits-1:0] high_partial;
  logic [    TapNear-1:0] low_scrambled_a_q;
  logic [   HighBits-1:0] high_partial_a_q;
  logic                   valid_a_q;
  logic                   active_a_q;
  logic                   ctrl_a_q;

  logic [   HighBits-1:0] high_scrambled;
  logic [PayloadBits-1:0] scrambled;
  logic [  BlockBits-1:0] block_b_d;
  logic [  BlockBits-1:0] block_b_q;
  logic                   valid_b_q;

  // Scramble bits 0 to 38 from the history alone. Bit j of history_q is the scrambled bit
  // sent j + 1 bits before bit 0 of this block.
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < TapNear; bit_index++) begin
      low_scrambled[bit_index] = sched_scram_payload_i[bit_index]
          ^ history_q[TapNear-1-bit_index] ^ history_q[TapFar-1-bit_index];
    end
  end

  // Fold the history terms of bits 39 to 57 early
  always_comb begin
    for (int unsigned bit_index = TapNear; bit_index < PayloadBits; bit_index++) begin
      if (bit_index < TapFar) begin
        high_partial[bit_index-TapNear] = sched_scram_payload_i[bit_index]
            ^ history_q[TapFar-1-bit_index];
      end else begin
        high_partial[bit_index-TapNear] = sched_scram_payload_i[bit_index];
      end
    end
  end

  // Stage A
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= sched_scram_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_scram_valid_i) begin
      active_a_q        <= sched_scram_active_i;
      ctrl_a_q          <= sched_scram_ctrl_i;
      low_scrambled_a_q <= low_scrambled;
      high_partial_a_q  <= high_partial;
    end
  end

  // Scramble bits 39 to 63 from stage A
  always_comb begin
    for (int unsigned bit_index = TapNear; bit_index < PayloadBits; bit_index++) begin
      if (bit_index < TapFar) begin
        high_scrambled[bit_index-TapNear] = high_partial_a_q[bit_index-TapNear]
            ^ low_scrambled_a_q[bit_index-TapNear];
      end else begin
        high_scrambled[bit_index-TapNear] = high_partial_a_q[bit_index-TapNear]
            ^ low_scrambled_a_q[bit_index-TapNear] ^ low_scrambled_a_q[bit_index-TapFar];
      end
    end
  end

  assign scrambled = {high_scrambled, low_scrambled_a_q};

  // Keep the last 58 scrambled bits of active blocks
  assign history_enable = valid_a_q && active_a_q;

  always_comb begin
    for (int unsigned distance = 0; distance < TapFar; distance++) begin
      history_d[distance] = scrambled[PayloadBits-1-distance];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '1;
    end else if (history_enable) begin
      history_q <= history_d;
    end
  end

  // Sync header goes first, unscrambled; an inactive block is all zeros
  always_comb begin
    if (active_a_q) begin
      block_b_d = {scrambled, !ctrl_a_q, ctrl_a_q};
    end else begin
      block_b_d = '0;
    end
  end

  // Stage B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_a_q) begin
      block_b_q <= block_b_d;
    end
  end

  assign scram_lane_valid_o = valid_b_q;
  assign scram_lane_block_o = block_b_q;

endmodule
