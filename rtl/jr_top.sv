// Jigsaw-ROC top level

module jr_top
  import jr_pkg::*;
#(
  parameter int unsigned NUM_CORE_COLS = 2,
  parameter int unsigned NUM_REGION_ROWS = 8,
  parameter int unsigned NUM_ENTRIES = DefaultNumEntries,
  parameter int unsigned NUM_SLOT_ROWS = DefaultNumSlotRows,
  localparam int unsigned NumPixCols = NUM_CORE_COLS * CorePixelCols,
  localparam int unsigned NumPixRows = NUM_REGION_ROWS * RegionPixelRows
) (
  input  logic                                               clk_bx_i,
  input  logic                                               clk_480_i,
  input  logic                                               rst_bx_ni,
  input  logic                                               rst_480_ni,
  input  logic [NumPixCols-1:0][NumPixRows-1:0]              pix_disc_i,
  output logic [NumPixCols-1:0][NumPixRows-1:0][TrimWidth-1:0] pix_trim_o,
  output logic [NumPixCols-1:0][NumPixRows-1:0]              pix_inj_en_o,
  output logic                                               cal_strobe_o,
  output logic [9:0]                                         cal_amp_o,
  input  logic                                               cmd_i,
  output logic [NumLanes-1:0][LaneWidth-1:0]                 lane_data_o,
  output logic [NumHitOrLines-1:0]                           hit_or_o,
  output logic                                               busy_o
);

endmodule
