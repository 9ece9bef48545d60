// FIFO checker

module jr_fifo_chk #(
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  push_valid_i,
    input logic                  push_ready_o,
    input logic                  pop_valid_o,
    input logic                  pop_ready_i,
    input logic [CountWidth-1:0] count_o
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic push;
  logic pop;
  logic [CountWidth-1:0] count_next;
  logic [CountWidth-1:0] count_next_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_next = count_o + CountWidth'(push) - CountWidth'(pop);

  // Capacity
  full_no_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_o < FullCount);

  empty_no_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> count_o != '0);

  count_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= Depth);

  // Count follows the handshakes
  always_ff @(posedge clk_i) begin
    count_next_q <= count_next;
  end

  count_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |=> count_o == count_next_q);

  flush_empties_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> count_o == '0);

  // Nothing moves during a flush
  flush_blocks_a :
  assert property (@(posedge clk_i) flush_i |-> !push_ready_o && !pop_valid_o);

  // Nothing moves in reset
  reset_blocks_a :
  assert property (@(posedge clk_i) !rst_ni |-> !push_ready_o && !pop_valid_o);

endmodule

bind jr_fifo jr_fifo_chk #(
    .Depth(Depth)
) u_jr_fifo_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .count_o     (count_o)
);
