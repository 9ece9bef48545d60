// Pixel configuration chains

module jr_pix_cfg
  import jr_pkg::*;
  import jr_pix_region_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           col_region_cfg_shift_i,
    input  logic     [RegionPixelCols-1:0] col_region_cfg_chain_i,
    output logic     [RegionPixelCols-1:0] region_col_cfg_chain_o,
    output pix_cfg_t [   RegionPixels-1:0] cfg_pixel_o,
    output pix_cfg_t [   RegionPixels-1:0] cfg_pixel_next_o
);

  localparam int unsigned ChainBits = RegionPixelRows * PixCfgBits;

  logic [RegionPixelCols-1:0][ChainBits-1:0] chain_q;
  logic [RegionPixelCols-1:0][ChainBits-1:0] chain_d;

  // Shift each chain one place toward its tail
  always_comb begin
    for (int unsigned column = 0; column < RegionPixelCols; column++) begin
      chain_d[column] = {chain_q[column][ChainBits-2:0], col_region_cfg_chain_i[column]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else if (col_region_cfg_shift_i) begin
      chain_q <= chain_d;
    end
  end

  // Drive the tails
  always_comb begin
    for (int unsigned column = 0; column < RegionPixelCols; column++) begin
      region_col_cfg_chain_o[column] = chain_q[column][ChainBits-1];
    end
  end

  // Map chain bits to pixels, and show the values after this BC's step
  always_comb begin
    for (int unsigned row = 0; row < RegionPixelRows; row++) begin
      for (int unsigned column = 0; column < RegionPixelCols; column++) begin
        cfg_pixel_o[row*RegionPixelCols+column] = chain_q[column][row*PixCfgBits+:PixCfgBits];
        cfg_pixel_next_o[row*RegionPixelCols+column] = col_region_cfg_shift_i
            ? chain_d[column][row*PixCfgBits+:PixCfgBits]
            : chain_q[column][row*PixCfgBits+:PixCfgBits];
      end
    end
  end

endmodule
