// Register file, registered read

`ifndef JR_SYNTH_ASAP7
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

endmodule
`endif
