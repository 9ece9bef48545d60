// Register file, registered read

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

  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] read_data_q;

  // Stop synthesis above the flop limit. Such arrays belong in fakeregfile tiles, and that
  // mapping is not written because no unit needs one yet. Simulation keeps the flop model.
  if (Width * Depth > FlopBitsMax) begin : g_macro
`ifdef JR_SYNTH_ASAP7
    $error("jr_ram_1r1w_sync: %0d x %0d bits needs a macro mapping", Depth, Width);
`endif
  end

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

endmodule
