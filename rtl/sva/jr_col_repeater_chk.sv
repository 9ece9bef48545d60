// Column repeater checker

module jr_col_repeater_chk
  import jr_pkg::*;
(
    input logic      clk_bx_i,
    input logic      rst_bx_ni,
    input logic      flush_i,
    input logic      push_valid_i,
    input logic      push_ready_o,
    input col_beat_t push_beat_i,
    input logic      pop_valid_o,
    input logic      pop_ready_i,
    input col_beat_t pop_beat_o,
    input logic      head_valid_q,
    input logic      spare_valid_q
);

  logic            push;
  logic            pop;
  logic      [1:0] model_count_q;
  col_beat_t [1:0] model_beat_q;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // Occupancy
  spare_needs_head_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !spare_valid_q || head_valid_q);

  no_push_when_full_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !push_valid_i || push_ready_o);

  no_push_in_flush_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !flush_i || !push_valid_i);

  // Handshake
  pop_held_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o && $stable(
      pop_beat_o
  ));

  flush_empties_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      flush_i |=> !pop_valid_o && push_ready_o);

  // Beats leave in the order they came
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      model_count_q <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_bx_i) begin
    if (pop) begin
      model_beat_q[0] <= model_beat_q[1];
    end
    if (push) begin
      model_beat_q[model_count_q-2'(pop)] <= push_beat_i;
    end
  end

  count_matches_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      pop_valid_o == (model_count_q != '0));

  order_kept_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      pop_valid_o |-> pop_beat_o == model_beat_q[0]);

endmodule

bind jr_col_repeater jr_col_repeater_chk u_jr_col_repeater_chk (
    .clk_bx_i     (clk_bx_i),
    .rst_bx_ni    (rst_bx_ni),
    .flush_i      (flush_i),
    .push_valid_i (push_valid_i),
    .push_ready_o (push_ready_o),
    .push_beat_i  (push_beat_i),
    .pop_valid_o  (pop_valid_o),
    .pop_ready_i  (pop_ready_i),
    .pop_beat_o   (pop_beat_o),
    .head_valid_q (head_valid_q),
    .spare_valid_q(spare_valid_q)
);
