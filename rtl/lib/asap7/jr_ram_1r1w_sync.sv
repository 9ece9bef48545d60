// ASAP7 register file, registered read

`ifdef JR_SYNTH_ASAP7
module jr_ram_1r1w_sync #(
    parameter  int unsigned Width        = 8,
    parameter  int unsigned Depth        = 16,
    localparam int unsigned AddressWidth = $clog2(Depth > 1 ? Depth : 2)
) (
    input  logic                    clk_i,
    input  logic                    write_enable_i,
    input  logic [AddressWidth-1:0] write_address_i,
    input  logic [       Width-1:0] write_data_i,
    input  logic                    read_enable_i,
    input  logic [AddressWidth-1:0] read_address_i,
    output logic [       Width-1:0] read_data_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileAddressWidth = 7;
  localparam int unsigned NumTiles = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned PaddedWidth = NumTiles * TileWidth;

  if (Width * Depth <= FlopBitsMax) begin : g_flops
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] read_data_q;

    // Write port
    always_ff @(posedge clk_i) begin
      if (write_enable_i) begin
        memory_q[write_address_i] <= write_data_i;
      end
    end

    // Read port, old word on a collision
    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_data_q <= memory_q[read_address_i];
      end
    end

    assign read_data_o = read_data_q;

  end else if (Depth <= TileDepth) begin : g_tiles
    logic [PaddedWidth-1:0] write_data_padded;
    logic [PaddedWidth-1:0] read_data_padded;
    logic [TileAddressWidth-1:0] write_address_tile;
    logic [TileAddressWidth-1:0] read_address_tile;

    // Pad the word and the address to whole tiles
    always_comb begin
      write_data_padded = '0;
      write_data_padded[Width-1:0] = write_data_i;
      write_address_tile = '0;
      write_address_tile[AddressWidth-1:0] = write_address_i;
      read_address_tile = '0;
      read_address_tile[AddressWidth-1:0] = read_address_i;
    end

    // Place the word across tiles of 128 x 64 bits. A read of the word being written in the same
    // cycle is not characterized for the macro, unlike the flop model, so a user must avoid it.
    for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_enable_i),
          .raddr_in (read_address_tile),
          .rdata_out(read_data_padded[tile*TileWidth+:TileWidth]),
          .wclk     (clk_i),
          .wen_in   (write_enable_i),
          .waddr_in (write_address_tile),
          .wdata_in (write_data_padded[tile*TileWidth+:TileWidth]),
          .wmask_in ({TileWidth{1'b1}})
      );
    end

    assign read_data_o = read_data_padded[Width-1:0];

  end else begin : g_unmapped
    $error("jr_ram_1r1w_sync: %0d x %0d bits has no macro mapping", Depth, Width);
  end

endmodule
`endif
