// Synchronous FIFO

module jr_fifo #(
    parameter  int unsigned Width      = 8,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned AddressWidth = $clog2(Depth > 1 ? Depth : 2);
  localparam logic [AddressWidth-1:0] LastAddress = AddressWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic                    active_q;
  logic                    push;
  logic                    pop;
  logic                    write_pointer_enable;
  logic [AddressWidth-1:0] write_pointer_d;
  logic [AddressWidth-1:0] write_pointer_q;
  logic                    read_pointer_enable;
  logic [AddressWidth-1:0] read_pointer_d;
  logic [AddressWidth-1:0] read_pointer_q;
  logic                    count_enable;
  logic [  CountWidth-1:0] count_d;
  logic [  CountWidth-1:0] count_q;

  // Refuse pushes until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Handshakes, none during a flush
  assign push_ready_o = active_q && (count_q != FullCount) && !flush_i;
  assign pop_valid_o = (count_q != '0) && !flush_i;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Next pointers
  assign write_pointer_enable = push || flush_i;
  assign read_pointer_enable = pop || flush_i;

  always_comb begin
    if (flush_i || (write_pointer_q == LastAddress)) begin
      write_pointer_d = '0;
    end else begin
      write_pointer_d = write_pointer_q + 1'b1;
    end
  end

  always_comb begin
    if (flush_i || (read_pointer_q == LastAddress)) begin
      read_pointer_d = '0;
    end else begin
      read_pointer_d = read_pointer_q + 1'b1;
    end
  end

  // Next count
  assign count_enable = flush_i || (push != pop);

  always_comb begin
    if (flush_i) begin
      count_d = '0;
    end else if (push) begin
      count_d = count_q + 1'b1;
    end else begin
      count_d = count_q - 1'b1;
    end
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
    end else if (write_pointer_enable) begin
      write_pointer_q <= write_pointer_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q <= '0;
    end else if (read_pointer_enable) begin
      read_pointer_q <= read_pointer_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_enable) begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  // Storage
  jr_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i          (clk_i),
      .write_enable_i (push),
      .write_address_i(write_pointer_q),
      .write_data_i   (push_data_i),
      .read_address_i (read_pointer_q),
      .read_data_o    (pop_data_o)
  );

endmodule
