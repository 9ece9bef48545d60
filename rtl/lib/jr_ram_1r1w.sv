// Register file, asynchronous read

module jr_ram_1r1w #(
    parameter  int unsigned Width        = 8,
    parameter  int unsigned Depth        = 16,
    localparam int unsigned AddressWidth = $clog2(Depth > 1 ? Depth : 2)
) (
    input  logic                    clk_i,
    input  logic                    write_enable_i,
    input  logic [AddressWidth-1:0] write_address_i,
    input  logic [       Width-1:0] write_data_i,
    input  logic [AddressWidth-1:0] read_address_i,
    output logic [       Width-1:0] read_data_o
);

  localparam int unsigned FlopBitsMax = 4096;

  logic [Width-1:0] memory_q[Depth];

  // Refuse sizes that only a macro can hold, because no macro reads asynchronously
  if (Width * Depth > FlopBitsMax) begin : g_size_check
    $error("jr_ram_1r1w holds at most %0d bits as flops, use jr_ram_1r1w_sync", FlopBitsMax);
  end

  // Write port
  always_ff @(posedge clk_i) begin
    if (write_enable_i) begin
      memory_q[write_address_i] <= write_data_i;
    end
  end

  // Read port
  assign read_data_o = memory_q[read_address_i];

endmodule
