// Lane gearbox, 66 to 8 bits

module jr_out_gearbox
  import jr_pkg::*;
#(
    localparam int unsigned OffsetWidth = $clog2(LaneWidth)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   gear_advance_i,
    input  logic                   gear_take_i,
    input  logic [OffsetWidth-1:0] gear_offset_i,
    input  logic [  BlockBits-1:0] lane_gear_block_i,
    output logic [  LaneWidth-1:0] gear_serdes_data_o
);

  localparam int unsigned WindowBits = BlockBits + LaneWidth - 1;
  localparam int unsigned HoldBits = WindowBits - LaneWidth;

  logic [WindowBits-1:0] window;
  logic [WindowBits-1:0] block_shifted;
  logic [  HoldBits-1:0] hold_q;
  logic [ LaneWidth-1:0] data_q;

  // Append the new block above the bits still held
  assign block_shifted = WindowBits'(lane_gear_block_i) << gear_offset_i;

  always_comb begin
    window = WindowBits'(hold_q);
    if (gear_take_i) begin
      window = window | block_shifted;
    end
  end

  // Send the lowest byte, keep the rest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (gear_advance_i) begin
      hold_q <= window[WindowBits-1:LaneWidth];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= '0;
    end else if (gear_advance_i) begin
      data_q <= window[LaneWidth-1:0];
    end
  end

  assign gear_serdes_data_o = data_q;

endmodule
