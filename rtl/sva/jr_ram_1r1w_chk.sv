// Register file checker

module jr_ram_1r1w_chk #(
    parameter  int unsigned Depth        = 16,
    localparam int unsigned AddressWidth = $clog2(Depth > 1 ? Depth : 2)
) (
    input logic                    clk_i,
    input logic                    write_enable_i,
    input logic [AddressWidth-1:0] write_address_i
);

  // Writes stay inside the array
  write_address_range_a :
  assert property (@(posedge clk_i) write_enable_i |-> 32'(write_address_i) < Depth);

endmodule

bind jr_ram_1r1w jr_ram_1r1w_chk #(
    .Depth(Depth)
) u_jr_ram_1r1w_chk (
    .clk_i          (clk_i),
    .write_enable_i (write_enable_i),
    .write_address_i(write_address_i)
);
