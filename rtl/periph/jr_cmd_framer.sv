// Command frame lock

module jr_cmd_framer (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        sampler_frame_bit_valid_i,
    input  logic        sampler_frame_bit_i,
    input  logic        decode_frame_lock_loss_i,
    output logic        frame_locked_o,
    output logic        frame_decode_valid_o,
    output logic [15:0] frame_decode_frame_o
);

  localparam int unsigned FrameBits = 16;
  localparam int unsigned BitCountWidth = $clog2(FrameBits);
  localparam int unsigned SyncCountWidth = 2;
  localparam logic [FrameBits-1:0] SyncFrame = 16'hF00F;
  localparam logic [SyncCountWidth-1:0] LastSyncCount = SyncCountWidth'(3);

  typedef struct packed {
    logic                      locked;
    logic [SyncCountWidth-1:0] sync_count;
    logic [BitCountWidth-1:0]  bit_count;
  } lock_state_t;

  localparam int unsigned LockStateWidth = $bits(lock_state_t);

  logic        [FrameBits-1:0] shift;
  logic                        shifted_q;
  logic                        sync_match;
  logic                        frame_end;
  lock_state_t                 state;
  lock_state_t                 state_d;
  logic                        state_enable;
  logic                        frame_valid_q;
  logic        [FrameBits-1:0] frame_q;

  // Shift bits in, first bit ending at the top
  jr_tmr_reg #(
      .Width     (FrameBits),
      .ResetValue('0)
  ) u_shift (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(sampler_frame_bit_valid_i),
      .data_i  ({shift[FrameBits-2:0], sampler_frame_bit_i}),
      .data_o  (shift)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifted_q <= 1'b0;
    end else begin
      shifted_q <= sampler_frame_bit_valid_i;
    end
  end

  // Look at the window one cycle after each shift
  assign sync_match = shifted_q && (shift == SyncFrame);
  assign frame_end  = shifted_q && (state.bit_count == '0);

  // Search, count sync frames, keep alignment
  always_comb begin
    state_d = state;
    if (decode_frame_lock_loss_i) begin
      state_d.locked = 1'b0;
      state_d.sync_count = '0;
    end else if (sampler_frame_bit_valid_i) begin
      state_d.bit_count = state.bit_count + 1'b1;
    end else if (!state.locked && sync_match) begin
      if (frame_end && (state.sync_count != '0)) begin
        state_d.locked = (state.sync_count == LastSyncCount);
        state_d.sync_count = state.sync_count + 1'b1;
      end else begin
        state_d.bit_count  = '0;
        state_d.sync_count = SyncCountWidth'(1);
      end
    end else if (!state.locked && frame_end) begin
      state_d.sync_count = '0;
    end
  end

  assign state_enable = decode_frame_lock_loss_i || sampler_frame_bit_valid_i
      || (!state.locked && (sync_match || frame_end));

  jr_tmr_reg #(
      .Width     (LockStateWidth),
      .ResetValue('0)
  ) u_lock_state (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(state_enable),
      .data_i  (state_d),
      .data_o  (state)
  );

  // Pass every aligned frame on while locked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
    end else begin
      frame_valid_q <= state.locked && frame_end && !decode_frame_lock_loss_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
    end else if (frame_end) begin
      frame_q <= shift;
    end
  end

  assign frame_locked_o = state.locked;
  assign frame_decode_valid_o = frame_valid_q;
  assign frame_decode_frame_o = frame_q;

endmodule
