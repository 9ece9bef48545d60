// Column bus repeater

module jr_col_repeater
  import jr_pkg::*;
(
    input  logic      clk_bx_i,
    input  logic      rst_bx_ni,
    input  logic      flush_i,
    input  logic      push_valid_i,
    output logic      push_ready_o,
    input  col_beat_t push_beat_i,
    output logic      pop_valid_o,
    input  logic      pop_ready_i,
    output col_beat_t pop_beat_o
);

  logic      push;
  logic      pop;
  logic      head_valid_enable;
  logic      head_valid_d;
  logic      head_valid_q;
  logic      head_beat_enable;
  col_beat_t head_beat_d;
  col_beat_t head_beat_q;
  logic      spare_valid_enable;
  logic      spare_valid_d;
  logic      spare_valid_q;
  logic      spare_beat_enable;
  col_beat_t spare_beat_q;

  // Take a beat only while the spare entry is free, so ready comes straight from a flop
  assign push_ready_o = !spare_valid_q;
  assign pop_valid_o = head_valid_q;
  assign pop_beat_o = head_beat_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = head_valid_q && pop_ready_i;

  // Refill the head from the spare entry first
  assign head_valid_enable = flush_i || pop || !head_valid_q;
  assign head_valid_d = !flush_i && (spare_valid_q || push);
  assign head_beat_enable = (pop || !head_valid_q) && (spare_valid_q || push);
  assign head_beat_d = spare_valid_q ? spare_beat_q : push_beat_i;

  // Park a beat that arrives while the head is held
  assign spare_valid_enable = flush_i || pop || (push && head_valid_q);
  assign spare_valid_d = !flush_i && !pop && push && head_valid_q;
  assign spare_beat_enable = push && head_valid_q && !pop;

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_valid_enable) begin
      head_valid_q <= head_valid_d;
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      spare_valid_q <= 1'b0;
    end else if (spare_valid_enable) begin
      spare_valid_q <= spare_valid_d;
    end
  end

  always_ff @(posedge clk_bx_i) begin
    if (head_beat_enable) begin
      head_beat_q <= head_beat_d;
    end
  end

  always_ff @(posedge clk_bx_i) begin
    if (spare_beat_enable) begin
      spare_beat_q <= push_beat_i;
    end
  end

endmodule
